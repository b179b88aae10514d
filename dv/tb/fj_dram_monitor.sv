// =============================================================================
// fj_dram_monitor.sv : DRAM port invariants and replay timing
// =============================================================================

module fj_dram_monitor
  import fj_tb_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         awvalid,
    input logic         awready,
    input logic [  7:0] awid,
    input logic [ 35:0] awaddr,
    input logic [  7:0] awlen,
    input logic [  2:0] awsize,
    input logic [  1:0] awburst,
    input logic         wvalid,
    input logic         wready,
    input logic [127:0] wdata,
    input logic [ 15:0] wstrb,
    input logic         wlast,
    input logic         bvalid,
    input logic         bready,
    input logic [  7:0] bid,
    input logic [  1:0] bresp,
    input logic         arvalid,
    input logic         arready,
    input logic [  7:0] arid,
    input logic [ 35:0] araddr,
    input logic [  7:0] arlen,
    input logic         rvalid,
    input logic         rready,
    input logic [  7:0] rid,
    input logic [  1:0] rresp,
    input logic         rlast,
    input logic         quiesce_req,
    input logic         quiesce_mode
);

  localparam int SRC_L2 = 0;
  localparam int SRC_UNDO = 1;
  localparam int SRC_TRIE = 2;
  localparam int SRC_RECOV = 3;
  localparam int AQ = 256;
  localparam int HIST = 8192;
  localparam int TRIE_LOG = 1024;
  localparam int TRIE_RING = 8192;

  int errors;
  int ready_grace;
  localparam int WB = 1024;
  logic [127:0] wb_data[WB];
  bit           wb_last[WB];
  int wb_head, wb_tail;
  logic   [127:0] wdata_q;
  bit             wlast_q;
  bit             rst_prev;
  int             records;
  int             records_ok;
  int             dup_records;
  int             write_checks;
  int             range_checks;
  int             ready_checks;
  int             order_checks;

  // ---------------------------------------------------------------------------
  // Record history
  // ---------------------------------------------------------------------------
  logic   [ 35:0] h_pos              [      HIST];
  int             h_gin              [      HIST];
  logic   [ 31:0] h_seq              [      HIST];
  logic   [ 29:0] h_line             [      HIST];
  int             h_n;
  bit             pos_known;
  logic   [ 35:0] exp_pos;
  bit             seq_known;
  logic   [ 31:0] exp_seq;
  int             rec_seen           [       256];
  int             rec_last_gin       [SNAP_LINES];
  int             log_gin_a          [SNAP_LINES];
  int             log_gin_b          [SNAP_LINES];
  bit             was_enabled;
  int             seen_rb;
  int             skips_seen;
  logic   [ 35:0] trace_line;

  // Sectors written by the trie walker
  logic   [ 35:0] trie_addr          [  TRIE_LOG];
  bit             trie_nz            [  TRIE_LOG];
  int             trie_n;

  // Every sector with entries, newest TRIE_RING kept
  logic   [ 35:0] trie_ring          [ TRIE_RING];
  int             trie_total;

  // Replay timing of the last rollback
  longint         cycle;
  longint         last_trie_cycle;

  // Empty sectors written to the metadata area by the engine (slot formatting)
  int             meta_zero_beats;
  longint         meta_zero_cycle;
  int             recov_writes;
  longint         rb_first_rd;
  longint         rb_last_b;
  int             rb_lines;
  int             rb_reads;
  int             last_replay_lines;
  longint         last_replay_cycles;

  // ---------------------------------------------------------------------------
  // Outstanding transactions
  // ---------------------------------------------------------------------------
  logic   [  7:0] aw_id              [        AQ];
  logic   [ 35:0] aw_addr            [        AQ];
  logic   [  7:0] aw_len             [        AQ];
  int aw_head, aw_tail, w_beat;
  logic [127:0] rec_beat  [         5];

  int           bq        [       256] [64];
  int           bq_head   [       256];
  int           bq_tail   [       256];
  int           rqi       [       256] [64];
  int           rq_head   [       256];
  int           rq_tail   [       256];
  bit           b_is_rec  [        AQ];
  logic [ 29:0] b_line    [        AQ];
  int           b_gin     [        AQ];
  logic [ 35:0] b_addr    [        AQ];
  logic [ 35:0] r_addr    [        AQ];
  int           r_src     [        AQ];
  bit           r_cnt     [        AQ];
  int           r_next;
  int           r_gin     [        AQ];

  // Old-line reads answered with an error. Only one that aborts its interval
  // may leave a record position unused, and only one per interval (section 8).
  localparam int BAD_RD = 64;
  int           bad_gin_ar[    BAD_RD];
  int           bad_gin_r [    BAD_RD];
  logic [ 35:0] bad_addr  [    BAD_RD];
  bit           bad_used  [    BAD_RD];
  longint       bad_due   [    BAD_RD];
  int           bad_n;
  int           out_w     [DATA_LINES];
  int           out_r     [DATA_LINES];
  int           out_w_src0[DATA_LINES];

  logic [ 35:0] pend_addr [        16];
  int           pend_age  [        16];
  int           pend_n;

  task automatic match_l2(input logic [35:0] addr, output bit hit);
    int idx, li;
    hit = 0;
    idx = -1;
    for (int i = 0; i < 256; i++)
      if (tb_top.u_ref.pw_on[i] && tb_top.u_ref.pw_line[i] == addr[35:6] &&
          (idx < 0 || tb_top.u_ref.pw_order[i] < tb_top.u_ref.pw_order[idx]))
        idx = i;
    if (idx < 0) return;
    hit = 1;
    tb_top.u_ref.pw_on[idx] = 0;
    tb_top.u_ref.pw_count--;
    write_checks++;
    if (tb_top.u_ref.pw_log[idx] && !tb_top.u_ref.gin_aborted(
            tb_top.u_ref.pw_gin[idx]
        ) && tb_top.u_ref.enabled) begin
      li = int'(addr[35:6]) % SNAP_LINES;
      if (log_gin_a[li] != tb_top.u_ref.pw_gin[idx] && log_gin_b[li] != tb_top.u_ref.pw_gin[idx]) begin
        errors++;
        if (errors <= 10)
          $display(
              "[%0d] DRAM MONITOR ERROR: write to %h of interval %0d issued before its record was acknowledged",
              cycle,
              addr,
              tb_top.u_ref.pw_gin[idx]
          );
      end
    end
  endtask

  task automatic fail(input string msg);
    errors++;
    if (errors <= 10) $display("[%0d] DRAM MONITOR ERROR: %s", cycle, msg);
  endtask

  function automatic logic [35:0] next_pos(input logic [35:0] p);
    logic [35:0] off, page;
    off  = p - tb_top.u_ref.cfg_ring_base;
    page = off >> 12;
    if ((off & 36'hFFF) + 36'(2 * RECORD_BYTES) > 36'd4096) begin
      page = page + 1;
      if (page >= 36'(tb_top.u_ref.cfg_ring_pages)) page = 0;
      return tb_top.u_ref.cfg_ring_base + (page << 12);
    end
    return p + 36'(RECORD_BYTES);
  endfunction

  function automatic bit in_data(input logic [35:0] a);
    return a[35:20] == 16'd0;
  endfunction

  initial begin
    errors = 0;
    ready_grace = 0;
    rst_prev = 0;
    records = 0;
    records_ok = 0;
    dup_records = 0;
    write_checks = 0;
    range_checks = 0;
    ready_checks = 0;
    order_checks = 0;
    if (!$value$plusargs("TRACE_LINE=%h", trace_line)) trace_line = '1;
    cycle = 0;
    last_trie_cycle = 0;
    meta_zero_beats = 0;
    meta_zero_cycle = -1;
    recov_writes = 0;
    trie_n = 0;
    trie_total = 0;
    seen_rb = 0;
    was_enabled = 0;
    rb_first_rd = -1;
    rb_lines = 0;
    rb_reads = 0;
    rb_last_b = 0;
    last_replay_lines = 0;
    last_replay_cycles = 0;
    clear();
  end

  // Bus bookkeeping is dropped only in reset, because engine reads and
  // writes can be in flight when a start is seen
  task automatic clear();
    aw_head = 0;
    aw_tail = 0;
    w_beat = 0;
    wb_head = 0;
    wb_tail = 0;
    r_next = 0;
    for (int i = 0; i < 256; i++) begin
      bq_head[i] = 0;
      bq_tail[i] = 0;
      rq_head[i] = 0;
      rq_tail[i] = 0;
    end
    for (int i = 0; i < DATA_LINES; i++) begin
      out_w[i] = 0;
      out_r[i] = 0;
      out_w_src0[i] = 0;
    end
    clear_log();
  endtask

  // Ring and record state, dropped at every start
  task automatic clear_log();
    h_n = 0;
    pos_known = 0;
    seq_known = 0;
    skips_seen = 0;
    bad_n = 0;
    pend_n = 0;
    for (int i = 0; i < 256; i++) rec_seen[i] = 0;
    for (int i = 0; i < SNAP_LINES; i++) begin
      rec_last_gin[i] = -1;
      log_gin_a[i] = -1;
      log_gin_b[i] = -1;
    end
  endtask

  // A skipped record position needs an old-line read error that aborted its
  // interval, and no other skip in that interval
  function automatic int skip_gin(input int i);
    return tb_top.u_ref.gin_aborted(bad_gin_ar[i]) ? bad_gin_ar[i] : bad_gin_r[i];
  endfunction

  task automatic skip_check(input int i);
    int g;
    bad_due[i] = -1;
    g = skip_gin(i);
    if (!tb_top.u_ref.gin_aborted(g))
      fail($sformatf(
           "record position skipped after an old-line read error at %h in interval %0d, which is not aborted",
           bad_addr[i], g));
    for (int j = 0; j < i; j++)
    if (bad_used[j] && skip_gin(j) == g) fail($sformatf("second record position skipped in interval %0d", g));
  endtask

  // The count of an interval is checked when its table entry is taken again,
  // 256 intervals later
  task automatic retire_interval(input int g);
    if (g >= tb_top.u_ref.start_gin && !tb_top.u_ref.gin_aborted(g) &&
        rec_seen[g%256] != tb_top.u_ref.rec_pred[g%256])
      fail($sformatf("interval %0d: %0d records written, %0d owed", g, rec_seen[g%256],
                     tb_top.u_ref.rec_pred[g%256]));
    rec_seen[g%256] = 0;
  endtask

  // Every owed record of a finished, unaborted interval was written once
  task automatic final_check(input int first_gin, input int last_gin);
    for (int i = 0; i < bad_n; i++) if (bad_used[i] && bad_due[i] >= 0) skip_check(i);
    for (int g = (last_gin - 255 > first_gin ? last_gin - 255 : first_gin); g <= last_gin; g++) begin
      if (!tb_top.u_ref.gin_aborted(g) && rec_seen[g%256] != tb_top.u_ref.rec_pred[g%256])
        fail($sformatf(
             "interval %0d: %0d records written, %0d owed",
             g,
             rec_seen[g%256],
             tb_top.u_ref.rec_pred[g%256]
             ));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Record decode
  // ---------------------------------------------------------------------------
  task automatic check_record(input logic [35:0] addr, input int bslot);
    logic [639:0] rec;
    logic [127:0] hdr;
    logic [ 29:0] line;
    int gin, li, skip;
    logic [31:0] seq;
    rec  = {rec_beat[4], rec_beat[3], rec_beat[2], rec_beat[1], rec_beat[0]};
    hdr  = rec_beat[0];
    line = hdr[29:0];
    gin  = int'(hdr[63:32]);
    seq  = hdr[95:64];
    records++;
    b_line[bslot] = line;
    b_gin[bslot]  = gin;
    if (hdr[127:96] != record_crc(rec))
      fail($sformatf("record at %h: CRC %h, computed %h", addr, hdr[127:96], record_crc(rec)));
    if (hdr[31:30] != 2'b00) fail($sformatf("record at %h: bits [31:30] not zero", addr));
    if (!tb_top.u_ref.is_protected({line, 6'd0})) begin
      fail($sformatf("record at %h for unprotected line %h", addr, {line, 6'd0}));
      return;
    end
    li = int'(line) % SNAP_LINES;
    if (gin != tb_top.u_ref.pred_gin[li] && gin != tb_top.u_ref.pred_prev[li] && !tb_top.u_ref.gin_aborted(
            gin
        ))
      fail($sformatf(
           "record at %h: line %h interval %0d not owed (owed %0d, %0d)",
           addr,
           {
             line, 6'd0
           },
           gin,
           tb_top.u_ref.pred_gin[li],
           tb_top.u_ref.pred_prev[li]
           ));
    if (rec_last_gin[li] == gin) begin
      dup_records++;
      fail($sformatf("second record for line %h in interval %0d", {line, 6'd0}, gin));
    end
    rec_last_gin[li] = gin;
    rec_seen[gin%256]++;
    if (line == trace_line[35:6])
      $display(
          "[%0d] TRACE record at %h interval %0d sequence %0d old %h",
          cycle,
          addr,
          gin,
          seq,
          rec[639:128]
      );

    // A failed old-line read leaves its slot and sequence number unused. The
    // read is matched here and its interval checked once the test has marked
    // the abort.
    while (pos_known && seq_known && addr != exp_pos && seq != exp_seq) begin
      skip = -1;
      for (int i = 0; i < bad_n; i++) if (!bad_used[i] && (skip < 0 || tb_top.u_ref.gin_aborted(skip_gin(i)))) skip = i;
      if (skip < 0) break;
      bad_used[skip] = 1;
      bad_due[skip] = cycle + 200;
      skips_seen++;
      exp_pos = next_pos(exp_pos);
      exp_seq = exp_seq + 1;
    end
    if (seq_known && seq != exp_seq)
      fail($sformatf("record at %h: sequence %0d, expected %0d", addr, seq, exp_seq));
    if (pos_known && addr != exp_pos)
      fail($sformatf("record at %h, expected position %h", addr, exp_pos));
    seq_known = 1;
    exp_seq = seq + 1;
    pos_known = 1;
    exp_pos = next_pos(addr);
    h_pos[h_n%HIST] = addr;
    h_gin[h_n%HIST] = gin;
    h_seq[h_n%HIST] = seq;
    h_line[h_n%HIST] = line;
    h_n++;
  endtask

  // After a rollback the ring continues from the end of the target's older neighbour
  task automatic truncate(input int target_gin);
    int keep;
    keep = h_n;
    while (keep > 0 && h_gin[(keep-1)%HIST] >= target_gin) keep--;
    if (keep == 0) begin
      pos_known = 1;
      exp_pos   = tb_top.u_ref.cfg_ring_base;
      seq_known = 0;
      if (h_n > 0) begin
        exp_pos   = h_pos[0];
        seq_known = 1;
        exp_seq   = h_seq[0];
      end
    end else begin
      exp_pos   = next_pos(h_pos[(keep-1)%HIST]);
      exp_seq   = h_seq[(keep-1)%HIST] + 1;
      pos_known = 1;
      seq_known = 1;
    end
    h_n = keep;
  endtask

  // ---------------------------------------------------------------------------
  // Bus watcher
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    int src, k, li, idx, id;
    bit found, hit;
    logic [35:0] off;
    cycle++;
    rst_prev <= rst_n;
    if (!rst_n) begin
      // Reads still open at reset are dropped with the writes
      if (rst_prev || aw_head != aw_tail || h_n != 0) clear();
      was_enabled = 0;
    end else begin

      // Start and rollback bookkeeping from the reference model
      if (tb_top.u_ref.enabled && !was_enabled) begin
        clear_log();
        pos_known = 1;
        exp_pos   = tb_top.u_ref.cfg_ring_base;
      end
      was_enabled = tb_top.u_ref.enabled;
      if (tb_top.u_ref.rb_done != seen_rb) begin
        seen_rb = tb_top.u_ref.rb_done;
        truncate(tb_top.u_ref.rb_target_gin);
      end

      for (int i = 0; i < pend_n; i++) begin
        match_l2(pend_addr[i], hit);
        pend_age[i]++;
        if (hit) begin
          pend_age[i] = 99;
        end else if (pend_age[i] > 2) begin
          fail($sformatf("L2 write to %h with no accepted write", pend_addr[i]));
          pend_age[i] = 99;
        end
      end
      k = 0;
      for (int i = 0; i < pend_n; i++) begin
        if (pend_age[i] != 99) begin
          pend_addr[k] = pend_addr[i];
          pend_age[k]  = pend_age[i];
          k++;
        end
      end
      pend_n = k;

      for (int i = 0; i < bad_n; i++) if (bad_used[i] && bad_due[i] >= 0 && cycle >= bad_due[i]) skip_check(i);

      if (ready_checks >= 0) ready_checks++;
      if (ready_checks >= 0 && (!bready || !rready) && !(ready_grace > 0 && !rst_prev))
        fail($sformatf("BREADY %0b RREADY %0b outside reset", bready, rready));

      // Write address
      if (awvalid && awready) begin
        src = int'(awid[7:6]);
        if (awaddr[35:6] == trace_line[35:6])
          $display("[%0d] TRACE DRAM AW source %0d id %h addr %h", cycle, src, awid, awaddr);
        k = aw_tail % AQ;
        aw_id[k] = awid;
        aw_addr[k] = awaddr;
        aw_len[k] = awlen;
        aw_tail++;
        b_is_rec[k] = 0;
        b_addr[k] = awaddr;
        id = int'(awid);
        bq[id][bq_tail[id]%64] = k;
        bq_tail[id]++;
        range_checks++;
        li = int'(awaddr[19:6]);
        if (awsize != 3'd4) fail($sformatf("AW size %0d at %h", awsize, awaddr));
        case (src)
          SRC_L2: begin

            // Match the oldest accepted L2 write to this line, now or within two cycles
            match_l2(awaddr, hit);
            if (!hit) begin
              pend_addr[pend_n] = awaddr;
              pend_age[pend_n]  = 0;
              pend_n++;
            end
            if (in_data(awaddr)) begin
              li = int'(awaddr[19:6]);
              order_checks++;
              if (out_w[li] != 0)
                fail($sformatf("L2 write to %h while another write to the line is open", awaddr));
              if (out_r[li] != 0)
                fail($sformatf("L2 write to %h while a read of the line is open", awaddr));
              out_w[li]++;
              out_w_src0[li]++;
            end
          end
          SRC_UNDO: begin
            b_is_rec[k] = 1;
            off = awaddr - tb_top.u_ref.cfg_ring_base;
            if (!tb_top.u_ref.in_ring(awaddr))
              fail($sformatf("undo write outside the ring at %h", awaddr));
            else if ((off[11:0] % RECORD_BYTES) != 0 || off[11:0] / RECORD_BYTES >= RECORDS_PER_PAGE)
              fail($sformatf("record at %h is not on a slot", awaddr));
            if (awlen != 8'd4 || awburst != 2'b01)
              fail($sformatf("record at %h: len %0d burst %0d", awaddr, awlen, awburst));
          end
          SRC_TRIE: begin
            last_trie_cycle = cycle;
            if (!tb_top.u_ref.in_meta(
                    awaddr
                ) || !tb_top.u_ref.in_meta(
                    awaddr + 36'(16 * int'(awlen))
                ))
              fail($sformatf("trie write outside the metadata area at %h len %0d", awaddr, awlen));
          end
          default: begin
            if (!tb_top.u_ref.is_protected(awaddr))
              fail($sformatf("recovery write outside the regions at %h", awaddr));
            if (!(quiesce_req && quiesce_mode))
              fail($sformatf("recovery write at %h outside a rollback", awaddr));
            if (in_data(awaddr)) out_w[li]++;
            rb_lines++;
            recov_writes++;
          end
        endcase
      end

      // Write data, which AXI lets run ahead of its AW
      if (wvalid && wready) begin
        wb_data[wb_tail%WB] = wdata;
        wb_last[wb_tail%WB] = wlast;
        wb_tail++;
      end
      while (wb_head != wb_tail && aw_head != aw_tail) begin
        wdata_q = wb_data[wb_head%WB];
        wlast_q = wb_last[wb_head%WB];
        wb_head++;
        k   = aw_head % AQ;
        src = int'(aw_id[k][7:6]);
        if (src == SRC_UNDO && w_beat < 5) rec_beat[w_beat] = wdata_q;
        // Formatting writes alone would fill the log, so keep sectors with entries only
        if (src == SRC_TRIE && trie_n < TRIE_LOG && wdata_q[95:0] != 96'd0) begin
          trie_addr[trie_n] = {aw_addr[k][35:4], 4'h0} + 36'(16 * w_beat);
          trie_nz[trie_n]   = 1;
          trie_n++;
        end
        if (src == SRC_TRIE && wdata_q[95:0] != 96'd0) begin
          trie_ring[trie_total%TRIE_RING] = {aw_addr[k][35:4], 4'h0} + 36'(16 * w_beat);
          trie_total++;
        end
        if (src != SRC_L2 && src != SRC_UNDO && wdata_q[95:0] == 96'd0 &&
            tb_top.u_ref.in_meta({aw_addr[k][35:4], 4'h0} + 36'(16 * w_beat))) begin
          meta_zero_beats++;
          meta_zero_cycle = cycle;
        end
        if (wlast_q != (w_beat == int'(aw_len[k])))
          fail($sformatf("WLAST wrong on write to %h", aw_addr[k]));
        if (wlast_q) begin
          if (src == SRC_UNDO) check_record(aw_addr[k], k);
          aw_head++;
          w_beat = 0;
        end else begin
          w_beat++;
        end
      end

      // Write response
      if (bvalid && bready) begin
        id = int'(bid);
        if (bq_head[id] == bq_tail[id]) begin
          fail($sformatf("B for id %h with no write", bid));
        end else begin
          k = bq[id][bq_head[id]%64];
          bq_head[id]++;
          if (b_is_rec[k] && bresp == 2'b00 && tb_top.u_ref.is_protected({b_line[k], 6'd0})) begin
            li = int'(b_line[k]) % SNAP_LINES;
            log_gin_b[li] = log_gin_a[li];
            log_gin_a[li] = b_gin[k];
            records_ok++;
          end
          if (!b_is_rec[k] && in_data(b_addr[k]) && int'(bid[7:6]) != SRC_TRIE) begin
            li = int'(b_addr[k][19:6]);
            if (out_w[li] > 0) out_w[li]--;
            if (int'(bid[7:6]) == SRC_L2 && out_w_src0[li] > 0) out_w_src0[li]--;
          end
          if (int'(bid[7:6]) == SRC_RECOV) rb_last_b = cycle;
        end
      end

      // Read address
      if (arvalid && arready) begin
        src = int'(arid[7:6]);
        if (araddr[35:6] == trace_line[35:6])
          $display("[%0d] TRACE DRAM AR source %0d id %h addr %h", cycle, src, arid, araddr);
        k = r_next % AQ;
        r_next++;
        r_addr[k] = araddr;
        r_src[k] = src;
        r_gin[k] = tb_top.u_ref.cur_gin;
        id = int'(arid);
        rqi[id][rq_tail[id]%64] = k;
        rq_tail[id]++;
        range_checks++;
        case (src)
          SRC_L2: ;
          SRC_UNDO:
          if (!tb_top.u_ref.is_protected(araddr))
            fail($sformatf("old-line read outside the regions at %h", araddr));
          SRC_TRIE: begin
            last_trie_cycle = cycle;
            if (!tb_top.u_ref.in_meta(araddr))
              fail($sformatf("trie read outside the metadata area at %h", araddr));
          end
          default: begin
            // Source 3 with ID bit 5 set is the redo copier or committer
            if (arid[5]) begin
              if (!tb_top.u_ref.in_meta(araddr) && !tb_top.u_ref.is_protected(araddr))
                fail($sformatf("redo read outside the build slots and regions at %h", araddr));
            end else begin
              if (!tb_top.u_ref.in_ring(araddr))
                fail($sformatf("recovery read outside the ring at %h", araddr));
              if (rb_first_rd < 0) rb_first_rd = cycle;
              rb_reads++;
            end
          end
        endcase
        r_cnt[k] = in_data(araddr) && (src == SRC_L2 || src == SRC_UNDO || arid[5]);
        if (r_cnt[k]) begin
          order_checks++;
          if (out_w_src0[araddr[19:6]] != 0)
            fail($sformatf("read of %h (source %0d) while an L2 write to it is open", araddr, src));
          out_r[araddr[19:6]]++;
        end
      end

      // Read data
      if (rvalid && rready && rlast) begin
        id = int'(rid);
        if (rq_head[id] == rq_tail[id]) begin
          fail($sformatf("R for id %h with no read", rid));
        end else begin
          k = rqi[id][rq_head[id]%64];
          rq_head[id]++;
          if (r_src[k] == SRC_UNDO && rresp != 2'b00 && bad_n < BAD_RD) begin
            bad_gin_ar[bad_n] = r_gin[k];
            bad_gin_r[bad_n] = tb_top.u_ref.cur_gin;
            bad_addr[bad_n] = r_addr[k];
            bad_used[bad_n] = 0;
            bad_due[bad_n] = -1;
            bad_n++;
          end
          if (r_cnt[k] && out_r[r_addr[k][19:6]] > 0) out_r[r_addr[k][19:6]]--;
        end
      end

      // Replay figures at the end of each rollback quiesce
      if (!(quiesce_req && quiesce_mode) && rb_first_rd >= 0) begin
        if (rb_lines > 0) begin
          last_replay_lines  = rb_lines;
          last_replay_cycles = rb_last_b - rb_first_rd;
        end
        rb_first_rd = -1;
        rb_lines = 0;
        rb_reads = 0;
      end
    end
  end

endmodule
