// =============================================================================
// fj_ref_model.sv : shadow memory, snapshots and interval predictions
// =============================================================================

module fj_ref_model
  import fj_tb_pkg::*;
#(
    parameter int ID_W    = 6,
    parameter int REDO_EN = 1
) (
    input logic            clk,
    input logic            rst_n,
    input logic            awvalid,
    input logic            awready,
    input logic [ID_W-1:0] awid,
    input logic [    35:0] awaddr,
    input logic [     7:0] awlen,
    input logic [     2:0] awsize,
    input logic [     1:0] awburst,
    input logic            wvalid,
    input logic            wready,
    input logic [   127:0] wdata,
    input logic [    15:0] wstrb,
    input logic            wlast,
    input logic            arvalid,
    input logic            arready,
    input logic [ID_W-1:0] arid,
    input logic [    35:0] araddr,
    input logic [     7:0] arlen,
    input logic [     2:0] arsize,
    input logic [     1:0] arburst,
    input logic            rvalid,
    input logic            rready,
    input logic [ID_W-1:0] rid,
    input logic [   127:0] rdata,
    input logic [     1:0] rresp,
    input logic            rlast,
    input logic            hint_valid,
    input logic            hint_ready,
    input logic [    35:0] hint_addr,
    input logic            quiesce_req,
    input logic            quiesce_mode,
    input logic            quiesce_ack
);

  localparam int MAXRET = 16;
  localparam int PW = 256;
  localparam int RQ = 256;
  localparam int NID = 1 << ID_W;
  localparam int RETAINED_MAX = 8;
  // A restored chain can keep entries some 20 generations behind GEN
  localparam int BSNAPS = 32;

  // ---------------------------------------------------------------------------
  // Programming as the tests wrote it
  // ---------------------------------------------------------------------------
  logic [ 35:0] cfg_base       [         4];
  int           cfg_pages      [         4];
  logic [ 35:0] cfg_ring_base;
  int           cfg_ring_pages;
  logic [ 35:0] cfg_meta_base;
  int           cfg_slot_pages;
  int           cfg_int_nodes;
  int           cfg_ratio;

  // ---------------------------------------------------------------------------
  // Interval state
  // ---------------------------------------------------------------------------
  bit           enabled;
  int           cur_gin;
  int           start_gin;
  int           stamp;
  int           gen;
  bit           trie_lost;
  bit           redo_forced;
  int           ret_n;
  int           ret_gin        [    MAXRET];
  int           ret_slot       [    MAXRET];
  int           ret_records    [    MAXRET];
  bit           ret_aborted    [    MAXRET];
  int           ret_bnd        [    MAXRET];
  int           dropped;
  int           overflows;
  int           advances;
  int           rb_depth;
  bit           rb_expect_fail;
  bit           skip_advance;
  int           rb_done;
  int           rb_target_gin;
  bit           shadow_valid;
  int           lost_gin;
  bit           aborted_any    [       256];

  // Redo boundaries since the start, predicted or told by the GEN reads
  bit           bnd_told;
  bit           bnd_unknown;
  int           bnd_count;

  logic [511:0] shadow         [DATA_LINES];

  // Memory at every advance and at every redo boundary, kept across resets
  logic [511:0] adv_snap       [SNAP_LINES];
  int           adv_gin;
  int           adv_count;
  int           resyncs;
  logic [511:0] bsnap          [    BSNAPS] [SNAP_LINES];
  int           bsnap_gen      [    BSNAPS];
  int           bsnap_gin      [    BSNAPS];
  logic [511:0] snap           [    MAXRET] [SNAP_LINES];
  bit           snap_used      [    MAXRET];

  int           pred_gin       [SNAP_LINES];
  int           pred_prev      [SNAP_LINES];
  // Interval of the last write or hint decided on each line, logged or not
  int           touch_gin      [SNAP_LINES];
  int           rec_pred       [       256];

  // Accepted L2 writes, for the DRAM monitor
  bit           pw_on          [        PW];
  logic [ 29:0] pw_line        [        PW];
  int           pw_gin         [        PW];
  bit           pw_log         [        PW];
  int           pw_order       [        PW];
  int           pw_count;

  // ---------------------------------------------------------------------------
  // Write and read trackers
  // ---------------------------------------------------------------------------
  logic [ 35:0] wt_addr        [        PW];
  logic [  7:0] wt_len         [        PW];
  logic [  1:0] wt_burst       [        PW];
  bit           wt_legal       [        PW];
  int wt_head, wt_tail, wt_beat;
  int           aw_total;
  int           applied;

  logic [ 35:0] rq_addr  [RQ];
  logic [  7:0] rq_len   [RQ];
  logic [  1:0] rq_burst [RQ];
  int           rq_after [RQ];
  bit           rq_ready [RQ];
  logic [511:0] rq_line  [RQ];
  int rq_head_resolve, rq_tail;
  int          ro             [NID] [64];
  int          ro_head        [NID];
  int          ro_tail        [NID];
  int          r_beat         [NID];
  int          reads_checked;
  int          writes_applied;
  int          errors;
  int          seq_clock;
  logic [35:0] trace_line;

  bit          q_seen_ack;
  bit          q_mode_ack;
  bit          q_req_prev;

  // ---------------------------------------------------------------------------
  // Address classes
  // ---------------------------------------------------------------------------
  function automatic bit is_protected(input logic [35:0] a);
    for (int r = 0; r < 4; r++) begin
      if (cfg_pages[r] != 0 && a >= cfg_base[r] && a < cfg_base[r] + (36'(cfg_pages[r]) << 12))
        return 1;
    end
    return 0;
  endfunction

  function automatic bit in_ring(input logic [35:0] a);
    return a >= cfg_ring_base && a < cfg_ring_base + (36'(cfg_ring_pages) << 12);
  endfunction

  function automatic bit in_meta(input logic [35:0] a);
    return a >= cfg_meta_base && a < cfg_meta_base + 36'(3 * cfg_slot_pages) * 36'd4096;
  endfunction

  function automatic int line_index(input logic [35:0] a);
    return int'(a[19:6]);
  endfunction

  function automatic bit in_window(input logic [35:0] a);
    return a[35:20] == 16'd0;
  endfunction

  function automatic bit legal_burst(input logic [35:0] a, input logic [7:0] len,
                                     input logic [2:0] size, input logic [1:0] burst);
    if (size != 3'd4) return 0;
    if (burst == 2'b01) return len <= 8'd3 && (int'(a[5:4]) + int'(len)) <= 3;
    if (burst == 2'b10) return a[3:0] == 4'd0 && (len == 8'd1 || len == 8'd3);
    return 0;
  endfunction

  function automatic logic [35:0] beat_addr(input logic [35:0] a, input logic [7:0] len,
                                            input logic [1:0] burst, input int i);
    logic [35:0] wrap_bytes, base;
    if (burst == 2'b10) begin
      wrap_bytes = (36'(len) + 1) << 4;
      base = a & ~(wrap_bytes - 1);
      return base + ((a - base + 36'(i * 16)) & (wrap_bytes - 1));
    end
    return {a[35:4], 4'h0} + 36'(i * 16);
  endfunction

  // In redo builds no depth reaches before the boundary that began the
  // previous generation, or before the start while there is none
  function automatic int retained();
    int n;
    n = 0;
    for (int i = ret_n - 1; i >= 0; i--) begin
      if (ret_aborted[i]) break;
      if (REDO_EN != 0 && ret_bnd[i] + 1 < bnd_count) break;
      n++;
    end
    if (n > RETAINED_MAX) n = RETAINED_MAX;
    if (n > cfg_ratio) n = cfg_ratio;
    return n;
  endfunction

  function automatic bit gin_aborted(input int gin);
    for (int i = 0; i < ret_n; i++) if (ret_gin[i] == gin) return ret_aborted[i];
    return aborted_any[gin%256];
  endfunction

  function automatic int ring_capacity();
    return cfg_ring_pages * RECORDS_PER_PAGE;
  endfunction

  // ---------------------------------------------------------------------------
  // Programming tasks
  // ---------------------------------------------------------------------------
  task automatic fail(input string msg);
    errors++;
    if (errors <= 10) $display("[%0t] REF ERROR: %s", $time, msg);
  endtask

  task automatic set_region(input int r, input logic [35:0] base, input int pages);
    cfg_base[r]  = base;
    cfg_pages[r] = pages;
    if (pages != 0 && (base + (36'(pages) << 12)) > DATA_BASE + 36'(SNAP_LINES * 64))
      $display("REF: region %0d leaves the snapshot window", r);
  endtask

  // Start done: the first interval begins with a fresh ring
  task automatic started();
    enabled   = 1;
    trie_lost = 0;
    redo_forced = 0;
    cur_gin++;
    start_gin = cur_gin;
    stamp = 0;
    gen = (gen + 1) % 65536;
    bnd_count = 0;
    bnd_unknown = 0;
    ret_n = 0;
    for (int i = 0; i < MAXRET; i++) snap_used[i] = 0;
    for (int i = 0; i < SNAP_LINES; i++) begin
      pred_gin[i]  = -1;
      pred_prev[i] = -1;
      touch_gin[i] = -1;
    end
    push_interval();
  endtask

  task automatic stopped();
    enabled = 0;
    ret_n   = 0;
    for (int i = 0; i < MAXRET; i++) snap_used[i] = 0;
  endtask

  // The engine keeps the segments of the eight newest intervals, so an older
  // one leaves without a wrap drop and no longer counts against the ring
  task automatic push_interval();
    int slot;
    if (ret_n == RETAINED_MAX) begin
      snap_used[ret_slot[0]] = 0;
      for (int i = 1; i < RETAINED_MAX; i++) begin
        ret_gin[i-1] = ret_gin[i];
        ret_slot[i-1] = ret_slot[i];
        ret_records[i-1] = ret_records[i];
        ret_aborted[i-1] = ret_aborted[i];
        ret_bnd[i-1] = ret_bnd[i];
      end
      ret_n--;
    end
    slot = 0;
    while (snap_used[slot]) slot++;
    snap_used[slot] = 1;
    for (int i = 0; i < SNAP_LINES; i++) snap[slot][i] = shadow[i];
    if (in_window(trace_line))
      $display(
          "[%0d] TRACE snapshot of interval %0d: %h",
          tb_top.cycle,
          cur_gin,
          shadow[line_index(
              trace_line
          )]
      );
    ret_gin[ret_n] = cur_gin;
    ret_slot[ret_n] = slot;
    ret_records[ret_n] = 0;
    ret_aborted[ret_n] = trie_lost;
    ret_bnd[ret_n] = bnd_count;
    tb_top.u_mon.retire_interval(cur_gin - 256);
    aborted_any[cur_gin%256] = trie_lost;
    rec_pred[cur_gin%256] = 0;
    ret_n++;
  endtask

  task automatic abort_current();
    if (ret_n > 0) ret_aborted[ret_n-1] = 1;
    aborted_any[cur_gin%256] = 1;
  endtask

  task automatic lose_trie();
    trie_lost = 1;
    lost_gin  = cur_gin;
    abort_current();
  endtask

  // A lost trie forces the next advance to be a redo boundary, and logging
  // resumes in the interval it opens. The prediction misses postponed
  // boundaries, so while the testbench reads GEN after every advance the
  // rollback limit follows those reads instead.
  task automatic advance();
    cur_gin++;
    advances++;
    stamp++;
    if (stamp >= cfg_ratio || trie_lost || redo_forced) begin
      stamp = 0;
      gen   = (gen + 1) % 65536;
      if (!bnd_told) bnd_count++;
    end
    if (bnd_told && REDO_EN != 0) bnd_unknown = 1;
    trie_lost = 0;
    redo_forced = 0;
    push_interval();
    for (int i = 0; i < SNAP_LINES; i++) adv_snap[i] = shadow[i];
    adv_gin = cur_gin;
    adv_count++;
  endtask

  task automatic take_snapshot();
    for (int i = 0; i < SNAP_LINES; i++) adv_snap[i] = shadow[i];
  endtask

  // The advance last seen opened generation g
  task automatic boundary_seen(input int g);
    int k;
    k = g % BSNAPS;
    for (int i = 0; i < SNAP_LINES; i++) bsnap[k][i] = adv_snap[i];
    bsnap_gen[k] = g;
    bsnap_gin[k] = adv_gin;
  endtask

  // GEN read after the advance last seen, moved says whether it changed
  task automatic gen_told(input bit moved);
    if (moved) begin
      bnd_count++;
      if (ret_n > 0) ret_bnd[ret_n-1] = bnd_count;
    end
    bnd_unknown = 0;
  endtask

  function automatic bit has_bsnap(input int g);
    return bsnap_gen[g%BSNAPS] == g;
  endfunction

  function automatic logic [511:0] bsnap_line(input int g, input int li);
    return bsnap[g%BSNAPS][li];
  endfunction

  // Restore the protected lines of the snapshot window, then start a new interval
  task automatic rollback_end(input int depth);
    int target, slot;
    target = ret_n - depth;
    if (target < 0) begin
      fail($sformatf("rollback of depth %0d with %0d intervals held", depth, ret_n));
      target = 0;
    end
    slot = ret_slot[target];
    rb_target_gin = ret_gin[target];
    for (int i = 0; i < SNAP_LINES; i++)
      if (is_protected(DATA_BASE + 36'(i * 64))) shadow[i] = snap[slot][i];
    for (int i = target; i < ret_n; i++) snap_used[ret_slot[i]] = 0;
    ret_n = target;
    rb_done++;
    for (int i = 0; i < SNAP_LINES; i++) begin
      pred_gin[i]  = -1;
      touch_gin[i] = -1;
    end
    advance();
  endtask

  // Count a record the engine owes for a line in the current interval
  task automatic note_logged(input logic [35:0] a);
    int li, total;
    li = line_index(a);
    if (enabled) touch_gin[li] = cur_gin;
    if (!enabled || ret_n == 0 || ret_aborted[ret_n-1]) return;
    if (pred_gin[li] == cur_gin) return;
    pred_prev[li] = pred_gin[li];
    pred_gin[li]  = cur_gin;
    rec_pred[cur_gin%256]++;
    ret_records[ret_n-1]++;
    if (ret_records[ret_n-1] > ring_capacity()) begin
      overflows++;
      abort_current();
      return;
    end
    total = 0;
    for (int i = 0; i < ret_n; i++) total += ret_records[i];
    while (total > ring_capacity() && ret_n > 1) begin
      total -= ret_records[0];
      snap_used[ret_slot[0]] = 0;
      for (int i = 1; i < ret_n; i++) begin
        ret_gin[i-1] = ret_gin[i];
        ret_slot[i-1] = ret_slot[i];
        ret_records[i-1] = ret_records[i];
        ret_aborted[i-1] = ret_aborted[i];
        ret_bnd[i-1] = ret_bnd[i];
      end
      ret_n--;
      dropped++;
    end
  endtask

  // Reload the shadow from DRAM after an event the model cannot follow
  task automatic resync();
    resyncs++;
    for (int i = 0; i < DATA_LINES; i++)
      shadow[i] = tb_top.u_dram.peek_line(DATA_BASE + 36'(i * 64));
    shadow_valid = 1;
  endtask

  task automatic reset_state();
    enabled = 0;
    cur_gin = 0;
    stamp = 0;
    gen = 0;
    trie_lost = 0;
    redo_forced = 0;
    bnd_count = 0;
    bnd_unknown = 0;
    ret_n = 0;
    rb_depth = 0;
    rb_expect_fail = 0;
    skip_advance = 0;
    pw_count = 0;
    wt_head = 0;
    wt_tail = 0;
    wt_beat = 0;
    aw_total = 0;
    applied = 0;
    rq_head_resolve = 0;
    rq_tail = 0;
    q_seen_ack = 0;
    q_req_prev = 0;
    for (int i = 0; i < PW; i++) pw_on[i] = 0;
    for (int i = 0; i < NID; i++) begin
      ro_head[i] = 0;
      ro_tail[i] = 0;
      r_beat[i]  = 0;
    end
    for (int i = 0; i < MAXRET; i++) snap_used[i] = 0;
  endtask

  initial begin
    for (int r = 0; r < 4; r++) begin
      cfg_base[r]  = 0;
      cfg_pages[r] = 0;
    end
    cfg_ring_base = RING_BASE;
    cfg_ring_pages = 16;
    cfg_meta_base = META_BASE;
    cfg_slot_pages = 64;
    cfg_int_nodes = 32;
    cfg_ratio = 100;
    bnd_told = 0;
    if (!$value$plusargs("TRACE_LINE=%h", trace_line)) trace_line = '1;
    errors = 0;
    adv_count = 0;
    resyncs = 0;
    adv_gin = -1;
    for (int k = 0; k < BSNAPS; k++) bsnap_gen[k] = -1;
    reads_checked = 0;
    writes_applied = 0;
    dropped = 0;
    overflows = 0;
    advances = 0;
    rb_done = 0;
    seq_clock = 0;
    shadow_valid = 1;
    for (int i = 0; i < 256; i++) begin
      aborted_any[i] = 0;
      rec_pred[i] = 0;
    end
    for (int i = 0; i < DATA_LINES; i++)
    for (int b = 0; b < 4; b++) shadow[i][128*b+:128] = init_beat(DATA_BASE + 36'(i * 64 + b * 16));
    reset_state();
  end

  // ---------------------------------------------------------------------------
  // Read expectation, fixed once every older write has its data
  // ---------------------------------------------------------------------------
  task automatic resolve_reads();
    int k;
    for (int r = rq_head_resolve; r != rq_tail; r++) begin
      k = r % RQ;
      if (!rq_ready[k] && rq_after[k] <= applied) begin
        rq_line[k]  = shadow[line_index(rq_addr[k])];
        rq_ready[k] = 1;
      end
    end
    while (rq_head_resolve != rq_tail && rq_ready[rq_head_resolve%RQ]) rq_head_resolve++;
  endtask

  task automatic apply_beat(input logic [35:0] a, input logic [127:0] d, input logic [15:0] s);
    int li, b;
    li = line_index(a);
    b  = int'(a[5:4]);
    for (int j = 0; j < 16; j++) if (s[j]) shadow[li][128*b+8*j+:8] = d[8*j+:8];
  endtask

  // ---------------------------------------------------------------------------
  // Bus watcher
  // ---------------------------------------------------------------------------
  logic [127:0] wbuf_data[16];
  logic [ 15:0] wbuf_strb[16];

  always @(posedge clk) begin
    int k, id, idx;
    logic [ 35:0] ba;
    logic [127:0] exp;
    if (!rst_n) begin
      if (enabled || cur_gin != 0 || wt_head != wt_tail) reset_state();
    end else begin

      // Write address: tag with the interval and note the record owed
      if (awvalid && awready) begin
        k = wt_tail % PW;
        wt_addr[k] = awaddr;
        wt_len[k] = awlen;
        wt_burst[k] = awburst;
        wt_legal[k] = legal_burst(awaddr, awlen, awsize, awburst);
        wt_tail++;
        aw_total++;
        if (awaddr[35:6] == trace_line[35:6])
          $display(
              "[%0d] TRACE L2 AW id %h addr %h len %0d burst %0d interval %0d",
              tb_top.cycle,
              awid,
              awaddr,
              awlen,
              awburst,
              cur_gin
          );
        if (wt_legal[k]) begin
          idx = -1;
          for (int i = 0; i < PW; i++) if (!pw_on[i] && idx < 0) idx = i;
          pw_on[idx] = 1;
          pw_line[idx] = awaddr[35:6];
          pw_gin[idx] = cur_gin;
          pw_log[idx] = enabled && is_protected(awaddr) && ret_n > 0 && !ret_aborted[ret_n-1];
          pw_order[idx] = seq_clock++;
          pw_count++;
          if (is_protected(awaddr)) note_logged(awaddr);
        end
      end

      // Write data: apply a legal write once its last beat is in
      if (wvalid && wready) begin
        k = wt_head % PW;
        if (wt_head == wt_tail) begin
          fail("W beat before its AW");
        end else begin
          if (wt_beat < 16) begin
            wbuf_data[wt_beat] = wdata;
            wbuf_strb[wt_beat] = wstrb;
          end
          if (wlast) begin
            if (wt_legal[k] && in_window(wt_addr[k]))
              for (int i = 0; i <= int'(wt_len[k]); i++)
              apply_beat(beat_addr(wt_addr[k], wt_len[k], wt_burst[k], i), wbuf_data[i],
                         i == 0 ? wbuf_strb[i] & (16'hFFFF << wt_addr[k][3:0]) : wbuf_strb[i]);
            if (wt_legal[k]) writes_applied++;
            if (wt_addr[k][35:6] == trace_line[35:6])
              $display(
                  "[%0d] TRACE L2 write applied: %h", tb_top.cycle, shadow[line_index(trace_line)]
              );
            wt_head++;
            wt_beat = 0;
            applied++;
            resolve_reads();
          end else begin
            wt_beat++;
          end
        end
      end

      // Hint
      if (hint_valid && hint_ready && is_protected(hint_addr)) note_logged(hint_addr);
      if (hint_valid && hint_ready && hint_addr[35:6] == trace_line[35:6])
        $display("[%0d] TRACE hint interval %0d", tb_top.cycle, cur_gin);

      // Read address
      if (arvalid && arready) begin
        k = rq_tail % RQ;
        rq_addr[k] = araddr;
        rq_len[k] = arlen;
        rq_burst[k] = arburst;
        rq_after[k] = applied;
        for (int w = wt_head; w != wt_tail; w++)
        if (wt_addr[w%PW][35:6] == araddr[35:6]) rq_after[k] = w + 1;
        rq_ready[k] = 0;
        rq_tail++;
        id = int'(arid);
        ro[id][ro_tail[id]%64] = k;
        ro_tail[id]++;
        resolve_reads();
      end

      // Read data against the shadow
      if (rvalid && rready) begin
        id = int'(rid);
        if (ro_head[id] == ro_tail[id]) begin
          fail($sformatf("R for id %0d with no read", id));
        end else begin
          k  = ro[id][ro_head[id]%64];
          ba = beat_addr(rq_addr[k], rq_len[k], rq_burst[k], r_beat[id]);
          if (!rq_ready[k]) begin
            fail($sformatf("read %h returned before an older write had its data", rq_addr[k]));
          end else if (rresp == 2'b00 && shadow_valid && in_window(
                  rq_addr[k]
              ) && legal_burst(
                  rq_addr[k], rq_len[k], 3'd4, rq_burst[k]
              )) begin
            exp = rq_line[k][128*int'(ba[5:4])+:128];
            if (rdata !== exp)
              fail($sformatf("read %h beat %0d: got %h expected %h", ba, r_beat[id], rdata, exp));
            else reads_checked++;
          end
          if (rlast) begin
            ro_head[id]++;
            r_beat[id] = 0;
          end else begin
            r_beat[id]++;
          end
        end
      end

      // Quiesce: an advance at the end of every completed handshake
      if (quiesce_req && quiesce_ack) begin
        q_seen_ack = 1;
        q_mode_ack = quiesce_mode;
      end
      if (q_req_prev && !quiesce_req) begin
        if (!q_seen_ack) begin
          fail("quiesce request fell without an acknowledge");
        end else if (skip_advance) begin
          skip_advance = 0;
        end else if (q_mode_ack && rb_depth > 0 && !rb_expect_fail) begin
          rollback_end(rb_depth);
          rb_depth = 0;
        end else begin
          if (q_mode_ack) begin
            shadow_valid = !rb_expect_fail;
            rb_expect_fail = 0;
            rb_depth = 0;
          end
          advance();
        end
        q_seen_ack = 0;
      end
      q_req_prev = quiesce_req;
    end
  end

endmodule
