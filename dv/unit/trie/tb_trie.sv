// =============================================================================
// tb_trie.sv : trie walker unit testbench
// =============================================================================

`timescale 1ns / 1ps

module tb_trie;
  import fj_cpr_pkg::*;

`ifdef TB_REDO_OFF
  localparam bit REDO = 1'b0;
`else
  localparam bit REDO = 1'b1;
`endif

  // ---------------------------------------------------------------------------
  // Metadata area
  // ---------------------------------------------------------------------------
  localparam int unsigned META_PAGE = 24'h000400;
  localparam int unsigned SLOT_PAGES = 32;
  localparam int unsigned INT_NODES = 32;
  localparam int unsigned SLOT_BEATS = SLOT_PAGES * 256;
  localparam int unsigned META_BEATS = 3 * SLOT_BEATS;
  localparam longint META_BYTE = longint'(META_PAGE) * 4096;
  localparam int unsigned RAND_PAGES = 40;
  localparam int unsigned STREAM_PAGES = 128;
  localparam int unsigned POOL_PAGES = RAND_PAGES + STREAM_PAGES + 1;
  localparam page_t STREAM_BASE = 24'h3A_0000;
  localparam page_t HIT_PAGE = 24'h3B_0000;
  localparam int unsigned POOL_LINES = POOL_PAGES * 64;
  localparam int unsigned MAX_ENT = 20;
  localparam int unsigned MAX_BURSTS = 64;

  int n_intervals;
  localparam longint WATCHDOG = 3_000_000;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Deterministic random numbers
  // ---------------------------------------------------------------------------
  logic [63:0] rng_state = 64'h9E37_79B9_7F4A_7C15;

  function automatic int unsigned rnd(input int unsigned n);
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return (n == 0) ? 0 : int'(rng_state[47:16] % n);
  endfunction

  // ---------------------------------------------------------------------------
  // CRC-32C, bytewise with a table
  // ---------------------------------------------------------------------------
  logic [31:0] crc_table[256];

  initial begin
    for (int b = 0; b < 256; b++) begin
      logic [31:0] c;
      c = 32'(b);
      for (int k = 0; k < 8; k++) c = c[0] ? ((c >> 1) ^ 32'h82F6_3B78) : (c >> 1);
      crc_table[b] = c;
    end
  end

  function automatic logic [31:0] tb_sector_crc(input logic [95:0] payload, input logic [31:0] pos);
    logic [31:0] c;
    logic [ 7:0] byte_value;
    c = 32'hFFFF_FFFF;
    for (int i = 0; i < 16; i++) begin
      byte_value = (i < 12) ? payload[i*8+:8] : pos[(i-12)*8+:8];
      c = (c >> 8) ^ crc_table[(c[7:0]^byte_value)];
    end
    return c ^ 32'hFFFF_FFFF;
  endfunction

  // Position word of a beat of the metadata area
  function automatic logic [31:0] beat_pos(input int unsigned beat);
    int unsigned offset;
    offset = (beat % SLOT_BEATS) * 16;
    if (offset < INT_NODES * 1024) begin
      return {2'd1, 24'(offset / 1024), 6'((offset % 1024) / 16)};
    end
    offset = offset - INT_NODES * 1024;
    return {2'd0, 24'(offset / 512), 6'((offset % 512) / 16)};
  endfunction

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  cfg_t       cfg;
  logic       enable;
  logic       start;
  logic       start_done;
  logic       slot_ready;
  logic       op_valid;
  logic       op_ready;
  dec_req_t   op;
  logic       rel_valid;
  ent_t       rel_ent;
  logic       fill_valid;
  flt_fill_t  fill;
  logic       log_valid;
  logic       log_ready;
  log_req_t   log_req;
  logic       abort;
  logic       pclaim_valid;
  logic       pclaim_ready;
  line_t      pclaim_line;
  logic       pclaim_rsp_valid;
  claim_rsp_t pclaim_rsp;
  logic       fwd_done;
  logic       alloc_req;
  logic       alloc_valid;
  mptr_t      alloc_ptr;
  logic       alloc_fail;
  logic       aw_valid;
  logic       aw_ready;
  mem_a_t     aw;
  logic       w_valid;
  logic       w_ready;
  mem_w_t     w;
  logic       b_valid;
  mem_b_t     b;
  logic       ar_valid;
  logic       ar_ready;
  mem_a_t     ar;
  logic       r_valid;
  mem_r_t     r;
  logic       trie_lost;
  pa_t        lost_addr;
  logic       idle;
  logic       cnt_trie_hit;
  logic       scrub_tick;
  logic       ecc_corr;
  logic       ecc_uncorr;

  fj_trie #(
      .REDO_EN(REDO)
  ) dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_cfg             (cfg),
      .i_enable          (enable),
      .i_start           (start),
      .o_start_done      (start_done),
      .o_slot_ready      (slot_ready),
      .i_op_valid        (op_valid),
      .o_op_ready        (op_ready),
      .i_op              (op),
      .o_rel_valid       (rel_valid),
      .o_rel_ent         (rel_ent),
      .o_fill_valid      (fill_valid),
      .o_fill            (fill),
      .o_log_valid       (log_valid),
      .i_log_ready       (log_ready),
      .o_log             (log_req),
      .i_abort           (abort),
      .i_pclaim_valid    (pclaim_valid),
      .o_pclaim_ready    (pclaim_ready),
      .i_pclaim_line     (pclaim_line),
      .o_pclaim_rsp_valid(pclaim_rsp_valid),
      .o_pclaim_rsp      (pclaim_rsp),
      .i_fwd_done        (fwd_done),
      .o_alloc_req       (alloc_req),
      .i_alloc_valid     (alloc_valid),
      .i_alloc_ptr       (alloc_ptr),
      .i_alloc_fail      (alloc_fail),
      .o_dram_aw_valid   (aw_valid),
      .i_dram_aw_ready   (aw_ready),
      .o_dram_aw         (aw),
      .o_dram_w_valid    (w_valid),
      .i_dram_w_ready    (w_ready),
      .o_dram_w          (w),
      .i_dram_b_valid    (b_valid),
      .i_dram_b          (b),
      .o_dram_ar_valid   (ar_valid),
      .i_dram_ar_ready   (ar_ready),
      .o_dram_ar         (ar),
      .i_dram_r_valid    (r_valid),
      .i_dram_r          (r),
      .o_trie_lost       (trie_lost),
      .o_lost_addr       (lost_addr),
      .o_idle            (idle),
      .o_cnt_trie_hit    (cnt_trie_hit),
      .i_scrub_tick      (scrub_tick),
      .o_ecc_corr        (ecc_corr),
      .o_ecc_uncorr      (ecc_uncorr)
  );

  // ---------------------------------------------------------------------------
  // Check bookkeeping
  // ---------------------------------------------------------------------------
  int unsigned errors = 0;
  longint      cycle = 0;

  function automatic void fail(input string msg);
    errors++;
    $display("ERROR @%0d: %s", cycle, msg);
    if (errors > 20) begin
      $display("FAIL: too many errors");
      $finish;
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  // ---------------------------------------------------------------------------
  // DRAM slave
  // ---------------------------------------------------------------------------
  logic        [127:0] dmem            [META_BEATS];
  int unsigned         pend_writes     [META_BEATS];

  int unsigned         lat_min = 10;
  int unsigned         lat_span = 50;
  int unsigned         ready_pct = 70;
  bit                  flip_arm = 0;
  bit                  rerr_arm = 0;
  longint              flip_addr = -1;
  longint              ar_beats = 0;
  longint              w_beats = 0;
  longint              fmt_beats = 0;

  // Reads in flight, answered in order
  longint              rq_addr         [MAX_BURSTS];
  iid_t                rq_id           [MAX_BURSTS];
  longint              rq_due          [MAX_BURSTS];
  bit                  rq_flip         [MAX_BURSTS];
  bit                  rq_err          [MAX_BURSTS];
  int unsigned         rq_head = 0;
  int unsigned         rq_tail = 0;
  longint              rq_last_due = 0;

  // Write bursts: address phase, then data, then B after a delay
  longint              wq_addr         [MAX_BURSTS];
  iid_t                wq_id           [MAX_BURSTS];
  int unsigned         wq_len          [MAX_BURSTS];
  logic        [127:0] wq_data         [MAX_BURSTS] [16];
  longint              wq_due          [MAX_BURSTS];
  int unsigned         wq_head = 0;
  int unsigned         wq_data_ptr = 0;
  int unsigned         wq_beat = 0;
  int unsigned         wq_tail = 0;
  int unsigned         bq_head = 0;
  longint              bq_last_due = 0;

  function automatic int unsigned addr_beat(input longint addr);
    return int'((addr - META_BYTE) >> 4);
  endfunction

  function automatic bit in_meta(input longint addr);
    return (addr >= META_BYTE) && (addr < META_BYTE + longint'(META_BEATS) * 16);
  endfunction

  initial begin
    for (int i = 0; i < META_BEATS; i++) begin
      dmem[i] = {rnd(32'hFFFF_FFFF), rnd(32'hFFFF_FFFF), rnd(32'hFFFF_FFFF), rnd(32'hFFFF_FFFF)};
      pend_writes[i] = 0;
    end
  end

  always @(posedge clk) begin
    longint addr;
    int unsigned beat;
    logic [127:0] data;

    r_valid  <= 1'b0;
    b_valid  <= 1'b0;
    ar_ready <= (rnd(100) < ready_pct);
    aw_ready <= (rnd(100) < ready_pct);
    w_ready  <= (rnd(100) < ready_pct);

    if (rst_n) begin
      // Address read
      if (ar_valid && ar_ready) begin
        addr = longint'(ar.addr);
        ar_beats++;
        if (!in_meta(addr) || addr[3:0] != 0 || ar.len != 0) begin
          fail($sformatf("bad fill request addr %h len %0d", addr, ar.len));
        end else if (pend_writes[addr_beat(addr)] != 0) begin
          fail($sformatf("fill of %h while its write-back is in flight", addr));
        end
        rq_addr[rq_tail%MAX_BURSTS] = addr;
        rq_id[rq_tail%MAX_BURSTS] = ar.id;
        rq_due[rq_tail%MAX_BURSTS] = (cycle + lat_min + rnd(lat_span) > rq_last_due) ?
            cycle + lat_min + rnd(lat_span) : rq_last_due + 1;
        rq_last_due = rq_due[rq_tail%MAX_BURSTS];
        rq_flip[rq_tail%MAX_BURSTS] = flip_arm;
        rq_err[rq_tail%MAX_BURSTS] = rerr_arm;
        if (flip_arm || rerr_arm) flip_addr = addr;
        flip_arm = 0;
        rerr_arm = 0;
        rq_tail++;
      end

      // Read data, one beat per cycle
      if (rq_head != rq_tail && rq_due[rq_head%MAX_BURSTS] <= cycle) begin
        data = dmem[addr_beat(rq_addr[rq_head%MAX_BURSTS])];
        if (rq_flip[rq_head%MAX_BURSTS]) data[37] = ~data[37];
        r_valid <= 1'b1;
        r.id    <= rq_id[rq_head % MAX_BURSTS];
        r.data  <= data;
        r.resp  <= rq_err[rq_head % MAX_BURSTS] ? AXI_SLVERR : AXI_OKAY;
        r.last  <= 1'b1;
        rq_head++;
      end

      // Address write
      if (aw_valid && aw_ready) begin
        addr = longint'(aw.addr);
        if (!in_meta(
                addr
            ) || addr[3:0] != 0 || aw.len > 15 ||
                ((addr & 4095) + (longint'(aw.len) + 1) * 16 > 4096)) begin
          fail($sformatf("bad write burst addr %h len %0d", addr, aw.len));
        end
        wq_addr[wq_tail%MAX_BURSTS] = addr;
        wq_id[wq_tail%MAX_BURSTS]   = aw.id;
        wq_len[wq_tail%MAX_BURSTS]  = aw.len + 1;
        for (int i = 0; i <= int'(aw.len); i++) pend_writes[addr_beat(addr)+i]++;
        wq_tail++;
      end

      // Write data, each beat checked against its position
      if (w_valid && w_ready) begin
        if (wq_data_ptr == wq_tail) begin
          fail("write data before its address");
        end else begin
          addr = wq_addr[wq_data_ptr%MAX_BURSTS] + wq_beat * 16;
          beat = addr_beat(addr);
          w_beats++;
          if (w.strb != '1) fail("partial write strobe");
          if (w.data[127:96] != tb_sector_crc(w.data[95:0], beat_pos(beat))) begin
            fail($sformatf("sector written to %h carries a bad CRC", addr));
          end
          if (w.data[95:0] == '0) fmt_beats++;
          wq_data[wq_data_ptr%MAX_BURSTS][wq_beat] = w.data;
          if (w.last != (wq_beat + 1 == wq_len[wq_data_ptr%MAX_BURSTS])) fail("W last misplaced");
          if (wq_beat + 1 == wq_len[wq_data_ptr%MAX_BURSTS]) begin
            wq_due[wq_data_ptr%MAX_BURSTS] = (cycle + lat_min + rnd(lat_span) > bq_last_due) ?
                cycle + lat_min + rnd(lat_span) : bq_last_due + 1;
            bq_last_due = wq_due[wq_data_ptr%MAX_BURSTS];
            wq_data_ptr++;
            wq_beat = 0;
          end else begin
            wq_beat++;
          end
        end
      end

      // Write response: the data becomes visible with it
      if (bq_head != wq_data_ptr && wq_due[bq_head%MAX_BURSTS] <= cycle) begin
        addr = wq_addr[bq_head%MAX_BURSTS];
        for (int i = 0; i < wq_len[bq_head%MAX_BURSTS]; i++) begin
          dmem[addr_beat(addr)+i] = wq_data[bq_head%MAX_BURSTS][i];
          pend_writes[addr_beat(addr)+i]--;
        end
        b_valid <= 1'b1;
        b.id    <= wq_id[bq_head % MAX_BURSTS];
        b.resp  <= AXI_OKAY;
        bq_head++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Free-list stand-in
  // ---------------------------------------------------------------------------
  int unsigned log_ready_pct = 100;

  always @(posedge clk) log_ready <= (rnd(100) < log_ready_pct);

  int unsigned alloc_next = 1;
  int unsigned alloc_fail_pct = 0;
  int unsigned alloc_fails = 0;
  int          alloc_delay = -1;

  always @(posedge clk) begin
    alloc_valid <= 1'b0;
    alloc_fail  <= 1'b0;
    if (rst_n) begin
      if (alloc_req) begin
        if (alloc_delay >= 0) fail("second allocation request while one is open");
        alloc_delay = 1 + rnd(4);
      end else if (alloc_delay > 0) begin
        alloc_delay--;
      end else if (alloc_delay == 0) begin
        alloc_delay = -1;
        if (rnd(100) < alloc_fail_pct) begin
          alloc_fail <= 1'b1;
          alloc_fails++;
        end else begin
          alloc_valid <= 1'b1;
          alloc_ptr   <= mptr_t'(alloc_next);
          alloc_next++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  // Lines live in a pool of pages, and each trie keeps valid, stamp and
  // pointer per line.
  page_t  pool_page           [POOL_PAGES];
  bit     mc_valid            [POOL_LINES];
  stamp_t mc_stamp            [POOL_LINES];
  mptr_t  mc_ptr              [POOL_LINES];
  bit     mp_valid            [POOL_LINES];
  stamp_t mp_stamp            [POOL_LINES];
  mptr_t  mp_ptr              [POOL_LINES];
  bit     mp_exists = 0;
  gen_t   model_gen;
  bit     model_gen_known = 0;
  bit     model_lost = 0;
  bit     fwd_window = 0;
  bit     mptr_used           [      4096];

  function automatic int line_index(input line_t line);
    for (int p = 0; p < POOL_PAGES; p++) begin
      if (pool_page[p] == line[29:6]) return p * 64 + int'(line[5:0]);
    end
    return -1;
  endfunction

  task automatic model_reset();
    for (int i = 0; i < POOL_LINES; i++) begin
      mc_valid[i] = 0;
      mc_stamp[i] = '0;
      mc_ptr[i]   = '0;
      mp_valid[i] = 0;
      mp_stamp[i] = '0;
      mp_ptr[i]   = '0;
    end
    mp_exists       = 0;
    model_gen_known = 0;
    model_lost      = 0;
    fwd_window      = 0;
  endtask

  task automatic model_gen_seen(input gen_t gen);
    if (!model_gen_known) begin
      model_gen_known = 1;
      model_gen       = gen;
    end else if (gen != model_gen && !model_lost) begin
      for (int i = 0; i < POOL_LINES; i++) begin
        mp_valid[i] = mc_valid[i];
        mp_stamp[i] = mc_stamp[i];
        mp_ptr[i]   = mc_ptr[i];
        mc_valid[i] = 0;
        mc_stamp[i] = '0;
        mc_ptr[i]   = '0;
      end
      mp_exists  = 1;
      fwd_window = REDO;
      model_gen  = gen;
    end else begin
      model_gen = gen;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Outstanding operations
  // ---------------------------------------------------------------------------
  bit                os_busy             [MAX_ENT];
  dec_req_t          os_op               [MAX_ENT];
  line_t             os_line             [MAX_ENT];
  epoch_t            os_epoch            [MAX_ENT];
  dec_kind_e         os_kind             [MAX_ENT];
  gen_t              os_gen              [MAX_ENT];
  stamp_t            os_stamp            [MAX_ENT];
  logic        [7:0] os_tag              [MAX_ENT];
  bit                os_fill             [MAX_ENT];
  bit                os_abort            [MAX_ENT];
  longint            os_seq              [MAX_ENT];
  longint            issue_seq = 0;
  longint            answered = 0;
  longint            issued = 0;
  longint            n_logged_before = 0;
  longint            n_log = 0;
  longint            n_fwd = 0;
  longint            n_rel_off = 0;
  longint            mark_seq            [     64];
  int unsigned       mark_head = 0;
  int unsigned       mark_tail = 0;
  int unsigned       marks_out = 0;
  longint            first_take = -1;
  longint            last_answer = 0;

  // Fills first, so that a fill and its release in one cycle pair up
  bit                lost_q = 0;
  bit                ecc_seen = 0;

  always @(posedge clk) if (ecc_uncorr) ecc_seen <= 1'b1;

  always @(posedge clk) begin
    if (rst_n) begin
      if (fill_valid) match_fill();
      if (rel_valid) check_answer(rel_ent, 1'b0, '0);
      if (log_valid && log_ready) begin
        if (log_req.kind == DEC_MARK) begin
          for (int e = 0; e < MAX_ENT; e++) begin
            if (os_busy[e] && os_seq[e] < mark_seq[mark_head%64])
              fail("mark passed an older operation");
          end
          mark_head++;
          model_gen_seen(log_req.epoch.gen);
          marks_out++;
        end else begin
          check_answer(log_req.ent, 1'b1, log_req);
        end
      end
      if (trie_lost) lost_q <= 1'b1;
      if (start) lost_q <= 1'b0;
    end
  end

  task automatic match_fill();
    int best;
    best = -1;
    for (int e = 0; e < MAX_ENT; e++) begin
      if (os_busy[e] && !os_fill[e] && os_line[e] == fill.line &&
          (best < 0 || os_seq[e] < os_seq[best])) begin
        best = e;
      end
    end
    if (best < 0) fail($sformatf("filter fill for line %h with no operation", fill.line));
    else begin
      os_fill[best] = 1;
      if (fill.tag != os_tag[best]) fail("filter fill with a wrong tag");
    end
  endtask

  // A release can overtake the queued log request of an older operation on
  // the same line, so answers are applied to the model in issue order per line.
  int unsigned dq_count = 0;
  ent_t        dq_ent       [MAX_ENT];
  bit          dq_is_log    [MAX_ENT];
  log_req_t    dq_lr        [MAX_ENT];

  function automatic bit older_open(input ent_t ent);
    for (int e = 0; e < MAX_ENT; e++) begin
      if (os_busy[e] && os_line[e] == os_line[ent] && os_seq[e] < os_seq[ent]) return 1;
    end
    return 0;
  endfunction

  task automatic check_answer(input ent_t ent, input bit is_log, input log_req_t lr);
    bit progress;
    if (!os_busy[ent]) begin
      fail($sformatf("answer for entry %0d with no operation", ent));
      return;
    end
    if (older_open(ent)) begin
      dq_ent[dq_count]    = ent;
      dq_is_log[dq_count] = is_log;
      dq_lr[dq_count]     = lr;
      dq_count++;
      return;
    end
    apply_answer(ent, is_log, lr);
    do begin
      progress = 0;
      for (int i = 0; i < dq_count; i++) begin
        if (!older_open(dq_ent[i])) begin
          apply_answer(dq_ent[i], dq_is_log[i], dq_lr[i]);
          for (int j = i; j + 1 < dq_count; j++) begin
            dq_ent[j]    = dq_ent[j+1];
            dq_is_log[j] = dq_is_log[j+1];
            dq_lr[j]     = dq_lr[j+1];
          end
          dq_count--;
          progress = 1;
          break;
        end
      end
    end while (progress);
  endtask

  task automatic apply_answer(input ent_t ent, input bit is_log, input log_req_t lr);
    int idx;
    bit seen_before;
    os_busy[ent] = 0;
    answered++;
    last_answer = cycle;
    model_gen_seen(os_gen[ent]);
    idx = line_index(os_line[ent]);
    if (lost_q || !enable) begin
      if (is_log) fail("log request while tracking is lost");
      n_rel_off++;
      return;
    end
    if (!os_fill[ent]) begin
      fail($sformatf("entry %0d answered with no filter fill", ent));
    end
    seen_before = (idx >= 0) && mc_valid[idx] && (mc_stamp[idx] == os_stamp[ent]);
    if (idx < 0) seen_before = 0;
    if (seen_before) begin
      n_logged_before++;
      if (is_log) fail($sformatf("line %h logged twice in one interval", os_line[ent]));
    end else begin
      if (idx >= 0) begin
        mc_valid[idx] = 1;
        mc_stamp[idx] = os_stamp[ent];
      end
      if (os_abort[ent]) begin
        if (is_log) fail("log request in an aborted interval");
      end else if (!is_log) begin
        fail($sformatf("line %h released but never logged", os_line[ent]));
      end else begin
        n_log++;
        if (lr.kind != os_kind[ent] || lr.line != os_line[ent] || lr.epoch != os_epoch[ent]) begin
          fail("log request fields differ from the operation");
        end
        check_forward(idx, lr.fwd, lr.fwd_ptr);
      end
    end
  endtask

  task automatic check_forward(input int idx, input bit fwd, input mptr_t ptr);
    bit wanted;
    wanted = REDO && fwd_window && mp_exists && (idx >= 0) && mp_valid[idx] && (mp_ptr[idx] == '0);
    if (fwd) begin
      n_fwd++;
      if (!wanted) fail("forward of a line the previous trie does not need");
      if (ptr == '0 || mptr_used[ptr%4096]) fail("forward pointer zero or reused");
      mptr_used[ptr%4096] = 1;
      if (idx >= 0) mp_ptr[idx] = ptr;
    end else if (wanted) begin
      if (alloc_fails == 0) fail("previous-trie line not forwarded");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Operation driver
  // ---------------------------------------------------------------------------
  dec_req_t    q_op            [4096];
  int unsigned q_head = 0;
  int unsigned q_tail = 0;
  bit          drive_abort = 0;

  function automatic int free_ent(input dec_kind_e kind);
    int lo;
    int hi;
    lo = (kind == DEC_HINT) ? 16 : 0;
    hi = (kind == DEC_HINT) ? 20 : 16;
    for (int e = lo; e < hi; e++) if (!os_busy[e]) return e;
    return -1;
  endfunction

  always @(posedge clk) begin
    int e;
    dec_req_t next;
    if (!rst_n) begin
      op_valid <= 1'b0;
    end else begin
      if (op_valid && op_ready) begin
        q_head++;
        if (first_take < 0) first_take = cycle;
        if (op.kind == DEC_MARK) begin
          mark_seq[mark_tail%64] = issue_seq;
          mark_tail++;
        end else begin
          os_busy[op.ent]  = 1;
          os_op[op.ent]    = op;
          os_line[op.ent]  = op.line;
          os_epoch[op.ent] = op.epoch;
          os_kind[op.ent]  = op.kind;
          os_gen[op.ent]   = op.epoch.gen;
          os_stamp[op.ent] = op.epoch.stamp;
          os_tag[op.ent]   = op.epoch.gin[7:0];
          os_line[op.ent]  = op.line;
          os_epoch[op.ent] = op.epoch;
          os_kind[op.ent]  = op.kind;
          os_fill[op.ent]  = 0;
          os_abort[op.ent] = drive_abort;
          os_seq[op.ent]   = issue_seq;
          issued++;
        end
        issue_seq++;
      end
      if (op_valid && !op_ready) begin
        // Hold the offered operation until it is taken
      end else if (q_head != q_tail) begin
        op_valid <= 1'b0;
        next = q_op[q_head%4096];
        if (next.kind == DEC_MARK) begin
          op_valid <= 1'b1;
          op       <= next;
        end else begin
          e = free_ent(next.kind);
          if (e >= 0) begin
            next.ent = ent_t'(e);
            op_valid <= 1'b1;
            op       <= next;
          end
        end
      end else begin
        op_valid <= 1'b0;
      end
    end
  end

  task automatic push_op(input dec_kind_e kind, input line_t line, input epoch_t epoch);
    dec_req_t d;
    d.kind = kind;
    d.ent = '0;
    d.line = line;
    d.epoch = epoch;
    q_op[q_tail%4096] = d;
    q_tail++;
  endtask

  task automatic wait_drain();
    longint t0;
    t0 = cycle;
    while (q_head != q_tail || answered != issued || !idle || log_valid) begin
      @(posedge clk);
      if (cycle - t0 > 400_000) begin
        $display("FAIL: drain timeout");
        $finish;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Previous-trie claims, one at a time
  // ---------------------------------------------------------------------------
  longint n_claim_alloc = 0;
  longint n_claim_skip = 0;

  task automatic do_claim(input line_t line);
    int idx;
    longint t0;
    bit wanted;
    idx = line_index(line);
    @(posedge clk);
    pclaim_valid <= 1'b1;
    pclaim_line  <= line;
    do @(posedge clk); while (!pclaim_ready);
    pclaim_valid <= 1'b0;
    t0 = cycle;
    while (!pclaim_rsp_valid) begin
      @(posedge clk);
      if (cycle - t0 > 20_000) begin
        $display("FAIL: claim timeout");
        $finish;
      end
    end
    wanted = mp_exists && idx >= 0 && mp_valid[idx] && mp_ptr[idx] == '0;
    if (lost_q) begin
      if (pclaim_rsp.rsp != CLAIM_FAIL) fail("claim answered while tracking is lost");
    end else if (pclaim_rsp.rsp == CLAIM_ALLOC) begin
      n_claim_alloc++;
      if (!wanted) fail($sformatf("claim of %h allocated though not needed", line));
      if (pclaim_rsp.ptr == '0 || mptr_used[pclaim_rsp.ptr%4096]) fail("claim pointer reused");
      mptr_used[pclaim_rsp.ptr%4096] = 1;
      mp_ptr[idx] = pclaim_rsp.ptr;
    end else if (pclaim_rsp.rsp == CLAIM_SKIP) begin
      n_claim_skip++;
      if (wanted) fail($sformatf("claim of %h skipped though needed", line));
    end else if (alloc_fails == 0) begin
      fail("claim failed with no allocation failure");
    end
  endtask

  // ---------------------------------------------------------------------------
  // DRAM image walk
  // ---------------------------------------------------------------------------
  function automatic logic [127:0] read_sector(input int slot, input bit is_int, input int node,
                                               input int sector);
    longint addr;
    logic [127:0] data;
    addr = META_BYTE + longint'(slot) * SLOT_BEATS * 16 +
        (is_int ? longint'(node) * 1024 : longint'(INT_NODES) * 1024 + longint'(node) * 512) +
        sector * 16;
    data = dmem[addr_beat(addr)];
    if (data[127:96] != tb_sector_crc(
            data[95:0], {is_int ? 2'd1 : 2'd0, 24'(node), 6'(sector)}
        )) begin
      fail($sformatf("stored sector at %h fails its CRC", addr));
    end
    return data;
  endfunction

  task automatic check_image(input int slot, input bit use_prev);
    int node;
    logic [127:0] sec;
    leaf_ent_t ent;
    bit m_valid;
    stamp_t m_stamp;
    mptr_t m_ptr;
    int checked;
    checked = 0;
    for (int idx = 0; idx < POOL_LINES; idx++) begin
      line_t line;
      line    = {pool_page[idx/64], 6'(idx % 64)};
      m_valid = use_prev ? mp_valid[idx] : mc_valid[idx];
      m_stamp = use_prev ? mp_stamp[idx] : mc_stamp[idx];
      m_ptr   = use_prev ? mp_ptr[idx] : mc_ptr[idx];
      node    = 0;
      for (int level = 0; level < 3 && node >= 0; level++) begin
        int k;
        k = (level == 0) ? int'(line[29:22]) : (level == 1) ? int'(line[21:14]) : int'(line[13:6]);
        sec = read_sector(slot, 1'b1, node, k / 4);
        node = int'(sec[(k%4)*24+:24]);
        if (node == 0) node = -1;
      end
      if (node < 0) begin
        if (m_valid) fail($sformatf("line %h missing from the stored trie", line));
        continue;
      end
      sec = read_sector(slot, 1'b0, node, int'(line[5:1]));
      ent = line[0] ? sec[95:48] : sec[47:0];
      if (ent.valid != m_valid || (m_valid && (ent.stamp != m_stamp || ent.ptr != m_ptr)) ||
          ent.folded || ent.rsvd != '0) begin
        fail($sformatf(
             "stored entry of %h is %h, model valid %0d stamp %0d ptr %0d",
             line,
             ent,
             m_valid,
             m_stamp,
             m_ptr
             ));
      end
      checked += m_valid;
    end
    $display("  image of slot %0d: %0d valid lines match", slot, checked);
  endtask

  task automatic check_formatted(input int slot);
    int bad;
    bad = 0;
    for (int i = slot * SLOT_BEATS; i < (slot + 1) * SLOT_BEATS; i++) begin
      if (dmem[i] != {tb_sector_crc('0, beat_pos(i)), 96'h0}) bad++;
    end
    if (bad != 0) fail($sformatf("slot %0d has %0d beats not formatted", slot, bad));
  endtask

  // ---------------------------------------------------------------------------
  // Sequences
  // ---------------------------------------------------------------------------
  epoch_t epoch;

  task automatic next_interval(input bit new_gen);
    epoch.gin = epoch.gin + 1;
    if (new_gen) begin
      epoch.gen   = epoch.gen + 1;
      epoch.stamp = '0;
    end else begin
      epoch.stamp = epoch.stamp + 1;
    end
    push_op(DEC_MARK, {pool_page[0], 6'h0}, epoch);
  endtask

  task automatic do_start();
    longint t0;
    @(posedge clk);
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    t0 = cycle;
    while (!start_done) begin
      @(posedge clk);
      if (cycle - t0 > 600_000) begin
        $display("FAIL: start timeout");
        $finish;
      end
    end
    model_reset();
  endtask

  line_t recent[8];

  task automatic random_ops(input int count);
    for (int i = 0; i < count; i++) begin
      int p;
      line_t line;
      p = rnd(100) < 70 ? rnd(RAND_PAGES / 4) : rnd(RAND_PAGES);
      line = {pool_page[p], 6'(rnd(64))};
      if (rnd(100) < 30) line = recent[rnd(8)];
      recent[rnd(8)] = line;
      push_op((rnd(8) == 0) ? DEC_HINT : DEC_WRITE, line, epoch);
    end
  endtask

  task automatic wait_slot_ready();
    longint t0;
    t0 = cycle;
    while (!slot_ready) begin
      @(posedge clk);
      if (cycle - t0 > 400_000) begin
        $display("FAIL: slot ready timeout");
        $finish;
      end
    end
  endtask

  int unsigned cur_slot_tb;
  int unsigned prev_slot_tb;
  int unsigned spare_slot_tb;

  task automatic tb_swap();
    int unsigned old_prev;
    old_prev      = prev_slot_tb;
    prev_slot_tb  = cur_slot_tb;
    cur_slot_tb   = spare_slot_tb;
    spare_slot_tb = old_prev;
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    longint t_stream;
    longint ar0;
    longint w0;
    int n_stream;

    rst_n               = 1'b0;
    start               = 1'b0;
    enable              = 1'b1;
    abort               = 1'b0;
    pclaim_valid        = 1'b0;
    pclaim_line         = '0;
    fwd_done            = 1'b0;
    scrub_tick          = 1'b0;
    cfg                 = '0;
    cfg.meta_base       = page_t'(META_PAGE);
    cfg.meta_slot_pages = 24'(SLOT_PAGES);
    cfg.meta_int_nodes  = 24'(INT_NODES);
    for (int i = 0; i < MAX_ENT; i++) os_busy[i] = 0;
    for (int i = 0; i < 8; i++) recent[i] = {24'h11_0500, 6'(i)};
    for (int i = 0; i < 4096; i++) mptr_used[i] = 0;

    // Pages spread over a few root, level-1 and level-2 entries
    for (int p = 0; p < STREAM_PAGES; p++) pool_page[RAND_PAGES+p] = STREAM_BASE + page_t'(p);
    pool_page[POOL_PAGES-1] = HIT_PAGE;
    for (int p = 0; p < RAND_PAGES; p++) begin
      bit dup;
      do begin
        pool_page[p] = {
          8'(8'h11 + 8'h40 * rnd(3)), 8'(8'h05 + rnd(2) * 8'h80), 8'(rnd(4) * 8'h40 + rnd(6))
        };
        dup = 0;
        for (int q = 0; q < p; q++) if (pool_page[q] == pool_page[p]) dup = 1;
      end while (dup);
    end
    model_reset();
    epoch.gin   = 32'd100;
    epoch.stamp = 7'd0;
    epoch.gen   = 16'd7;

    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    // Start formats all three slots
    do_start();
    for (int s = 0; s < 3; s++) check_formatted(s);
    cur_slot_tb   = 0;
    spare_slot_tb = 1;
    prev_slot_tb  = 2;
    $display("start: three slots formatted, %0d format beats", fmt_beats);

    // Random streams over intervals and generations; the slower simulator
    // runs fewer intervals
    if (!$value$plusargs("intervals=%d", n_intervals)) n_intervals = 24;
    for (int interval = 0; interval < n_intervals; interval++) begin
      bit new_gen;
      random_ops(40 + rnd(60));
      new_gen = (interval % 5 == 4);
      if (new_gen) begin
        wait_drain();
        wait_slot_ready();
        check_formatted(spare_slot_tb);
        tb_swap();
      end
      next_interval(new_gen);
      if (interval % 7 == 3) begin
        wait_drain();
        drive_abort = 1;
        abort       = 1'b1;
        random_ops(30);
        wait_drain();
        drive_abort = 0;
        abort       = 1'b0;
      end
      if (REDO && new_gen) begin
        // Forwarding window with claims from the copier stand-in
        // One window also sees allocation failures
        log_ready_pct = 100;
        wait_drain();
        alloc_fails    = 0;
        alloc_fail_pct = (interval == 14) ? 30 : 0;
        random_ops(30);
        for (int c = 0; c < 12; c++) begin
          int p;
          p = rnd(RAND_PAGES / 4);
          do_claim({pool_page[p], 6'(rnd(64))});
        end
        wait_drain();
        if (alloc_fail_pct != 0) $display("window with %0d allocation failures", alloc_fails);
        if (alloc_fail_pct != 0 && alloc_fails == 0) fail("no allocation failure was produced");
        alloc_fail_pct = 0;
        alloc_fails    = 0;
      end
      if (REDO && interval % 5 == 1) begin
        wait_drain();
        @(posedge clk);
        fwd_done <= 1'b1;
        @(posedge clk);
        fwd_done <= 1'b0;
        fwd_window = 0;
      end
      if (interval % 3 == 2) begin
        repeat (rnd(50)) @(posedge clk);
        scrub_tick <= 1'b1;
        @(posedge clk);
        scrub_tick <= 1'b0;
      end
      ready_pct     = 40 + rnd(61);
      log_ready_pct = 50 + rnd(51);
    end
    log_ready_pct = 100;
    wait_drain();
    $display(
        "random: %0d operations, %0d logged before, %0d logged, %0d forwarded, %0d claims allocated, %0d skipped",
        issued, n_logged_before, n_log, n_fwd, n_claim_alloc, n_claim_skip);

    // Stored image of the previous trie after the window closes
    if (REDO) begin
      @(posedge clk);
      fwd_done <= 1'b1;
      @(posedge clk);
      fwd_done <= 1'b0;
      fwd_window = 0;
      repeat (4) @(posedge clk);
      wait_drain();
      if (mp_exists) check_image(prev_slot_tb, 1'b1);

      // A new generation writes the current trie back
      wait_slot_ready();
      tb_swap();
      next_interval(1'b1);
      wait_drain();
      repeat (4) @(posedge clk);
      wait_drain();
      check_image(prev_slot_tb, 1'b1);
    end

    // Lost trie: a bit flip on the next fill
    wait_slot_ready();
    tb_swap();
    next_interval(1'b1);
    wait_drain();
    flip_arm = 1;
    random_ops(20);
    begin
      longint t0;
      t0 = cycle;
      while (!trie_lost) begin
        @(posedge clk);
        if (cycle - t0 > 50_000) begin
          fail("no lost-trie report after a corrupted fill");
          break;
        end
      end
      if (trie_lost) begin
        model_lost = 1;
        if (longint'(lost_addr) != flip_addr)
          fail($sformatf("lost address %h, flipped %h", lost_addr, flip_addr));
        else $display("lost trie: reported at %h", lost_addr);
      end
    end
    wait_drain();
    random_ops(20);
    if (REDO) do_claim({pool_page[0], 6'h1});
    wait_drain();
    if (n_rel_off < 20) fail("operations after the loss were not released");

    // Restart, then measure the first-write stream on new pages at latency 40
    do_start();
    cur_slot_tb = 0;
    spare_slot_tb = 1;
    prev_slot_tb = 2;
    lat_min = 40;
    lat_span = 1;
    ready_pct = 100;
    repeat (20) @(posedge clk);
    n_stream   = 128;
    first_take = -1;
    ar0        = ar_beats;
    w0         = w_beats;
    for (int i = 0; i < n_stream; i++) begin
      push_op(DEC_WRITE, {STREAM_BASE + page_t'(i), 6'(i % 64)}, epoch);
    end
    wait_drain();
    t_stream = last_answer - first_take + 1;
    $display(
        "RATE new-page first writes: %0d ops in %0d cycles, %0.2f cycles per op, %0.2f read beats and %0.2f write beats per op",
        n_stream, t_stream, real'(t_stream) / n_stream, real'(ar_beats - ar0) / n_stream,
        real'(w_beats - w0) / n_stream);
    if (real'(t_stream) / n_stream > 12.0)
      fail("new-page first-write stream slower than 12 cycles per op");

    // Leaf hits: first writes to a resident leaf, then logged-before answers
    push_op(DEC_WRITE, {HIT_PAGE, 6'(0)}, epoch);
    wait_drain();
    first_take = -1;
    for (int i = 1; i < 64; i++) push_op(DEC_WRITE, {HIT_PAGE, 6'(i)}, epoch);
    wait_drain();
    t_stream = last_answer - first_take + 1;
    $display("RATE leaf-hit first writes: %0.2f cycles per op", real'(t_stream) / 63);
    if (real'(t_stream) / 63 > 4.0) fail("leaf-hit stream slower than 4 cycles per op");
    first_take = -1;
    for (int i = 0; i < 64; i++) push_op(DEC_WRITE, {HIT_PAGE, 6'(i)}, epoch);
    wait_drain();
    t_stream = last_answer - first_take + 1;
    $display("RATE leaf-hit logged-before: %0.2f cycles per op", real'(t_stream) / 64);
    if (real'(t_stream) / 64 > 4.0) fail("logged-before stream slower than 4 cycles per op");

    // Lost trie: two flipped bits in a node cache word
    begin
      int frame;
      longint t0;
      frame = -1;
      for (int f = 0; f < 32; f++) begin
        if (dut.u_cache.u_leaf.tag_valid_r[f] && dut.u_cache.u_leaf.tag_key_r[f] == HIT_PAGE) begin
          frame = f;
        end
      end
      if (frame < 0) begin
        fail("resident leaf not found for the ECC test");
      end else begin
        dut.u_cache.u_leaf.u_ram.flip_bit(10'(frame * 32), 8'd3);
        dut.u_cache.u_leaf.u_ram.flip_bit(10'(frame * 32), 8'd70);
        push_op(DEC_WRITE, {HIT_PAGE, 6'(1)}, epoch);
        t0 = cycle;
        while (!trie_lost) begin
          @(posedge clk);
          if (cycle - t0 > 5_000) begin
            fail("no lost-trie report after an uncorrectable node cache error");
            break;
          end
        end
        if (trie_lost && (longint'(lost_addr) < META_BYTE + INT_NODES * 1024 ||
                          (longint'(lost_addr) - META_BYTE - INT_NODES * 1024) % 512 != 0)) begin
          fail($sformatf("lost address %h is not sector 0 of a leaf", lost_addr));
        end else if (trie_lost) begin
          $display("lost trie: node cache ECC error reported at %h", lost_addr);
        end
      end
      wait_drain();
      if (!ecc_seen) fail("uncorrectable node cache error not reported on o_ecc_uncorr");
    end

    // Restart before the next loss
    do_start();
    cur_slot_tb   = 0;
    spare_slot_tb = 1;
    prev_slot_tb  = 2;

    // Lost trie: an error response on a fill of a fresh trie
    wait_slot_ready();
    tb_swap();
    next_interval(1'b1);
    wait_drain();
    rerr_arm  = 1;
    flip_addr = -1;
    random_ops(10);
    begin
      longint t0;
      t0 = cycle;
      while (!trie_lost) begin
        @(posedge clk);
        if (cycle - t0 > 50_000) begin
          fail("no lost-trie report after a fill error response");
          break;
        end
      end
      if (trie_lost && longint'(lost_addr) != flip_addr)
        fail("lost address differs from the failed fill");
      else if (trie_lost) $display("lost trie: error response reported at %h", lost_addr);
    end
    wait_drain();

    repeat (20) @(posedge clk);
    if (errors == 0) $display("PASS tb_trie (REDO_EN=%0d), %0d operations", REDO, issued);
    else $display("FAIL tb_trie: %0d errors", errors);
    $finish;
  end

endmodule
