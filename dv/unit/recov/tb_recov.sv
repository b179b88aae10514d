// =============================================================================
// tb_recov.sv : unit testbench for the recovery sequencer
// =============================================================================

module tb_recov;

  import fj_cpr_pkg::*;

  parameter bit REDO_EN = 1'b1;

  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned RING_BASE_PAGE = 'h40;
  localparam int unsigned RING_PAGES = 16;
  localparam int unsigned DRAM_BEATS = 'h5000;
  localparam int unsigned NLINES = 768;
  localparam int unsigned MAX_RECS = 800;
  localparam int unsigned MAX_EVS = 64;
  localparam int unsigned LAT_W = 20;

  logic clk;
  logic rst_n;
  int   errors;
  int   cycle;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL: watchdog after %0d cycles", cycle);
      $fatal(1);
    end
  end

  task automatic check(input logic ok, input string what);
    if (!ok) begin
      errors++;
      if (errors < 30) $display("ERROR @%0d: %s", cycle, what);
    end
  endtask

  task automatic step();
    @(negedge clk);
  endtask

  // Fixed-seed generator, identical on both simulators
  logic [31:0] rng_state;

  function automatic logic [31:0] rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  // ===========================================================================
  // Reference CRC-32C, table driven over bytes
  // ===========================================================================
  logic [31:0] crc_table[256];

  task automatic build_crc_table();
    logic [31:0] c;
    for (int n = 0; n < 256; n++) begin
      c = 32'(n);
      for (int k = 0; k < 8; k++) c = c[0] ? ((c >> 1) ^ 32'h82F6_3B78) : (c >> 1);
      crc_table[n] = c;
    end
  endtask

  function automatic logic [31:0] ref_crc(input logic [639:0] rec);
    logic [31:0] c;
    logic [ 7:0] b;
    c = 32'hFFFF_FFFF;
    for (int i = 0; i < 80; i++) begin
      b = rec[8*i+:8];
      c = crc_table[c[7:0]^b] ^ (c >> 8);
    end
    return ~c;
  endfunction

  // ===========================================================================
  // DUT
  // ===========================================================================
  cfg_t                        cfg;
  logic      [  ERR_LINES-1:0] err_valid;
  logic      [2*ERR_LINES-1:0] err_class;
  logic      [  ERR_LINES-1:0] err_mask;
  policy_t   [ERR_CLASSES-1:0] policy;
  logic                        sw_rollback;
  logic      [            3:0] sw_depth;
  logic                        rb_req;
  logic                        rb_quiesced;
  logic                        rb_done;
  gin_t                        gen_gin;
  gin_t                        prev_gin;
  logic                        rb_cross;
  logic                        rb_cross_done;
  logic                        rb_folded;
  logic                        icpt_idle;
  logic                        undo_idle;
  logic                        trie_idle;
  seg_t      [   RETAINED-1:0] seg;
  logic                        seg_valid_u    [RETAINED];
  logic                        seg_aborted_u  [RETAINED];
  ring_pos_t                   seg_start_u    [RETAINED];
  seq_t                        seg_seq_u      [RETAINED];
  gin_t                        seg_gin_u      [RETAINED];
  logic      [            3:0] seg_count;
  ring_pos_t                   wr_pos;
  seq_t                        next_seq;
  epoch_t                      epoch;
  logic                        truncate_valid;
  logic      [            3:0] truncate_depth;
  logic                        filter_clear;
  logic                        block;
  logic                        claim_hold;
  int                          claim_hold_cycles;
  logic                        aw_valid;
  logic                        aw_ready;
  mem_a_t                      aw;
  logic                        w_valid;
  logic                        w_ready;
  mem_w_t                      w;
  logic                        b_valid;
  mem_b_t                      b;
  logic                        ar_valid;
  logic                        ar_ready;
  mem_a_t                      ar;
  logic                        r_valid;
  mem_r_t                      r;
  logic                        freeze;
  logic                        unfreeze;
  logic                        active;
  logic                        busy;
  logic      [            3:0] retained;
  logic                        ev_valid;
  log_ent_t                    ev;
  logic                        cnt_rollback;
  logic                        cnt_restored;
  logic                        cnt_err_event;
  logic      [      IRQ_W-1:0] irq_event;
  logic                        sw_restore;
  logic      [            3:0] sw_position;
  logic                        enable;
  logic                        restore;
  logic                        mram_idle;
  logic                        rs_start;
  logic      [            3:0] rs_position;
  logic                        rs_abandon;
  logic                        rs_busy;
  logic                        rs_done;
  logic                        rs_ok;
  logic                        rs_clear;
  logic                        rs_clear_done;
  logic                        rs_aw_valid;
  logic                        rs_aw_ready;
  mem_a_t                      rs_aw;
  logic                        rs_w_valid;
  logic                        rs_w_ready;
  mem_w_t                      rs_w;
  logic                        rs_b_valid;

  for (genvar k = 0; k < RETAINED; k++) begin : g_seg
    assign seg[k] = {seg_valid_u[k], seg_aborted_u[k], seg_start_u[k], seg_seq_u[k], seg_gin_u[k]};
  end

  fj_recov #(
      .REDO_EN(REDO_EN)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_cfg           (cfg),
      .i_err_valid     (err_valid),
      .i_err_class     (err_class),
      .i_err_mask      (err_mask),
      .i_policy        (policy),
      .i_sw_rollback   (sw_rollback),
      .i_sw_depth      (sw_depth),
      .i_sw_restore    (sw_restore),
      .i_sw_position   (sw_position),
      .i_enable        (enable),
      .o_rb_req        (rb_req),
      .i_rb_quiesced   (rb_quiesced),
      .o_rb_done       (rb_done),
      .i_gen_gin       (gen_gin),
      .i_prev_gin      (prev_gin),
      .o_rb_cross      (rb_cross),
      .i_rb_cross_done (rb_cross_done),
      .o_rb_folded     (rb_folded),
      .i_icpt_idle     (icpt_idle),
      .i_undo_idle     (undo_idle),
      .i_trie_idle     (trie_idle),
      .i_seg           (seg),
      .i_seg_count     (seg_count),
      .i_wr_pos        (wr_pos),
      .i_next_seq      (next_seq),
      .i_epoch         (epoch),
      .o_truncate_valid(truncate_valid),
      .o_truncate_depth(truncate_depth),
      .o_filter_clear  (filter_clear),
      .o_block         (block),
      .o_claim_hold    (claim_hold),
      .o_dram_aw_valid (aw_valid),
      .i_dram_aw_ready (aw_ready),
      .o_dram_aw       (aw),
      .o_dram_w_valid  (w_valid),
      .i_dram_w_ready  (w_ready),
      .o_dram_w        (w),
      .i_dram_b_valid  (b_valid),
      .i_dram_b        (b),
      .o_dram_ar_valid (ar_valid),
      .i_dram_ar_ready (ar_ready),
      .o_dram_ar       (ar),
      .i_dram_r_valid  (r_valid),
      .i_dram_r        (r),
      .o_freeze        (freeze),
      .i_unfreeze      (unfreeze),
      .o_active        (active),
      .o_busy          (busy),
      .o_retained      (retained),
      .o_ev_valid      (ev_valid),
      .o_ev            (ev),
      .o_cnt_rollback  (cnt_rollback),
      .o_cnt_restored  (cnt_restored),
      .o_cnt_err_event (cnt_err_event),
      .o_irq_event       (irq_event),
      .o_restore         (restore),
      .i_mram_idle       (mram_idle),
      .o_rs_start        (rs_start),
      .o_rs_position     (rs_position),
      .o_rs_abandon      (rs_abandon),
      .i_rs_busy         (rs_busy),
      .i_rs_done         (rs_done),
      .i_rs_ok           (rs_ok),
      .o_rs_clear        (rs_clear),
      .i_rs_clear_done   (rs_clear_done),
      .i_rs_dram_aw_valid(rs_aw_valid),
      .o_rs_dram_aw_ready(rs_aw_ready),
      .i_rs_dram_aw      (rs_aw),
      .i_rs_dram_w_valid (rs_w_valid),
      .o_rs_dram_w_ready (rs_w_ready),
      .i_rs_dram_w       (rs_w),
      .o_rs_dram_b_valid (rs_b_valid)
  );

  // ===========================================================================
  // DRAM model
  // ===========================================================================
  logic [127:0] dram               [DRAM_BEATS];
  int           lat;
  bit           backpressure;
  logic [ 35:0] rd_err_addr;
  logic [ 35:0] wr_err_addr;

  // Reads: up to 16 waiting bursts, returned in random order across IDs once
  // due and in order within an ID
  logic [ 35:0] rq_addr            [        16];
  iid_t         rq_id              [        16];
  logic [  7:0] rq_len             [        16];
  int           rq_due             [        16];
  int           rq_seq             [        16];
  bit           rq_used            [        16];
  int           rq_count;
  bit           rd_busy;
  int           rd_slot;
  int           rd_beat;
  int           rd_outstanding;
  int           rd_max_outstanding;
  int           long_bursts;

  // Writes: AW queue in order, B after LAT_W cycles
  logic [ 35:0] awq_addr           [        32];
  int           awq_head;
  int           awq_tail;
  int           w_beat;
  int           bq_due             [        32];
  logic [  1:0] bq_resp            [        32];
  int           bq_head;
  int           bq_tail;
  int           aw_count;
  int           bad_writes;
  int           early_reads;
  bit           ar_ready_q;
  bit           aw_ready_q;
  bit           w_ready_q;

  function automatic int beat_index(input logic [35:0] addr);
    return int'(addr >> 4);
  endfunction

  function automatic bit in_regions(input logic [35:0] addr);
    logic [23:0] page;
    page = addr[35:12];
    return (page >= 24'h10 && page < 24'h18) || (page >= 24'h20 && page < 24'h24);
  endfunction

  // A due burst that is the oldest of its ID
  function automatic bit rd_due_first(input int i);
    if (!rq_used[i] || rq_due[i] > cycle) return 1'b0;
    for (int j = 0; j < 16; j++) begin
      if (rq_used[j] && rq_id[j] == rq_id[i] && rq_seq[j] < rq_seq[i]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Every beat of the record at rd_err_addr returns an error
  function automatic bit rd_err_beat(input logic [35:0] addr);
    return addr >= rd_err_addr && addr < rd_err_addr + 36'd80;
  endfunction

  assign ar_ready = ar_ready_q;
  assign aw_ready = aw_ready_q;
  assign w_ready  = w_ready_q && (awq_head != awq_tail);

  always @(posedge clk) begin
    int pick;
    int n_due;
    if (!rst_n) begin
      for (int i = 0; i < 16; i++) rq_used[i] = 1'b0;
      rq_count = 0;
      rd_busy = 1'b0;
      rd_outstanding = 0;
      awq_head = 0;
      awq_tail = 0;
      w_beat = 0;
      bq_head = 0;
      bq_tail = 0;
      r_valid <= 1'b0;
      b_valid <= 1'b0;
      ar_ready_q <= 1'b0;
      aw_ready_q <= 1'b0;
      w_ready_q <= 1'b0;
    end else begin
      // Address read
      if (ar_valid && ar_ready) begin
        pick = -1;
        for (int i = 15; i >= 0; i--) if (!rq_used[i]) pick = i;
        check(pick >= 0, "DRAM model read queue overflow");
        // Whole records on one ring page, one record or several in a burst
        check(
            (int'(ar.len) + 1) % 5 == 0 && int'(ar.addr[11:0]) % 80 == 0 &&
                  int'(ar.addr[11:0]) + (int'(ar.len) + 1) * 16 <= 4080,
            $sformatf("record read at %h of %0d beats", ar.addr, int'(ar.len) + 1));
        if (ar.len != 8'd4) long_bursts++;
        check(icpt_idle && undo_idle && trie_idle && block, "record read before drain");
        check(!claim_hold, "copier claims held after the drain");
        if (!(icpt_idle && undo_idle && trie_idle)) early_reads++;
        if (pick >= 0) begin
          rq_used[pick] = 1'b1;
          rq_addr[pick] = ar.addr;
          rq_id[pick]   = ar.id;
          rq_len[pick]  = ar.len;
          rq_due[pick]  = cycle + lat;
          rq_seq[pick]  = rq_count;
        end
        rq_count++;
        rd_outstanding++;
        if (rd_outstanding > rd_max_outstanding) rd_max_outstanding = rd_outstanding;
      end
      ar_ready_q <= backpressure ? (rnd() % 4 != 0) : 1'b1;

      // Read data
      r_valid <= 1'b0;
      if (!rd_busy) begin
        n_due = 0;
        for (int i = 0; i < 16; i++) if (rd_due_first(i)) n_due++;
        if (n_due > 0) begin
          pick = int'(rnd() % n_due);
          for (int i = 0; i < 16; i++) begin
            if (rd_due_first(i)) begin
              if (pick == 0) rd_slot = i;
              pick--;
            end
          end
          rd_busy = 1'b1;
          rd_beat = 0;
        end
      end
      if (rd_busy && !(backpressure && rnd() % 5 == 0)) begin
        r_valid <= 1'b1;
        r.id    <= rq_id[rd_slot];
        r.data  <= dram[beat_index(rq_addr[rd_slot])+rd_beat];
        r.resp  <= rd_err_beat(rq_addr[rd_slot] + 36'(rd_beat * 16)) ? AXI_SLVERR : AXI_OKAY;
        r.last  <= (rd_beat == int'(rq_len[rd_slot]));
        if (rd_beat == int'(rq_len[rd_slot])) begin
          rd_busy = 1'b0;
          rq_used[rd_slot] = 1'b0;
          rd_outstanding--;
        end
        rd_beat++;
      end

      // Write address
      if (aw_valid && aw_ready) begin
        check(aw.len == 8'd3, "write-back is not four beats");
        check(aw.addr[5:0] == 6'd0, "write-back not line aligned");
        check(aw.id == iid_t'(REPLAY_READS) || restore, "write-back ID differs");
        if (!in_regions(aw.addr)) bad_writes++;
        awq_addr[awq_tail%32] = aw.addr;
        awq_tail++;
        aw_count++;
      end
      aw_ready_q <= backpressure ? (rnd() % 3 != 0) : 1'b1;

      // Write data, applied as it arrives
      if (w_valid && w_ready) begin
        check(w.strb == '1, "partial write-back");
        check(w.last == (w_beat == 3), "write-back last misplaced");
        if (in_regions(awq_addr[awq_head%32]) && awq_addr[awq_head%32] != wr_err_addr) begin
          dram[beat_index(awq_addr[awq_head%32])+w_beat] = w.data;
        end
        if (w_beat == 3) begin
          bq_due[bq_tail%32]  = cycle + LAT_W;
          bq_resp[bq_tail%32] = (awq_addr[awq_head%32] == wr_err_addr) ? AXI_SLVERR : AXI_OKAY;
          bq_tail++;
          awq_head++;
          w_beat = 0;
        end else begin
          w_beat++;
        end
      end
      w_ready_q <= backpressure ? (rnd() % 3 != 0) : 1'b1;

      // Write response
      b_valid   <= 1'b0;
      if (bq_head != bq_tail && bq_due[bq_head%32] <= cycle) begin
        b_valid <= 1'b1;
        b.id    <= iid_t'(REPLAY_READS);
        b.resp  <= bq_resp[bq_head%32];
        bq_head++;
      end
    end
  end

  // ===========================================================================
  // Scheduler and drain model
  // ===========================================================================
  int quiesce_delay;
  int idle_delay;
  int rb_req_cycles;

  always @(posedge clk) begin
    if (!rst_n) begin
      rb_quiesced <= 1'b0;
      quiesce_delay = 0;
      idle_delay = 0;
      rb_req_cycles = 0;
      claim_hold_cycles = 0;
      icpt_idle <= 1'b1;
      undo_idle <= 1'b1;
      trie_idle <= 1'b1;
    end else begin
      if (rb_req) rb_req_cycles++;
      if (claim_hold) begin
        claim_hold_cycles++;
        check(block && rb_quiesced, "copier claims held outside the drain");
      end
      if (rb_done) begin
        check(rb_req, "quiesce request low in the release cycle");
        rb_quiesced <= 1'b0;
        quiesce_delay = 0;
      end else if (rb_req && !rb_quiesced) begin
        quiesce_delay++;
        if (quiesce_delay > 12) rb_quiesced <= 1'b1;
      end
      // The units drain a little after the block rises
      if (!block) begin
        idle_delay = 0;
        icpt_idle <= 1'b0;
        undo_idle <= 1'b0;
        trie_idle <= 1'b1;
      end else begin
        idle_delay++;
        icpt_idle <= idle_delay > 3;
        trie_idle <= idle_delay > 5 || idle_delay < 2;
        undo_idle <= idle_delay > 9;
      end
    end
  end

  // ===========================================================================
  // Redo boundary crossing: done after cross_delay cycles
  // ===========================================================================
  int cross_delay;
  int cross_wait;

  always @(posedge clk) begin
    if (!rst_n) begin
      rb_cross_done <= 1'b0;
      cross_wait = 0;
    end else begin
      rb_cross_done <= 1'b0;
      if (rb_cross) cross_wait = cross_delay;
      if (cross_wait > 0) begin
        cross_wait--;
        if (cross_wait == 0) rb_cross_done <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Restore engine, MRAM idle and clear models
  // ===========================================================================
  // A run takes rs_len cycles and writes rs_lines lines one at a time, an
  // abandon drains in a few cycles, and the clear empties the ring
  int   rs_len;
  bit   rs_result_ok;
  int   rs_lines;
  int   rs_clear_delay;
  bit   rs_keep_ring;
  int   rs_phase;
  int   rs_left;
  int   rs_wstate;
  int   rs_beat;
  int   rs_line_n;
  int   rs_clear_left;
  int   n_rs_start;
  int   n_rs_abandon;
  int   n_rs_clear;
  int   n_rs_done;
  int   rs_pos_log     [8];
  int   mram_busy_left;
  bit   mram_idle_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      rs_phase = 0;
      rs_wstate = 0;
      n_rs_start = 0;
      n_rs_abandon = 0;
      n_rs_clear = 0;
      n_rs_done = 0;
      rs_clear_left = 0;
      mram_busy_left = 0;
      mram_idle_seen = 1'b0;
      rs_busy <= 1'b0;
      rs_done <= 1'b0;
      rs_ok <= 1'b0;
      rs_aw_valid <= 1'b0;
      rs_w_valid <= 1'b0;
      rs_clear_done <= 1'b0;
      mram_idle <= 1'b1;
    end else begin
      rs_done <= 1'b0;
      rs_clear_done <= 1'b0;
      if (rs_aw_valid && rs_aw_ready) begin
        rs_wstate = 1;
        rs_beat = 0;
      end
      if (rs_w_valid && rs_w_ready) begin
        if (rs_beat == 3) rs_wstate = 2;
        rs_beat++;
      end
      if (rs_b_valid) begin
        check(rs_wstate == 2, "restore B response with no write open");
        rs_wstate = 0;
        rs_line_n++;
      end
      if (rs_start) begin
        check(rs_phase == 0 && !rs_busy, "restore started while the engine runs");
        check(mram_idle && block && active, "restore started before MRAM idle and the drain");
        if (n_rs_start < 8) rs_pos_log[n_rs_start] = int'(rs_position);
        n_rs_start++;
        rs_phase = 1;
        rs_left = rs_len;
        rs_line_n = 0;
      end else if (rs_abandon && rs_phase == 1) begin
        n_rs_abandon++;
        rs_phase = 2;
        rs_left = 7;
      end else if (rs_abandon) begin
        // The engine ignores an abandon once idle, which the registered
        // abandon can reach in the cycle of the done
        check(rs_done, "abandon with no restore running");
      end else if (rs_phase == 1) begin
        if (rs_left > 0) rs_left--;
        if (rs_left == 0 && rs_line_n == rs_lines && rs_wstate == 0) begin
          rs_done <= 1'b1;
          rs_ok <= rs_result_ok;
          n_rs_done++;
          rs_phase = 0;
        end
      end else if (rs_phase == 2) begin
        if (rs_left > 0) rs_left--;
        if (rs_left == 0 && rs_wstate == 0) rs_phase = 0;
      end
      rs_busy <= (rs_phase != 0);
      rs_aw_valid <= (rs_phase == 1) && (rs_wstate == 0) && (rs_line_n < rs_lines);
      rs_aw.addr <= line_addr(600 + rs_line_n);
      rs_aw.len <= 8'd3;
      rs_aw.id <= iid_t'(3);
      rs_w_valid <= (rs_wstate == 1);
      rs_w.data <= {64'h0, 32'hC0DE_0000 + 32'(rs_line_n), 32'(rs_beat)};
      rs_w.strb <= '1;
      rs_w.last <= (rs_beat == 3);

      if (rs_clear) begin
        check(rs_phase == 0, "clear while the engine runs");
        n_rs_clear++;
        rs_clear_left = rs_clear_delay;
      end else if (rs_clear_left > 0) begin
        rs_clear_left--;
        if (rs_clear_left == 0) begin
          rs_clear_done <= 1'b1;
          if (!rs_keep_ring) seg_count = '0;
        end
      end

      // Redo MRAM writes end 30 cycles after the block rises
      if (block && !mram_idle_seen) begin
        mram_busy_left = 30;
        mram_idle_seen = 1'b1;
      end
      if (!block) mram_idle_seen = 1'b0;
      if (mram_busy_left > 0) mram_busy_left--;
      mram_idle <= (mram_busy_left == 0);
    end
  end

  // ===========================================================================
  // Monitors
  // ===========================================================================
  event_e             ev_code             [MAX_EVS];
  logic   [      3:0] ev_source           [MAX_EVS];
  logic   [      1:0] ev_class            [MAX_EVS];
  logic   [     15:0] ev_detail           [MAX_EVS];
  logic   [     35:0] ev_addr             [MAX_EVS];
  int                 ev_n;
  logic   [IRQ_W-1:0] irq_seen;
  int                 n_rollback;
  int                 n_restored;
  int                 n_err_event;
  int                 n_truncate;
  int                 truncate_d;
  int                 n_clear;
  int                 n_done;
  int                 first_ar_cycle;
  int                 last_first_ar_cycle;
  int                 done_cycle;
  int                 freeze_rise_cycle;
  logic   [     35:0] newest_addr;
  int                 n_cross;
  int                 n_folded;
  int                 cross_cycle;
  int                 cross_done_cycle;
  int                 folded_cycle;
  int                 last_b_cycle;
  int                 last_ar_cycle;
  int                 abandon_cycle;
  int                 cross_ars;
  bit                 cross_pending;
  bit                 crossed;

  always @(posedge clk) begin
    if (!rst_n) begin
      ev_n = 0;
      irq_seen = '0;
      n_rollback = 0;
      n_restored = 0;
      n_err_event = 0;
      n_truncate = 0;
      n_clear = 0;
      n_done = 0;
      first_ar_cycle = -1;
      last_first_ar_cycle = -1;
      done_cycle = -1;
      freeze_rise_cycle = -1;
      n_cross = 0;
      n_folded = 0;
      cross_cycle = -1;
      cross_done_cycle = -1;
      folded_cycle = -1;
      last_b_cycle = -1;
      last_ar_cycle = -1;
      abandon_cycle = -1;
      cross_ars = 0;
      cross_pending = 1'b0;
      crossed = 1'b0;
    end else begin
      if (ev_valid && ev_n < MAX_EVS) begin
        ev_code[ev_n]   = ev.code;
        ev_source[ev_n] = ev.source;
        ev_class[ev_n]  = ev.err_class;
        ev_detail[ev_n] = ev.detail;
        ev_addr[ev_n]   = ev.addr;
        check(ev.gin == epoch.gin, "event without the current interval number");
        ev_n++;
      end
      irq_seen = irq_seen | irq_event;
      if (cnt_rollback) n_rollback++;
      if (cnt_restored) n_restored++;
      if (cnt_err_event) n_err_event++;
      if (truncate_valid) begin
        n_truncate++;
        truncate_d = int'(truncate_depth);
      end
      if (filter_clear) n_clear++;
      if (rb_done) begin
        n_done++;
        done_cycle = cycle;
      end
      if (ar_valid && ar_ready) begin
        if (first_ar_cycle < 0) first_ar_cycle = cycle;
        if (ar.addr == newest_addr) last_first_ar_cycle = cycle;
      end
      if (freeze && freeze_rise_cycle < 0) freeze_rise_cycle = cycle;
      check(!(aw_valid && !block), "write-back while not blocked");

      // Crossing: after the drain, before any read, folded once at the end
      if (ar_valid && ar_ready) begin
        last_ar_cycle = cycle;
        if (cross_pending) cross_ars++;
      end
      if (b_valid) last_b_cycle = cycle;
      if (ev_valid && ev.code == EV_ROLLBACK_ABANDON) abandon_cycle = cycle;
      if (rb_cross) begin
        check(REDO_EN, "undo-only build crossed a redo boundary");
        check(active && block && icpt_idle && undo_idle && trie_idle, "cross before the drain");
        check(!cross_pending && !crossed, "second cross in one rollback");
        check(!(aw_valid || w_valid) && bq_head == bq_tail && !rd_busy && rd_outstanding == 0,
              "cross with DRAM traffic in flight");
        n_cross++;
        cross_cycle   = cycle;
        cross_pending = 1'b1;
        crossed       = 1'b1;
      end
      if (rb_cross_done && cross_pending) begin
        cross_pending    = 1'b0;
        cross_done_cycle = cycle;
      end
      if (cross_pending) check(!(aw_valid || w_valid), "write-back before the cross is done");
      if (rb_folded) begin
        check(crossed && !cross_pending, "fold without a completed cross");
        n_folded++;
        folded_cycle = cycle;
      end
      if (rb_done) begin
        check(!cross_pending, "rollback released during a cross");
        crossed = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Ring history
  // ===========================================================================
  logic      [511:0] shadow   [    NLINES];
  logic      [511:0] snap     [RETAINED+1] [NLINES];
  logic      [511:0] expect_m [    NLINES];
  int                rec_line [  MAX_RECS];
  logic      [511:0] rec_old  [  MAX_RECS];
  ring_pos_t         rec_pos  [  MAX_RECS];
  int                rec_n;
  int                seg_first[  RETAINED];
  int                seg_recs [  RETAINED];
  int                nseg;
  ring_pos_t         cur_pos;
  seq_t              cur_seq;
  gin_t              cur_gin;

  function automatic logic [35:0] line_addr(input int idx);
    if (idx < 512) return 36'h1_0000 + 36'(idx) * 64;
    return 36'h2_0000 + 36'(idx - 512) * 64;
  endfunction

  function automatic logic [35:0] pos_addr(input ring_pos_t pos);
    return 36'(RING_BASE_PAGE + pos.page) * 4096 + 36'(pos.slot) * 80;
  endfunction

  function automatic ring_pos_t pos_next(input ring_pos_t pos);
    ring_pos_t n;
    n = pos;
    if (pos.slot == 50) begin
      n.slot = 0;
      n.page = (pos.page == RING_PAGES - 1) ? 24'd0 : pos.page + 24'd1;
    end else begin
      n.slot = pos.slot + 6'd1;
    end
    return n;
  endfunction

  function automatic logic [511:0] rnd_line();
    logic [511:0] v;
    for (int i = 0; i < 16; i++) v[32*i+:32] = rnd();
    return v;
  endfunction

  task automatic write_line(input logic [35:0] addr, input logic [511:0] data);
    for (int i = 0; i < 4; i++) dram[beat_index(addr)+i] = data[128*i+:128];
  endtask

  function automatic logic [511:0] read_line(input logic [35:0] addr);
    logic [511:0] v;
    for (int i = 0; i < 4; i++) v[128*i+:128] = dram[beat_index(addr)+i];
    return v;
  endfunction

  // Write a record image with an explicit header and the reference CRC
  task automatic put_record(input ring_pos_t pos, input logic [29:0] line, input gin_t gin,
                            input seq_t sq, input logic [511:0] old);
    logic [639:0] rec;
    rec = {old, 32'h0, sq, gin, 2'b00, line};
    rec[127:96] = ref_crc(rec);
    for (int i = 0; i < 5; i++) dram[beat_index(pos_addr(pos))+i] = rec[128*i+:128];
  endtask

  task automatic flip_record_bit(input ring_pos_t pos, input int bit_index);
    int bi;
    bi = beat_index(pos_addr(pos)) + bit_index / 128;
    dram[bi][bit_index%128] = ~dram[bi][bit_index%128];
  endtask

  // counts[] lists records per interval, oldest first
  int counts[RETAINED];

  task automatic build_history(input int n_intervals, input ring_pos_t start_pos,
                               input seq_t start_seq);
    bit used[NLINES];
    int li;
    for (int i = 0; i < DRAM_BEATS; i++) dram[i] = '0;
    for (int i = 0; i < NLINES; i++) begin
      shadow[i] = rnd_line();
      write_line(line_addr(i), shadow[i]);
    end
    nseg    = n_intervals;
    cur_pos = start_pos;
    cur_seq = start_seq;
    cur_gin = 32'd5000 + (rnd() % 1000);
    rec_n   = 0;
    for (int s = 0; s < n_intervals; s++) begin
      for (int i = 0; i < NLINES; i++) begin
        snap[s][i] = shadow[i];
        used[i] = 1'b0;
      end
      seg_first[s]                   = rec_n;
      seg_recs[s]                    = counts[s];
      seg_valid_u[n_intervals-1-s]   = 1'b1;
      seg_aborted_u[n_intervals-1-s] = 1'b0;
      seg_start_u[n_intervals-1-s]   = cur_pos;
      seg_seq_u[n_intervals-1-s]     = cur_seq;
      seg_gin_u[n_intervals-1-s]     = cur_gin;
      for (int k = 0; k < counts[s]; k++) begin
        do li = int'(rnd() % NLINES); while (used[li]);
        used[li] = 1'b1;
        rec_line[rec_n] = li;
        rec_old[rec_n] = shadow[li];
        rec_pos[rec_n] = cur_pos;
        put_record(cur_pos, line_addr(li) >> 6, cur_gin, cur_seq, shadow[li]);
        shadow[li] = rnd_line();
        write_line(line_addr(li), shadow[li]);
        rec_n++;
        cur_pos = pos_next(cur_pos);
        cur_seq = cur_seq + 1;
      end
      if (s != n_intervals - 1) cur_gin = cur_gin + 1 + (rnd() % 3);
    end
    for (int k = n_intervals; k < RETAINED; k++) begin
      seg_valid_u[k]   = 1'b0;
      seg_aborted_u[k] = 1'b0;
      seg_start_u[k]   = '0;
      seg_seq_u[k]     = '0;
      seg_gin_u[k]     = '0;
    end
    seg_count = 4'(n_intervals);
    wr_pos    = cur_pos;
    next_seq  = cur_seq;
    epoch.gin = cur_gin;
    newest_addr = pos_addr(rec_pos[rec_n-1]);
  endtask

  // Index into the record list of the record that is r-th from the newest
  function automatic int newest(input int r);
    return rec_n - 1 - r;
  endfunction

  function automatic int target_recs(input int depth);
    int n;
    n = 0;
    for (int s = nseg - depth; s < nseg; s++) n += seg_recs[s];
    return n;
  endfunction

  task automatic expect_after(input int n_undone);
    for (int i = 0; i < NLINES; i++) expect_m[i] = shadow[i];
    for (int k = 0; k < n_undone; k++) expect_m[rec_line[newest(k)]] = rec_old[newest(k)];
  endtask

  task automatic check_dram(input string what);
    int bad;
    bad = 0;
    for (int i = 0; i < NLINES; i++) begin
      if (read_line(line_addr(i)) !== expect_m[i]) bad++;
    end
    check(bad == 0, $sformatf("%s: %0d lines differ from the expected image", what, bad));
  endtask

  task automatic check_snapshot(input int depth, input string what);
    int bad;
    bad = 0;
    for (int i = 0; i < NLINES; i++) begin
      if (read_line(line_addr(i)) !== snap[nseg-depth][i]) bad++;
    end
    check(bad == 0, $sformatf("%s: %0d lines differ from snapshot %0d", what, bad, depth));
  endtask

  // ===========================================================================
  // Sequences
  // ===========================================================================
  task automatic reset_dut();
    rst_n              = 1'b0;
    err_valid          = '0;
    err_class          = '0;
    sw_rollback        = 1'b0;
    sw_depth           = '0;
    sw_restore         = 1'b0;
    sw_position        = '0;
    enable             = 1'b1;
    rs_len             = 300;
    rs_result_ok       = 1'b1;
    rs_lines           = 0;
    rs_clear_delay     = 20;
    unfreeze           = 1'b0;
    rd_err_addr        = '1;
    wr_err_addr        = '1;
    aw_count           = 0;
    bad_writes         = 0;
    early_reads        = 0;
    rd_max_outstanding = 0;
    long_bursts        = 0;
    gen_gin            = '0;
    prev_gin           = '0;
    rs_keep_ring       = 1'b0;
    cross_delay        = 1;
    repeat (3) step();
    rst_n = 1'b1;
    repeat (2) step();
  endtask

  task automatic sw_rb(input int depth);
    sw_rollback = 1'b1;
    sw_depth    = 4'(depth);
    step();
    sw_rollback = 1'b0;
  endtask

  task automatic wait_idle(input int limit);
    int n;
    n = 0;
    step();
    step();
    while ((active || u_dut.u_server.sv_state_r != 0 || u_dut.u_server.in_valid ||
            u_dut.u_server.wait_valid_r || u_dut.u_server.sw_pend_r || u_dut.u_server.sw_rs_pend_r ||
            u_dut.u_server.freeze_pend_r && !freeze) && n < limit) begin
      step();
      n++;
    end
    check(n < limit, "sequencer did not return to idle");
    repeat (4) step();
  endtask

  function automatic int find_ev(input event_e code, input int from);
    for (int i = from; i < ev_n; i++) if (ev_code[i] == code) return i;
    return -1;
  endfunction

  function automatic int count_ev(input event_e code);
    int n;
    n = 0;
    for (int i = 0; i < ev_n; i++) if (ev_code[i] == code) n++;
    return n;
  endfunction

  task automatic default_cfg();
    cfg                 = '0;
    cfg.region[0].base  = 24'h10;
    cfg.region[0].pages = 24'd8;
    cfg.region[1].base  = 24'h20;
    cfg.region[1].pages = 24'd4;
    cfg.ring_base       = 24'(RING_BASE_PAGE);
    cfg.ring_pages      = 24'(RING_PAGES);
    cfg.redo_ratio      = 7'd100;
    err_mask            = '1;
    policy[0]           = {ACT_IRQ, 4'd0};
    policy[1]           = {ACT_IRQ, 4'd0};
    policy[2]           = {ACT_IRQ, 4'd0};
    policy[3]           = {ACT_FREEZE, 4'd0};
    epoch               = '0;
  endtask

  // ---------------------------------------------------------------------------
  // Successful rollback of every depth, ring wrapping backwards
  // ---------------------------------------------------------------------------
  task automatic test_depths();
    ring_pos_t sp;
    for (int depth = 1; depth <= 6; depth++) begin
      reset_dut();
      counts  = '{12, 0, 25, 17, 30, 9, 0, 0};
      sp.page = 24'd15;
      sp.slot = 6'd20;
      build_history(6, sp, 32'hFFFF_FFC0);
      lat = (depth % 2) ? 40 : 7;
      backpressure = (depth > 3);
      step();
      check(retained == 4'd6, $sformatf("retained %0d, expected 6", retained));
      sw_rb(depth);
      wait_idle(20000);
      check_snapshot(depth, $sformatf("depth %0d", depth));
      check(n_rollback == 1 && n_done == 1, "one rollback counted");
      check(n_restored == target_recs(depth), $sformatf(
            "restored %0d of %0d", n_restored, target_recs(depth)));
      check(n_truncate == 1 && truncate_d == depth, "truncate with the rollback depth");
      check(n_clear == 1, "filter cleared once");
      check(ev_n == 1 && ev_code[0] == EV_ROLLBACK_DONE && ev_detail[0] == 16'(depth),
            "single ROLLBACK_DONE event");
      check(irq_seen == (IRQ_W'(1) << IRQ_ROLLBACK_DONE), "only ROLLBACK_DONE interrupt");
      check(bad_writes == 0, "write outside the regions");
      check(rd_max_outstanding <= REPLAY_READS, "too many record reads outstanding");
      check(aw_count == target_recs(depth), "one write-back per record");
      check(n_cross == 0 && n_folded == 0, "cross without a redo boundary");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Depths that are not available
  // ---------------------------------------------------------------------------
  task automatic refused_case(input int depth, input int aborted_seg, input int ratio,
                              input string what);
    ring_pos_t sp;
    reset_dut();
    counts = '{5, 6, 7, 8, 0, 0, 0, 0};
    sp = '0;
    build_history(4, sp, 32'd100);
    if (aborted_seg >= 0) seg_aborted_u[aborted_seg] = 1'b1;
    cfg.redo_ratio = 7'(ratio);
    lat = 10;
    step();
    sw_rb(depth);
    wait_idle(2000);
    check(rb_req_cycles == 0, {what, ": quiesce raised"});
    check(ev_n == 1 && ev_code[0] == EV_ROLLBACK_REFUSED && ev_detail[0] == 16'd1, {
          what, ": REFUSED detail 1"});
    check(irq_seen == (IRQ_W'(1) << IRQ_ROLLBACK_FAILED), {what, ": ROLLBACK_FAILED only"});
    check(aw_count == 0 && n_truncate == 0, {what, ": nothing written"});
    expect_after(0);
    check_dram(what);
    cfg.redo_ratio = 7'd100;
  endtask

  task automatic test_refused();
    refused_case(5, -1, 100, "depth past segment count");
    refused_case(0, -1, 100, "depth zero");
    refused_case(9, -1, 100, "depth nine");
    refused_case(3, 2, 100, "aborted segment");
    refused_case(3, -1, 2, "depth past ratio");
    // An aborted segment older than the target does not matter
    reset_dut();
    begin
      ring_pos_t sp;
      counts = '{5, 6, 7, 8, 0, 0, 0, 0};
      sp = '0;
      build_history(4, sp, 32'd100);
      seg_aborted_u[3] = 1'b1;
      lat = 10;
      step();
      check(retained == 4'd3, "retained stops before the aborted segment");
      sw_rb(3);
      wait_idle(5000);
      check_snapshot(3, "older aborted segment");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Corrupted records
  // ---------------------------------------------------------------------------
  task automatic corrupt_case(input int kind, input int depth, input string what);
    ring_pos_t sp;
    int r;
    int idx;
    int start_bit;
    int len;
    logic [31:0] pattern;
    logic [4:0] want;
    int ib;
    int ie;
    reset_dut();
    counts  = '{10, 14, 9, 11, 13, 0, 0, 0};
    sp.page = 24'd3;
    sp.slot = 6'd44;
    build_history(5, sp, 32'h7FFF_FFF0);
    lat = 40;
    backpressure = 1'b1;
    r = int'(rnd() % target_recs(depth));
    idx = newest(r);
    want = 5'b00001;
    case (kind)
      0: begin
        start_bit = int'(rnd() % 640);
        flip_record_bit(rec_pos[idx], start_bit);
        // A flipped header field also fails its own check
        if (start_bit >= 64 && start_bit < 96) want = 5'b00011;
        else if (start_bit >= 32 && start_bit < 64) want = 5'b00101;
        else if (start_bit < 32) want = 5'b00000;
      end
      1: begin
        // Burst of 32 bits or fewer: first and last bits flipped, the rest random
        len = 2 + int'(rnd() % 31);
        start_bit = int'(rnd() % (640 - len));
        pattern = rnd();
        pattern[0] = 1'b1;
        pattern[len-1] = 1'b1;
        for (int i = 0; i < len; i++) if (pattern[i]) flip_record_bit(rec_pos[idx], start_bit + i);
        want = 5'b00000;
      end
      2: begin
        rd_err_addr = pos_addr(rec_pos[idx]);
        want = 5'b10000;
      end
      3: begin
        restore_header(idx, 30'h3FF_0000, -1, -1);
        want = 5'b01000;
      end
      4: begin
        restore_header(idx, -1, 1, -1);
        want = 5'b00100;
      end
      default: begin
        restore_header(idx, -1, -1, 1);
        want = 5'b00010;
      end
    endcase
    step();
    sw_rb(depth);
    wait_idle(20000);
    ib = find_ev(EV_RECORD_BAD, 0);
    check(ib >= 0, {what, ": no RECORD_BAD"});
    if (ib >= 0) begin
      check(ev_addr[ib] == pos_addr(rec_pos[idx]), {what, ": wrong record address"});
      if (want != 0)
        check(ev_detail[ib] == 16'(want), $sformatf(
              "%s: detail %b, expected %b", what, ev_detail[ib], want));
      else check(ev_detail[ib][RBAD_CRC] == 1'b1, {what, ": CRC failure not flagged"});
    end
    check(count_ev(EV_ROLLBACK_DONE) == 0 && n_truncate == 0, {what, ": completed anyway"});
    check(irq_seen[IRQ_ROLLBACK_FAILED] && !irq_seen[IRQ_ROLLBACK_DONE], {what, ": interrupt"});
    check(n_done == 1, {what, ": quiesce not released once"});
    if (REDO_EN) begin
      ie = find_ev(EV_ROLLBACK_ESCALATE, 0);
      check(ie > ib && ev_detail[ie] == 16'(depth), {what, ": no ESCALATE after RECORD_BAD"});
      check(n_rs_start == 1 && rs_pos_log[0] == 0 && n_rs_clear == 1, {
            what, ": escalation did not restore position 0"});
      check(irq_seen[IRQ_RESTORE_DONE] && !irq_seen[IRQ_RESTORE_FAILED], {
            what, ": escalation restore interrupt"});
      expect_after(r);
      check_dram({what, ": partial rollback"});
      check(n_restored == r, {what, ": restored count"});
    end else begin
      ie = find_ev(EV_ROLLBACK_REFUSED, 0);
      check(ie > ib && ev_detail[ie] == 16'd2, {what, ": no REFUSED 2 after RECORD_BAD"});
      check(aw_count == 0, {what, ": undo-only build wrote DRAM"});
      check(n_rs_start == 0, {what, ": undo-only build restored"});
      expect_after(0);
      check_dram({what, ": untouched"});
    end
  endtask

  function automatic int seg_of(input int idx);
    for (int s = nseg - 1; s >= 0; s--) if (idx >= seg_first[s]) return s;
    return 0;
  endfunction

  // Rewrite a record with one header field wrong and a correct CRC
  task automatic restore_header(input int idx, input int line, input int gin_delta,
                                input int seq_delta);
    logic [29:0] l;
    gin_t g;
    seq_t sq;
    int s;
    s  = seg_of(idx);
    l  = (line >= 0) ? 30'(line) : 30'(line_addr(rec_line[idx]) >> 6);
    g  = seg_gin_u[nseg-1-s] + ((gin_delta > 0) ? 32'd1 : 32'd0);
    sq = seg_seq_u[nseg-1-s] + 32'(idx - seg_first[s]) + ((seq_delta > 0) ? 32'd7 : 32'd0);
    put_record(rec_pos[idx], l, g, sq, rec_old[idx]);
  endtask

  task automatic test_corruption();
    for (int n = 0; n < 16; n++) corrupt_case(0, 1 + n % 5, $sformatf("single bit %0d", n));
    for (int n = 0; n < 16; n++) corrupt_case(1, 1 + n % 5, $sformatf("burst %0d", n));
    corrupt_case(2, 4, "read error");
    corrupt_case(3, 3, "address outside regions");
    corrupt_case(4, 5, "wrong interval");
    corrupt_case(5, 2, "wrong sequence");
  endtask

  // ---------------------------------------------------------------------------
  // Error lines and policies
  // ---------------------------------------------------------------------------
  task automatic pulse_lines(input logic [15:0] lines, input logic [1:0] cls);
    for (int l = 0; l < ERR_LINES; l++) if (lines[l]) err_class[2*l+:2] = cls;
    err_valid = err_valid | lines;
    step();
    err_valid = err_valid & ~lines;
  endtask

  task automatic test_intake();
    ring_pos_t sp;
    int expect_line[10];
    int k;
    reset_dut();
    counts = '{3, 4, 0, 0, 0, 0, 0, 0};
    sp = '0;
    build_history(2, sp, 32'd0);
    policy[0] = {ACT_LOG, 4'd0};
    policy[1] = {ACT_LOG, 4'd0};
    policy[2] = {ACT_LOG, 4'd0};
    policy[3] = {ACT_LOG, 4'd0};
    err_mask  = 16'hDFFF;
    step();
    // Same cycle: lines 9, 4 (class 2), 1, 14 (class 0), 7 (class 3), 13 masked
    for (int l = 0; l < ERR_LINES; l++) err_class[2*l+:2] = 2'd0;
    err_class[2*9+:2] = 2'd2;
    err_class[2*4+:2] = 2'd2;
    err_class[2*7+:2] = 2'd3;
    err_valid = 16'b0110_0010_1001_0010;
    step();
    // Line 14 rises again with class 1 while still pending
    err_valid[14] = 1'b0;
    step();
    err_class[2*14+:2] = 2'd1;
    err_valid[14] = 1'b1;
    step();
    err_valid = '0;
    wait_idle(2000);
    expect_line = '{7, 4, 9, 14, 1, -1, -1, -1, -1, -1};
    check(ev_n == 5, $sformatf("intake: %0d events, expected 5", ev_n));
    for (k = 0; k < 5 && k < ev_n; k++) begin
      check(ev_code[k] == EV_ERR_INTAKE && ev_source[k] == 4'(expect_line[k]), $sformatf(
            "intake order %0d: line %0d, expected %0d", k, ev_source[k], expect_line[k]));
    end
    if (ev_n >= 5) begin
      check(
          ev_class[0] == 2'd3 && ev_class[1] == 2'd2 && ev_class[2] == 2'd2 &&
            ev_class[3] == 2'd1 && ev_class[4] == 2'd0,
          "intake classes");
    end
    check(n_err_event == 5, "error events counted");
    check(irq_seen == '0, "LOG policy raised an interrupt");

    // IRQ policy and a held line that does not retrigger
    reset_dut();
    policy[2] = {ACT_IRQ, 4'd0};
    err_class[2*3+:2] = 2'd2;
    err_valid[3] = 1'b1;
    repeat (20) step();
    err_valid[3] = 1'b0;
    wait_idle(200);
    check(ev_n == 1 && ev_source[0] == 4'd3 && ev_class[0] == 2'd2, "IRQ policy event");
    check(irq_seen == (IRQ_W'(1) << IRQ_ERR_EVENT), "IRQ policy interrupt");

    // REDO policy: not built in the undo-only build, refused while disabled
    reset_dut();
    err_mask  = '1;
    policy[1] = {ACT_REDO, 4'd1};
    enable    = !REDO_EN;
    pulse_lines(16'h0020, 2'd1);
    wait_idle(200);
    check(
        ev_n == 2 && ev_code[0] == EV_ERR_INTAKE && ev_code[1] == EV_ROLLBACK_REFUSED &&
          ev_detail[1] == (REDO_EN ? 16'd1 : 16'd4),
        "REDO refused, not built or not enabled");
    check(irq_seen == (IRQ_W'(1) << IRQ_ROLLBACK_FAILED), "REDO interrupt");
    check(rb_req_cycles == 0 && n_rs_start == 0, "refused REDO raised a quiesce");
    enable = 1'b1;

    // FREEZE until unfreeze
    reset_dut();
    policy[3] = {ACT_FREEZE, 4'd0};
    pulse_lines(16'h8000, 2'd3);
    wait_idle(200);
    check(freeze, "freeze not raised");
    check(ev_n == 2 && ev_code[1] == EV_FREEZE, "FREEZE event");
    check(irq_seen == (IRQ_W'(1) << IRQ_FROZEN), "FROZEN interrupt");
    repeat (10) step();
    check(freeze, "freeze dropped on its own");
    unfreeze = 1'b1;
    step();
    unfreeze = 1'b0;
    step();
    check(!freeze, "unfreeze ignored");

    // UNDO policy from an error line
    reset_dut();
    counts  = '{7, 9, 11, 0, 0, 0, 0, 0};
    sp.page = 24'd8;
    sp.slot = 6'd3;
    build_history(3, sp, 32'd55);
    policy[1] = {ACT_UNDO, 4'd2};
    lat = 40;
    step();
    pulse_lines(16'h0100, 2'd1);
    wait_idle(10000);
    check_snapshot(2, "UNDO policy");
    check(
        ev_n == 2 && ev_code[0] == EV_ERR_INTAKE && ev_source[0] == 4'd8 &&
          ev_code[1] == EV_ROLLBACK_DONE && ev_detail[1] == 16'd2,
        "UNDO policy events");
    check(irq_seen == ((IRQ_W'(1) << IRQ_ERR_EVENT) | (IRQ_W'(1) << IRQ_ROLLBACK_DONE)),
          "UNDO policy interrupts");
  endtask

  // ---------------------------------------------------------------------------
  // Errors that arrive during a rollback
  // ---------------------------------------------------------------------------
  task automatic test_during();
    ring_pos_t sp;
    int ia;
    int idn;
    int ifz;
    reset_dut();
    counts  = '{40, 40, 40, 60, 60, 0, 0, 0};
    sp.page = 24'd12;
    sp.slot = 6'd7;
    build_history(5, sp, 32'd9000);
    policy[0] = {ACT_UNDO, 4'd1};
    policy[1] = {ACT_UNDO, 4'd4};
    lat = 40;
    backpressure = 1'b0;
    step();
    sw_rb(2);
    while (n_restored < 10) step();
    pulse_lines(16'h0001, 2'd0);
    repeat (30) step();
    pulse_lines(16'h0002, 2'd1);
    repeat (40) step();
    pulse_lines(16'h0004, 2'd3);
    wait_idle(40000);
    check_snapshot(4, "deeper error during rollback");
    ia  = find_ev(EV_ROLLBACK_ABANDON, 0);
    idn = find_ev(EV_ROLLBACK_DONE, 0);
    ifz = find_ev(EV_FREEZE, 0);
    check(count_ev(EV_ERR_INTAKE) == 3, "three error events logged");
    check(count_ev(EV_ROLLBACK_ABANDON) == 1 && ev_detail[ia] == 16'd2, "one ABANDON of depth 2");
    check(idn > ia && ev_detail[idn] == 16'd4, "DONE with depth 4 after ABANDON");
    check(ifz > idn, "FREEZE logged before the rollback ended");
    check(freeze_rise_cycle >= done_cycle, "freeze raised during the rollback");
    check(n_truncate == 1 && truncate_d == 4, "truncate depth after restart");
    check(n_done == 1 && n_rollback == 1, "one rollback after restart");
    check(freeze, "deferred freeze not raised");
  endtask

  // ---------------------------------------------------------------------------
  // Write response error
  // ---------------------------------------------------------------------------
  task automatic test_write_error();
    ring_pos_t sp;
    int ib;
    reset_dut();
    counts = '{20, 20, 0, 0, 0, 0, 0, 0};
    sp = '0;
    build_history(2, sp, 32'd1);
    lat = 12;
    wr_err_addr = line_addr(rec_line[newest(5)]);
    step();
    sw_rb(2);
    wait_idle(10000);
    ib = find_ev(EV_RECORD_BAD, 0);
    check(ib >= 0 && ev_detail[ib] == 16'(1 << RBAD_AXI) && ev_addr[ib] == wr_err_addr,
          "write error reported with its line");
    check(find_ev(EV_ROLLBACK_ESCALATE, 0) > ib, "write error escalates");
    check(n_truncate == 0 && irq_seen[IRQ_ROLLBACK_FAILED], "write error not truncated");
  endtask

  // ---------------------------------------------------------------------------
  // Rollbacks across the redo boundary
  // ---------------------------------------------------------------------------
  // Six intervals, the boundary at the third newest: depths 1 to 3 stay in
  // the current generation, 4 to 6 reach into the previous one
  task automatic cross_history(input int variant);
    ring_pos_t sp;
    reset_dut();
    counts  = '{15, 8, 20, 11, 14, 9, 0, 0};
    sp.page = 24'(5 + variant);
    sp.slot = 6'(30 + variant);
    build_history(6, sp, 32'h0100_0000 * 32'(variant));
    gen_gin = seg_gin_u[2];
    lat = (variant % 2) ? 40 : 9;
    backpressure = (variant >= 2);
    step();
  endtask

  task automatic expect_done(input int depth, input string what);
    check_snapshot(depth, what);
    check(count_ev(EV_ROLLBACK_DONE) == 1 && ev_detail[find_ev(EV_ROLLBACK_DONE, 0)] == 16'(depth),
          {what, ": one ROLLBACK_DONE of the depth"});
    check(n_done == 1 && n_rollback == 1, {what, ": one release"});
    check(n_truncate == 1 && truncate_d == depth, {what, ": truncate depth"});
  endtask

  task automatic expect_crossed(input string what);
    if (REDO_EN) begin
      check(n_cross == 1, $sformatf("%s: %0d crosses", what, n_cross));
      check(n_folded == 1, $sformatf("%s: %0d folds", what, n_folded));
      check(cross_ars == 0 && last_ar_cycle > cross_done_cycle, {
            what, ": record read before the cross was done"});
      check(folded_cycle >= last_b_cycle && folded_cycle <= done_cycle, {
            what, ": fold before the last write-back or after the release"});
    end else begin
      check(n_cross == 0 && n_folded == 0, {what, ": undo-only build crossed"});
    end
  endtask

  task automatic test_cross();
    int depth;
    int ia;

    // Crossing rollbacks, done after 1 to 300 cycles
    for (int n = 0; n < 4; n++) begin
      cross_history(n);
      depth = 4 + n % 3;
      cross_delay = (n == 0) ? 1 : 1 + int'(rnd() % 300);
      sw_rb(depth);
      wait_idle(40000);
      expect_done(depth, $sformatf("crossing depth %0d", depth));
      expect_crossed($sformatf("crossing depth %0d, done after %0d", depth, cross_delay));
      if (REDO_EN) begin
        check(first_ar_cycle > cross_done_cycle, "first record read before the cross was done");
        check(cross_done_cycle - cross_cycle >= cross_delay, "cross done seen early");
      end
      check(irq_seen == (IRQ_W'(1) << IRQ_ROLLBACK_DONE), "crossing rollback interrupts");
    end

    // Target interval at the boundary, then one GIN before it
    cross_history(1);
    sw_rb(3);
    wait_idle(20000);
    expect_done(3, "target at the boundary");
    check(n_cross == 0 && n_folded == 0, "target at the boundary crossed");
    cross_history(2);
    gen_gin = seg_gin_u[2] + 32'd1;
    cross_delay = 17;
    sw_rb(3);
    wait_idle(20000);
    expect_done(3, "target one GIN before the boundary");
    expect_crossed("target one GIN before the boundary");

    // A shallow rollback abandoned for a deeper one that crosses
    cross_history(3);
    policy[1]   = {ACT_UNDO, 4'd5};
    cross_delay = 150;
    sw_rb(2);
    while (n_restored < 10 && ev_n == 0) step();
    check(n_cross == 0, "shallow rollback crossed");
    pulse_lines(16'h0002, 2'd1);
    wait_idle(40000);
    expect_done(5, "deeper rollback that crosses");
    expect_crossed("deeper rollback that crosses");
    ia = find_ev(EV_ROLLBACK_ABANDON, 0);
    check(count_ev(EV_ROLLBACK_ABANDON) == 1 && ia >= 0 && ev_detail[ia] == 16'd2,
          "one ABANDON of depth 2");
    if (REDO_EN) check(cross_cycle > abandon_cycle, "cross before the abandon");

    // A crossing rollback deepened during its replay crosses only once
    cross_history(0);
    policy[1]   = {ACT_UNDO, 4'd6};
    cross_delay = 40;
    sw_rb(4);
    while (n_restored < 8 && ev_n == 0) step();
    pulse_lines(16'h0002, 2'd1);
    wait_idle(40000);
    expect_done(6, "crossing rollback made deeper");
    expect_crossed("crossing rollback made deeper");
    check(count_ev(EV_ROLLBACK_ABANDON) == 1, "crossing rollback made deeper: one ABANDON");

    // A deeper request while the cross is pending replaces the depth
    if (REDO_EN) begin
      cross_history(2);
      policy[1]   = {ACT_UNDO, 4'd6};
      cross_delay = 200;
      sw_rb(4);
      for (int k = 0; k < 2000 && !cross_pending; k++) step();
      check(cross_pending, "deeper during the cross: no cross");
      pulse_lines(16'h0002, 2'd1);
      wait_idle(40000);
      expect_done(6, "deeper during the cross");
      expect_crossed("deeper during the cross");
      check(count_ev(EV_ROLLBACK_ABANDON) == 0, "deeper during the cross abandoned a replay");
    end
    policy[1] = {ACT_IRQ, 4'd0};
  endtask

  // ---------------------------------------------------------------------------
  // Restores from MRAM
  // ---------------------------------------------------------------------------
  task automatic rs_sw(input int position);
    sw_restore  = 1'b1;
    sw_position = 4'(position);
    step();
    sw_restore = 1'b0;
  endtask

  function automatic logic [511:0] rs_pattern(input int n);
    logic [511:0] v;
    for (int b = 0; b < 4; b++) v[128*b+:128] = {64'h0, 32'hC0DE_0000 + 32'(n), 32'(b)};
    return v;
  endfunction

  task automatic rs_history();
    ring_pos_t sp;
    reset_dut();
    counts  = '{30, 40, 50, 0, 0, 0, 0, 0};
    sp.page = 24'd4;
    sp.slot = 6'd11;
    build_history(3, sp, 32'd300);
    lat = 20;
    backpressure = 1'b0;
    step();
  endtask

  int restore_high;

  always @(posedge clk) begin
    if (!rst_n) restore_high = 0;
    else if (restore) restore_high++;
  end

  task automatic test_restore();
    int ia;
    int ir;

    // Software restore: accepted in the full build, refused in the undo-only build
    rs_history();
    rs_lines = 5;
    rs_sw(2);
    wait_idle(20000);
    if (REDO_EN) begin
      check(n_rs_start == 1 && rs_pos_log[0] == 2, "software restore: one start at position 2");
      check(n_rs_clear == 1 && n_clear == 1 && n_done == 1, "software restore: clear and release");
      check(n_restored == 5, $sformatf("software restore: %0d lines counted", n_restored));
      check(irq_seen == (IRQ_W'(1) << IRQ_RESTORE_DONE), "software restore: RESTORE_DONE only");
      check(ev_n == 0 && n_truncate == 0 && n_rollback == 0, "software restore: rollback outcome");
      check(restore_high > 0, "software restore: o_restore never high");
      for (int k = 0; k < 5; k++)
        check(read_line(line_addr(600 + k)) === rs_pattern(k), "software restore: line not written");
      check(bad_writes == 0, "software restore: write outside the regions");
    end else begin
      check(n_rs_start == 0 && rb_req_cycles == 0, "undo-only build: restore started");
      check(ev_n == 1 && ev_code[0] == EV_ROLLBACK_REFUSED && ev_detail[0] == 16'd4,
            "undo-only build: REFUSED detail 4");
    end
    rs_lines = 0;

    if (REDO_EN) begin
      // A restore that fails clears nothing
      rs_history();
      rs_result_ok = 1'b0;
      rs_sw(0);
      wait_idle(20000);
      check(n_rs_start == 1 && n_rs_clear == 0 && n_clear == 0 && n_done == 1,
            "failed restore: clear or release");
      check(irq_seen == (IRQ_W'(1) << IRQ_RESTORE_FAILED), "failed restore: RESTORE_FAILED only");
      rs_result_ok = 1'b1;

      // REDO policy with its depth as the position
      rs_history();
      policy[1] = {ACT_REDO, 4'd3};
      pulse_lines(16'h0040, 2'd1);
      wait_idle(20000);
      check(n_rs_start == 1 && rs_pos_log[0] == 3, "REDO policy: start at position 3");
      check(ev_n == 1 && ev_code[0] == EV_ERR_INTAKE && ev_source[0] == 4'd6, "REDO policy: intake");
      check(irq_seen == (IRQ_W'(1) << IRQ_RESTORE_DONE), "REDO policy: RESTORE_DONE only");
      check(n_done == 1 && n_rs_clear == 1, "REDO policy: release");

      // A larger position restarts, a smaller one and an UNDO wait for the end
      rs_history();
      rs_len    = 1500;
      policy[0] = {ACT_UNDO, 4'd1};
      policy[1] = {ACT_REDO, 4'd3};
      policy[2] = {ACT_REDO, 4'd2};
      rs_sw(1);
      while (n_rs_start == 0) step();
      repeat (100) step();
      pulse_lines(16'h0002, 2'd1);
      repeat (200) step();
      check(n_rs_abandon == 1 && n_rs_start == 2, "deeper REDO: no restart");
      pulse_lines(16'h0001, 2'd0);
      repeat (50) step();
      pulse_lines(16'h0004, 2'd2);
      repeat (50) step();
      check(n_rs_start == 2 && n_rs_abandon == 1, "waiting requests disturbed the restore");
      check(n_done == 0, "waiting requests ended the restore");
      rs_len = 300;
      wait_idle(40000);
      check(n_rs_start == 3 && rs_pos_log[0] == 1 && rs_pos_log[1] == 3 && rs_pos_log[2] == 2,
            "deeper REDO: positions 1, 3, then the waiting 2");
      check(n_done == 2 && n_rs_clear == 2, "deeper REDO: two restores");
      check(count_ev(EV_ERR_INTAKE) == 3, "deeper REDO: every request logged");
      check(n_truncate == 0 && n_rollback == 0, "deeper REDO: waiting UNDO ran");

      // An UNDO that waits is judged after the restore, when the ring is empty
      rs_history();
      rs_len    = 800;
      policy[0] = {ACT_UNDO, 4'd2};
      rs_sw(0);
      while (n_rs_start == 0) step();
      pulse_lines(16'h0001, 2'd0);
      wait_idle(40000);
      ir = find_ev(EV_ROLLBACK_REFUSED, 0);
      check(ir >= 0 && ev_detail[ir] == 16'd1, "waiting UNDO: not refused after the restore");
      check(n_done == 1 && n_rs_start == 1 && n_truncate == 0, "waiting UNDO: ran");
      rs_len = 300;

      // REDO during an undo rollback abandons the replay
      rs_history();
      policy[1] = {ACT_REDO, 4'd1};
      sw_rb(2);
      while (n_restored < 10) step();
      pulse_lines(16'h0002, 2'd1);
      wait_idle(40000);
      ia = find_ev(EV_ROLLBACK_ABANDON, 0);
      check(ia >= 0 && ev_detail[ia] == 16'd2, "REDO during a rollback: no ABANDON");
      check(n_rs_start == 1 && rs_pos_log[0] == 1, "REDO during a rollback: no restore");
      check(n_done == 1 && n_truncate == 0 && n_rollback == 0, "REDO during a rollback: release");
      check(irq_seen == ((IRQ_W'(1) << IRQ_RESTORE_DONE)), "REDO during a rollback: interrupts");
      policy[0] = {ACT_IRQ, 4'd0};
      policy[1] = {ACT_IRQ, 4'd0};
      policy[2] = {ACT_IRQ, 4'd0};
    end
  endtask

  // ---------------------------------------------------------------------------
  // Depth limit at the previous redo boundary
  // ---------------------------------------------------------------------------
  task automatic test_limit();
    int ir;

    // Boundaries at the third and fifth newest intervals: depth 6 would cross both
    cross_history(1);
    prev_gin = seg_gin_u[4];
    repeat (3) step();
    check(retained == (REDO_EN ? 4'd5 : 4'd6), $sformatf("previous boundary: retained %0d", retained));
    sw_rb(6);
    wait_idle(40000);
    if (REDO_EN) begin
      ir = find_ev(EV_ROLLBACK_REFUSED, 0);
      check(ev_n == 1 && ir == 0 && ev_detail[ir] == 16'd1, "depth past the previous boundary: refused");
      check(rb_req_cycles == 0 && first_ar_cycle < 0 && n_cross == 0, "refused depth raised a quiesce");
      check(irq_seen == (IRQ_W'(1) << IRQ_ROLLBACK_FAILED), "refused depth: interrupt");
      expect_after(0);
      check_dram("refused depth");
      cross_history(1);
      prev_gin = seg_gin_u[4];
      repeat (3) step();
      sw_rb(5);
      wait_idle(40000);
      expect_done(5, "depth at the previous boundary");
      expect_crossed("depth at the previous boundary");
    end else begin
      expect_done(6, "undo-only build, no boundary limit");
    end

    // One GIN past the start of the fifth newest interval
    cross_history(2);
    prev_gin = seg_gin_u[4] + 32'd1;
    repeat (3) step();
    check(retained == (REDO_EN ? 4'd4 : 4'd6), $sformatf("boundary inside a gap: retained %0d", retained));
    prev_gin = '0;
  endtask

  // ---------------------------------------------------------------------------
  // Replay rate at DRAM latency 40
  // ---------------------------------------------------------------------------
  real rate_total;
  real rate_write;

  task automatic test_rate();
    ring_pos_t sp;
    int n;
    reset_dut();
    counts  = '{20, 600, 0, 0, 0, 0, 0, 0};
    sp.page = 24'd2;
    sp.slot = 6'd9;
    build_history(2, sp, 32'd77);
    lat = 40;
    backpressure = 1'b0;
    step();
    sw_rb(1);
    wait_idle(40000);
    check_snapshot(1, "rate run");
    n = target_recs(1);
    rate_total = real'(done_cycle - first_ar_cycle) / real'(n);
    rate_write = real'(done_cycle - last_first_ar_cycle) / real'(n);
    $display("RATE: %0d lines, %0.2f cycles/line overall, %0.2f cycles/line in the write pass", n,
             rate_total, rate_write);
    check(rate_write <= 10.0, "write pass slower than one line every 10 cycles");
    if (REDO_EN) check(rate_total <= 10.0, "rollback slower than one line every 10 cycles");
    if (!REDO_EN) begin
      $display("RATE: check pass %0.2f cycles/line in %0d multi-record bursts",
               real'(last_first_ar_cycle - first_ar_cycle) / real'(n), long_bursts);
      check(long_bursts >= n / 51, "check pass not read in page bursts");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Requests held before the sequencer is active, and REDO at every point of
  // a rollback
  // ---------------------------------------------------------------------------
  task automatic redo_at(input int offset, input string what);
    int ia;
    int idn;
    rs_history();
    policy[1] = {ACT_REDO, 4'd1};
    sw_rb(2);
    repeat (offset) step();
    pulse_lines(16'h0002, 2'd1);
    wait_idle(40000);
    ia  = find_ev(EV_ROLLBACK_ABANDON, 0);
    idn = find_ev(EV_ROLLBACK_DONE, 0);
    check(n_rs_start == 1 && rs_pos_log[0] == 1, {what, ": one restore at position 1"});
    check(!restore && !active, {what, ": restore left pending"});
    if (idn < 0) begin
      check(count_ev(EV_ROLLBACK_ABANDON) == 1 && ia >= 0 && ev_detail[ia] == 16'd2,
            {what, ": no ABANDON of depth 2"});
      check(n_done == 1 && n_truncate == 0 && n_rollback == 0, {what, ": abandoned rollback ended"});
      check(irq_seen == (IRQ_W'(1) << IRQ_RESTORE_DONE), {what, ": interrupts"});
    end else begin
      // Taken after the replay had ended: the restore follows the release
      check(count_ev(EV_ROLLBACK_ABANDON) == 0, {what, ": finished rollback abandoned"});
      check(n_done == 2 && n_truncate == 1 && n_rollback == 1, {what, ": rollback then restore"});
    end
  endtask

  // A deeper UNDO request near the end of a replay is served, by an abandon
  // and a deeper rollback while the replay runs or after the release once
  // it has ended
  int rb_deeper_at_done = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.rp_done && u_dut.rp_write_r && u_dut.sq_deeper) rb_deeper_at_done++;
  end

  task automatic deeper_at(input int offset, input string what);
    ring_pos_t sp;
    int ia;
    reset_dut();
    counts  = '{20, 20, 20, 20, 0, 0, 0, 0};
    sp.page = 24'd3;
    sp.slot = 6'd5;
    build_history(4, sp, 32'd500);
    policy[0] = {ACT_UNDO, 4'd3};
    lat = 20;
    backpressure = 1'b0;
    step();
    sw_rb(1);
    repeat (offset) step();
    pulse_lines(16'h0001, 2'd0);
    wait_idle(40000);
    ia = find_ev(EV_ROLLBACK_ABANDON, 0);
    check(count_ev(EV_ERR_INTAKE) == 1, {what, ": request not logged"});
    check(ev_n > 0 && ev_code[ev_n-1] == EV_ROLLBACK_DONE && ev_detail[ev_n-1] == 16'd3,
          {what, ": depth 3 not served"});
    if (ia >= 0) begin
      check(ev_detail[ia] == 16'd1 && n_done == 1 && n_truncate == 1 && truncate_d == 3,
            {what, ": abandon and deeper rollback"});
    end else begin
      check(n_done == 2 && n_truncate == 2 && truncate_d == 3, {what, ": rollback then deeper rollback"});
    end
    check_snapshot(3, what);
    policy[0] = {ACT_IRQ, 4'd0};
  endtask

  task automatic test_deeper_at_end();
    int t_end;
    ring_pos_t sp;
    reset_dut();
    counts  = '{20, 20, 20, 20, 0, 0, 0, 0};
    sp.page = 24'd3;
    sp.slot = 6'd5;
    build_history(4, sp, 32'd500);
    lat = 20;
    backpressure = 1'b0;
    step();
    sw_rb(1);
    t_end = cycle;
    wait_idle(40000);
    t_end = done_cycle - t_end;
    for (int off = t_end - 40; off < t_end + 4; off++)
      deeper_at(off, $sformatf("UNDO 3 %0d cycles after a rollback of depth 1", off));
    check(rb_deeper_at_done > 0, "no deeper request taken in the cycle of the replay's done");
  endtask

  // A request taken in the setup cycle whose depth check refuses the running
  // rollback is judged after the release. The check refuses here because the
  // oldest interval leaves the ring during the drain, as a wrap drop does.
  bit setup_hit;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_server.sv_state_r == 2'd2 && u_dut.sq_state_r == 4'd3 &&
        !u_dut.run_valid) setup_hit = 1'b1;
  end

  task automatic setup_refuse_at(input int offset, output bit hit);
    ring_pos_t sp;
    int ir;
    int idn;
    reset_dut();
    counts  = '{20, 20, 20, 20, 0, 0, 0, 0};
    sp.page = 24'd3;
    sp.slot = 6'd5;
    build_history(4, sp, 32'd500);
    policy[0] = {ACT_UNDO, 4'd2};
    lat = 20;
    backpressure = 1'b0;
    setup_hit = 1'b0;
    step();
    sw_rb(4);
    while (!active) step();
    seg_count = 4'd3;
    repeat (offset) step();
    pulse_lines(16'h0001, 2'd0);
    wait_idle(40000);
    hit = setup_hit;
    if (hit) begin
      ir  = find_ev(EV_ROLLBACK_REFUSED, 0);
      idn = find_ev(EV_ROLLBACK_DONE, 0);
      check(ir >= 0 && idn > ir && ev_detail[idn] == 16'd2 && n_done == 2,
            $sformatf("UNDO 2 in the refusing setup cycle, %0d cycles in: not served", offset));
      check_snapshot(2, "UNDO 2 in the refusing setup cycle");
    end
    policy[0] = {ACT_IRQ, 4'd0};
  endtask

  task automatic test_setup_refuse();
    int n_hit;
    bit hit;
    n_hit = 0;
    for (int off = 0; off < 40; off++) begin
      setup_refuse_at(off, hit);
      if (hit) n_hit++;
    end
    check(n_hit > 0, "no request taken in the cycle of a refusing setup");
  endtask

  // A larger REDO position near the end of a restore is served, either by a
  // restart or after the release, whichever side of the engine's done it is
  // taken on
  int rs_act_at_done = 0;
  int rs_restart_late = 0;
  bit rs_done_seen;

  // Once the engine is done, the committer runs on the superblocks it wrote,
  // so the engine must not start again before the release
  always @(posedge clk) begin
    if (!rst_n) begin
      rs_done_seen = 1'b0;
    end else begin
      if (rs_done && u_dut.u_server.sv_state_r == 2'd2) rs_act_at_done++;
      if (rs_start && rs_done_seen) begin
        check(1'b0, "restore engine started again after its done, before the release");
        rs_restart_late++;
      end
      if (rs_done) rs_done_seen = 1'b1;
      if (rb_done) rs_done_seen = 1'b0;
    end
  end

  task automatic larger_at(input int offset, input string what);
    rs_history();
    policy[1] = {ACT_REDO, 4'd3};
    rs_sw(1);
    while (n_rs_start == 0) step();
    repeat (offset) step();
    pulse_lines(16'h0002, 2'd1);
    wait_idle(40000);
    check(count_ev(EV_ERR_INTAKE) == 1, {what, ": request not logged"});
    check(n_rs_start == 2 && rs_pos_log[0] == 1 && rs_pos_log[1] == 3,
          $sformatf("%s: %0d restores started, position 3 not served", what, n_rs_start));
    check(!restore && !active && !busy, {what, ": restore left pending"});
    policy[1] = {ACT_IRQ, 4'd0};
  endtask

  task automatic test_larger_at_done();
    int t_done;
    rs_history();
    rs_sw(1);
    while (n_rs_start == 0) step();
    t_done = cycle;
    while (n_rs_done == 0) step();
    t_done = cycle - t_done;
    wait_idle(20000);
    for (int off = t_done - 12; off < t_done + 3; off++)
      larger_at(off, $sformatf("REDO 3 %0d cycles after the restore start", off));
    check(rs_act_at_done > 0, "no REDO request taken in the cycle of the engine's done");
  endtask

  task automatic test_requests();
    int t_end;
    int n_ab;
    int ir;

    // Busy from the request to the release, software and policy rollbacks
    rs_history();
    sw_rb(1);
    while (!active) begin
      check(busy, "software rollback: not busy before the sequencer");
      step();
    end
    while (active) begin
      check(busy, "software rollback: not busy while active");
      step();
    end
    repeat (3) step();
    check(!busy, "busy after the rollback");
    rs_history();
    policy[0] = {ACT_UNDO, 4'd1};
    err_class = '0;
    err_valid[0] = 1'b1;
    while (u_dut.u_server.sv_state_r == 0) step();
    err_valid[0] = 1'b0;
    while (!active) begin
      check(busy, "policy rollback: not busy before the sequencer");
      step();
    end
    wait_idle(20000);
    policy[0] = {ACT_IRQ, 4'd0};
    if (REDO_EN) begin
      rs_history();
      rs_sw(0);
      while (!active) begin
        check(busy, "software restore: not busy before the sequencer");
        step();
      end
      wait_idle(20000);
    end

    if (!REDO_EN) return;

    // REDO in every state of the rollback up to its release
    rs_history();
    sw_rb(2);
    t_end = cycle;
    wait_idle(40000);
    t_end = done_cycle - t_end;
    for (int off = 0; off < 60; off++) redo_at(off, $sformatf("REDO %0d cycles after the rollback", off));
    n_ab = 0;
    for (int off = t_end - 40; off < t_end + 4; off++) begin
      redo_at(off, $sformatf("REDO %0d cycles after the rollback, near its end", off));
      n_ab += count_ev(EV_ROLLBACK_ABANDON);
    end
    check(n_ab > 0, "no REDO near the end of the replay abandoned it");

    // REDO while the cross waits
    cross_history(2);
    policy[1]   = {ACT_REDO, 4'd1};
    cross_delay = 200;
    sw_rb(4);
    for (int k = 0; k < 2000 && !cross_pending; k++) step();
    check(cross_pending, "REDO during the cross: no cross");
    pulse_lines(16'h0002, 2'd1);
    wait_idle(40000);
    check(count_ev(EV_ROLLBACK_ABANDON) == 1 && ev_detail[find_ev(EV_ROLLBACK_ABANDON, 0)] == 16'd4,
          "REDO during the cross: no ABANDON of depth 4");
    check(n_rs_start == 1 && n_truncate == 0 && n_rollback == 0 && n_done == 1,
          "REDO during the cross: restore and release");
    check(first_ar_cycle < 0, "REDO during the cross: records read");
    policy[1] = {ACT_IRQ, 4'd0};

    // A waiting UNDO is refused even where the ring still holds its depth
    rs_history();
    rs_keep_ring = 1'b1;
    rs_len       = 800;
    policy[0]    = {ACT_UNDO, 4'd1};
    rs_sw(0);
    while (n_rs_start == 0) step();
    pulse_lines(16'h0001, 2'd0);
    wait_idle(40000);
    ir = find_ev(EV_ROLLBACK_REFUSED, 0);
    check(ir >= 0 && ev_detail[ir] == 16'd1, "waiting UNDO over a kept ring: not refused");
    check(n_done == 1 && n_truncate == 0 && first_ar_cycle < 0, "waiting UNDO over a kept ring: ran");
    check(irq_seen == ((IRQ_W'(1) << IRQ_RESTORE_DONE) | (IRQ_W'(1) << IRQ_ROLLBACK_FAILED) |
                       (IRQ_W'(1) << IRQ_ERR_EVENT)), "waiting UNDO over a kept ring: interrupts");
    rs_keep_ring = 1'b0;
    rs_len       = 300;
    policy[0]    = {ACT_IRQ, 4'd0};
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    errors       = 0;
    cycle        = 0;
    rng_state    = 32'h1234_5678 ^ 32'(REDO_EN);
    lat          = 40;
    backpressure = 1'b0;
    build_crc_table();
    default_cfg();
    reset_dut();

    test_depths();
    check(claim_hold_cycles > 0, "copier claims never held during a drain");
    test_refused();
    test_corruption();
    test_intake();
    default_cfg();
    test_during();
    default_cfg();
    test_write_error();
    test_rate();
    test_cross();
    test_limit();
    default_cfg();
    test_restore();
    test_requests();
    test_deeper_at_end();
    test_setup_refuse();
    if (REDO_EN) test_larger_at_done();

    $display("tb_recov: %0d cycles", cycle);
    if (errors == 0) $display("PASS: tb_recov REDO_EN=%0d", REDO_EN);
    else $display("FAIL: tb_recov REDO_EN=%0d, %0d errors", REDO_EN, errors);
    if (errors != 0) $fatal(1);
    $finish;
  end

endmodule
