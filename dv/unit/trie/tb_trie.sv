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
  // Metadata area and page pool
  // ---------------------------------------------------------------------------
  localparam int unsigned META_PAGE = 24'h000400;
  localparam int unsigned SLOT_PAGES = 64;
  localparam int unsigned FMT_AGE = 16;
  localparam int unsigned FMT_WAIT_MAX = FMT_AGE + 8;
  localparam int unsigned FMT_HOLD_RUN = 12_000;
  localparam int unsigned INT_NODES = 32;
  localparam int unsigned SLOT_BEATS = SLOT_PAGES * 256;
  localparam int unsigned META_BEATS = 3 * SLOT_BEATS;
  localparam longint META_BYTE = longint'(META_PAGE) * 4096;
  localparam int unsigned RAND_PAGES = 40;
  localparam int unsigned STREAM_PAGES = 128;
  localparam int unsigned STREAM2_PAGES = 64;
  localparam int unsigned STREAM_IDX = RAND_PAGES;
  localparam int unsigned STREAM2_IDX = RAND_PAGES + STREAM_PAGES;
  localparam int unsigned HIT_IDX = STREAM2_IDX + STREAM2_PAGES;
  localparam int unsigned POOL_PAGES = HIT_IDX + 1;
  localparam page_t STREAM_BASE = 24'h3A_0000;
  localparam page_t STREAM2_BASE = 24'h3C_0000;
  localparam page_t HIT_PAGE = 24'h3B_0000;
  localparam page_t EMPTY_PAGE = 24'h3E_0000;
  localparam int unsigned POOL_LINES = POOL_PAGES * 64;
  localparam int unsigned MAX_ENT = 20;
  localparam int unsigned MAX_BURSTS = 64;
  localparam int unsigned TAGS = CLAIM_ENTRIES;

  int n_intervals;
  localparam longint WATCHDOG = 6_000_000;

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
  logic       boundary_wait = 1'b0;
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
  logic       fwd_valid;
  ent_t       fwd_ent;
  logic       fwd;
  mptr_t      fwd_ptr;
  logic       pclaim_valid;
  logic       pclaim_ready;
  line_t      pclaim_line;
  claim_tag_t pclaim_tag;
  logic       pclaim_rsp_valid;
  claim_rsp_t pclaim_rsp;
  logic       scan_valid;
  logic       scan_ready;
  scan_req_t  scan_req;
  logic       fwd_done;
  logic       fold_valid;
  logic       fold_ready;
  fold_req_t  fold_req;
  logic       alloc_valid;
  mptr_t      alloc_ptr;
  logic       alloc_exhausted;
  logic       alloc_take;
  slot_t      cur_slot;
  slot_t      prev_slot;
  logic       prev_valid;
  gen_t       prev_gen;
  node_t      prev_int_count;
  node_t      prev_leaf_count;
  logic       prev_synced;
  logic       prev_flushed;
  logic       fwd_exhausted;
  logic       prev_drop;
  logic       aw_valid;
  logic       aw_ready;
  mem_a_t     aw;
  logic       aw_bg;
  logic       aw_sel;
  logic       aw_ready_rnd;
  logic       bg_hold;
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
      .i_boundary_wait   (boundary_wait),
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
      .o_fwd_valid       (fwd_valid),
      .o_fwd_ent         (fwd_ent),
      .o_fwd             (fwd),
      .o_fwd_ptr         (fwd_ptr),
      .o_fwd_exhausted   (fwd_exhausted),
      .i_pclaim_valid    (pclaim_valid),
      .o_pclaim_ready    (pclaim_ready),
      .i_pclaim_line     (pclaim_line),
      .i_pclaim_tag      (pclaim_tag),
      .o_pclaim_rsp_valid(pclaim_rsp_valid),
      .o_pclaim_rsp      (pclaim_rsp),
      .i_scan_valid      (scan_valid),
      .o_scan_ready      (scan_ready),
      .i_scan            (scan_req),
      .i_fwd_done        (fwd_done),
      .i_fold_valid      (fold_valid),
      .o_fold_ready      (fold_ready),
      .i_fold            (fold_req),
      .i_alloc_valid     (alloc_valid),
      .i_alloc_ptr       (alloc_ptr),
      .i_alloc_exhausted (alloc_exhausted),
      .o_alloc_take      (alloc_take),
      .o_cur_slot        (cur_slot),
      .o_prev_slot       (prev_slot),
      .o_prev_valid      (prev_valid),
      .o_prev_gen        (prev_gen),
      .o_prev_int_count  (prev_int_count),
      .o_prev_leaf_count (prev_leaf_count),
      .o_prev_synced     (prev_synced),
      .o_prev_flushed    (prev_flushed),
      .i_prev_drop       (prev_drop),
      .o_dram_aw_valid   (aw_valid),
      .i_dram_aw_ready   (aw_ready),
      .o_dram_aw         (aw),
      .o_dram_aw_bg      (aw_bg),
      .i_dram_aw_sel     (aw_sel),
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
  bit          trace_on = 0;
  line_t       trace_line;

  initial trace_on = $value$plusargs("trace=%h", trace_line);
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
  iid_t                pend_wid        [META_BEATS];

  int unsigned         lat_min = 10;
  int unsigned         lat_span = 50;
  int unsigned         ready_pct = 70;
  bit                  flip_arm = 0;
  bit                  rerr_arm = 0;
  longint              flip_addr = -1;
  longint              ar_beats = 0;
  longint              w_beats = 0;
  longint              fmt_beats = 0;
  longint              fmt_last_aw = 0;
  longint              fmt_aws = 0;
  longint              fmt_gap_max = 0;

  // Reads in flight, answered in order
  longint              rq_addr         [MAX_BURSTS];
  iid_t                rq_id           [MAX_BURSTS];
  longint              rq_due          [MAX_BURSTS];
  bit                  rq_flip         [MAX_BURSTS];
  bit                  rq_err          [MAX_BURSTS];
  int unsigned         rq_len          [MAX_BURSTS];
  int unsigned         rq_beat = 0;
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
  // W beats taken ahead of their AW, which AXI allows while the AW is offered
  beat_t               ew_data       [MAX_BURSTS];
  logic                ew_last       [MAX_BURSTS];
  int unsigned         ew_head = 0;
  int unsigned         ew_tail = 0;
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

  // Formatting is wanted from a start to its end, and while the testbench
  // raises the boundary wait. An AW offered while it was wanted stays on
  // offer until taken.
  logic starting = 1'b0;
  logic offer_wanted = 1'b0;
  logic fmt_wanted;

  assign fmt_wanted = starting || boundary_wait || offer_wanted;

  always @(posedge clk) begin
    if (start_done) starting <= 1'b0;
    offer_wanted <= aw_valid && !aw_ready && fmt_wanted;
  end

  // Port stand-in. A background AW is taken only while the hold is low or
  // once the port has selected it, and the select follows an AW that was
  // offered and not taken, as at the DRAM port.
  // Port stand-in. A background AW is selected in a cycle in which the hold
  // is low and was low in the cycle before, and is taken from the next cycle
  // on. Any other AW is selected once it has been offered. An AW that is
  // selected and not taken is held, as at the DRAM port.
  logic bg_hold_q;

  assign aw_ready = aw_ready_rnd && (!aw_bg || aw_sel);

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_sel    <= 1'b0;
      bg_hold_q <= 1'b0;
    end else begin
      aw_sel    <= aw_valid && !aw_ready && (!aw_bg || aw_sel || (!bg_hold && !bg_hold_q));
      bg_hold_q <= bg_hold;
    end
  end

  // Hold runs of random length while bg_hold_pct is set
  int unsigned bg_hold_pct = 0;
  int unsigned bg_run_max = 64;
  bit          bg_hold_force = 0;
  int unsigned bg_run = 0;

  always @(posedge clk) begin
    if (bg_run == 0) begin
      bg_run  <= 1 + rnd(bg_run_max);
      bg_hold <= bg_hold_force || (rnd(100) < bg_hold_pct);
    end else begin
      bg_run <= bg_run - 1;
      if (bg_hold_force) bg_hold <= 1'b1;
    end
  end

  always @(posedge clk) begin
    longint addr;
    int unsigned beat;
    logic [127:0] data;

    r_valid  <= 1'b0;
    b_valid  <= 1'b0;
    ar_ready     <= (rnd(100) < ready_pct);
    aw_ready_rnd <= (rnd(100) < ready_pct);
    w_ready      <= (rnd(100) < ready_pct);

    if (rst_n) begin
      // Address read
      if (ar_valid && ar_ready) begin
        addr = longint'(ar.addr);
        ar_beats += ar.len + 1;
        // A fill reads one sector, or the rest of one leaf
        if (!in_meta(addr) || addr[3:0] != 0 || ar.len > 31 ||
            ((addr & 511) + (longint'(ar.len) + 1) * 16 > 512)) begin
          fail($sformatf("bad fill request addr %h len %0d", addr, ar.len));
        end else begin
          for (int k = 0; k <= int'(ar.len); k++) begin
            if (pend_writes[addr_beat(addr)+k] != 0)
              fail($sformatf("fill of %h while its write-back is in flight", addr + k * 16));
          end
        end
        rq_len[rq_tail%MAX_BURSTS] = ar.len + 1;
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

      // Read data, one beat per cycle, the corruption on the first beat
      if (rq_head != rq_tail && rq_due[rq_head%MAX_BURSTS] <= cycle) begin
        data = dmem[addr_beat(rq_addr[rq_head%MAX_BURSTS])+rq_beat];
        if (rq_flip[rq_head%MAX_BURSTS] && rq_beat == 0) data[37] = ~data[37];
        r_valid <= 1'b1;
        r.id    <= rq_id[rq_head % MAX_BURSTS];
        r.data  <= data;
        r.resp  <= (rq_err[rq_head % MAX_BURSTS] && rq_beat == 0) ? AXI_SLVERR : AXI_OKAY;
        r.last  <= (rq_beat + 1 == rq_len[rq_head%MAX_BURSTS]);
        if (rq_beat + 1 == rq_len[rq_head%MAX_BURSTS]) begin
          rq_beat = 0;
          rq_head++;
        end else begin
          rq_beat++;
        end
      end

      // Address write. Writes of one address on different IDs would not be
      // ordered by the DRAM, so a write to a sector with a write still open
      // must use the ID of that write.
      if (aw_valid && aw_ready) begin
        addr = longint'(aw.addr);
        // A formatter burst goes as write-path traffic only while it is
        // wanted, by a waiting boundary or a start, and once it has waited
        // FMT_AGE cycles
        if (aw.id[IID_W-1:IID_W-2] == fj_trie_pkg::IID_FMT) begin
          if (!aw_bg && cycle - fmt_last_aw < FMT_AGE)
            fail($sformatf("formatter AW taken as write-path traffic %0d cycles after the last",
                           cycle - fmt_last_aw));
          if (!aw_bg && !fmt_wanted) fail("formatter AW taken as write-path traffic with no boundary or start waiting");
          if (cycle - fmt_last_aw > fmt_gap_max) fmt_gap_max = cycle - fmt_last_aw;
          fmt_last_aw = cycle;
          fmt_aws++;
        end
        if (aw_bg && aw.len > 1) fail($sformatf("background burst of %0d beats", aw.len + 1));
        for (int i = 0; i <= int'(aw.len); i++) begin
          if (in_meta(addr) && pend_writes[addr_beat(addr)+i] != 0 &&
              pend_wid[addr_beat(addr)+i] != aw.id) begin
            fail($sformatf("write to %h on ID %h while a write on ID %h is open", addr + i * 16,
                           aw.id, pend_wid[addr_beat(addr)+i]));
          end
        end
        if (!in_meta(
                addr
            ) || addr[3:0] != 0 || aw.len > 15 ||
                ((addr & 4095) + (longint'(aw.len) + 1) * 16 > 4096)) begin
          fail($sformatf("bad write burst addr %h len %0d", addr, aw.len));
        end
        wq_addr[wq_tail%MAX_BURSTS] = addr;
        wq_id[wq_tail%MAX_BURSTS]   = aw.id;
        wq_len[wq_tail%MAX_BURSTS]  = aw.len + 1;
        for (int i = 0; i <= int'(aw.len); i++) begin
          pend_writes[addr_beat(addr)+i]++;
          pend_wid[addr_beat(addr)+i] = aw.id;
        end
        wq_tail++;
      end

      // Write data, each beat checked against its position once its AW is in
      if (w_valid && w_ready) begin
        if (wq_data_ptr == wq_tail && !aw_valid) fail("write data with no address offered");
        if (w.strb != '1) fail("partial write strobe");
        ew_data[ew_tail%MAX_BURSTS] = w.data;
        ew_last[ew_tail%MAX_BURSTS] = w.last;
        ew_tail++;
        if (ew_tail - ew_head > 16) fail("write data too far ahead of its address");
      end
      while (ew_head != ew_tail && wq_data_ptr != wq_tail) begin
        addr = wq_addr[wq_data_ptr%MAX_BURSTS] + wq_beat * 16;
        beat = addr_beat(addr);
        w_beats++;
        if (ew_data[ew_head%MAX_BURSTS][127:96] !=
            tb_sector_crc(ew_data[ew_head%MAX_BURSTS][95:0], beat_pos(beat))) begin
          fail($sformatf("sector written to %h carries a bad CRC", addr));
        end
        if (ew_data[ew_head%MAX_BURSTS][95:0] == '0) fmt_beats++;
        wq_data[wq_data_ptr%MAX_BURSTS][wq_beat] = ew_data[ew_head%MAX_BURSTS];
        if (ew_last[ew_head%MAX_BURSTS] != (wq_beat + 1 == wq_len[wq_data_ptr%MAX_BURSTS]))
          fail("W last misplaced");
        ew_head++;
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
  // Free-list stand-in: a prefetch queue with random refill
  // ---------------------------------------------------------------------------
  int unsigned log_ready_pct = 100;

  always @(posedge clk) log_ready <= (rnd(100) < log_ready_pct);

  mptr_t       aq          [16];
  int unsigned aq_head = 0;
  int unsigned aq_tail = 0;
  int unsigned alloc_next = 1;
  int unsigned alloc_pct = 40;
  bit          alloc_dry = 0;
  bit          exhaust_seen = 0;
  longint      n_taken = 0;
  mptr_t       last_taken = '0;
  longint      n_reported = 0;
  bit          mptr_taken  [8192];
  bit          mptr_used   [8192];

  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_valid     <= 1'b0;
      alloc_ptr       <= '0;
      alloc_exhausted <= 1'b0;
    end else begin
      if (alloc_take) begin
        if (!alloc_valid || aq_head == aq_tail) begin
          fail("allocator popped while empty");
        end else begin
          mptr_taken[aq[aq_head%16]%8192] = 1;
          last_taken = aq[aq_head%16];
          aq_head++;
          n_taken++;
        end
      end
      if (!alloc_dry && aq_tail - aq_head < 4 && rnd(100) < alloc_pct) begin
        aq[aq_tail%16] = mptr_t'(alloc_next);
        alloc_next++;
        aq_tail++;
      end
      if (alloc_exhausted) exhaust_seen = 1;
      alloc_valid     <= (aq_head != aq_tail);
      alloc_ptr       <= aq[aq_head%16];
      alloc_exhausted <= alloc_dry && (aq_head == aq_tail);
    end
  end

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  // Each trie keeps valid, folded, stamp and pointer per line of the pool
  page_t  pool_page  [POOL_PAGES];
  bit     mc_valid   [POOL_LINES];
  bit     mc_folded  [POOL_LINES];
  stamp_t mc_stamp   [POOL_LINES];
  mptr_t  mc_ptr     [POOL_LINES];
  bit     mp_valid   [POOL_LINES];
  bit     mp_folded  [POOL_LINES];
  stamp_t mp_stamp   [POOL_LINES];
  mptr_t  mp_ptr     [POOL_LINES];
  bit     mp_held    [POOL_LINES];
  bit     mp_exists = 0;
  gen_t   mp_gen;
  gen_t   model_gen;
  bit     model_gen_known = 0;
  bit     fwd_window = 0;
  bit     lost_q = 0;
  longint lost_cycle = -1;
  int     skip_idx   [4096];
  int     n_skips = 0;
  longint n_recover = 0;

  // An answer seen in the cycle of the loss report was decided before it
  function automatic bit lost_now();
    return lost_q && (lost_cycle != cycle);
  endfunction

  function automatic int line_index(input line_t line);
    for (int p = 0; p < POOL_PAGES; p++) begin
      if (pool_page[p] == line[29:6]) return p * 64 + int'(line[5:0]);
    end
    return -1;
  endfunction

  function automatic line_t pool_line(input int idx);
    return {pool_page[idx/64], 6'(idx % 64)};
  endfunction

  task automatic clear_cur();
    for (int i = 0; i < POOL_LINES; i++) begin
      mc_valid[i]  = 0;
      mc_folded[i] = 0;
      mc_stamp[i]  = '0;
      mc_ptr[i]    = '0;
    end
  endtask

  task automatic model_reset();
    clear_cur();
    for (int i = 0; i < POOL_LINES; i++) mp_valid[i] = 0;
    mp_exists       = 0;
    model_gen_known = 0;
    fwd_window      = 0;
    n_skips         = 0;
  endtask

  // A line skipped by a claim or a forward must have been taken by the other
  task automatic check_skips();
    for (int s = 0; s < n_skips; s++) begin
      int idx;
      idx = skip_idx[s];
      if (mp_exists && mp_valid[idx] && mp_ptr[idx] == '0 && !exhaust_seen) begin
        fail($sformatf("line %h skipped but never given a pointer", pool_line(idx)));
      end
    end
    n_skips = 0;
  endtask

  task automatic model_gen_seen(input gen_t gen);
    if (!model_gen_known) begin
      model_gen_known = 1;
      model_gen       = gen;
    end else if (gen != model_gen) begin
      check_skips();
      if (lost_q) begin
        // Recovery: nothing walkable in the previous slot
        mp_exists = 0;
        lost_q    = 0;
        n_recover++;
      end else begin
        for (int i = 0; i < POOL_LINES; i++) begin
          mp_valid[i]  = mc_valid[i];
          mp_folded[i] = mc_folded[i];
          mp_stamp[i]  = mc_stamp[i];
          mp_ptr[i]    = mc_ptr[i];
          mp_held[i]   = 0;
        end
        mp_exists = REDO;
        mp_gen    = model_gen;
      end
      clear_cur();
      fwd_window   = mp_exists;
      exhaust_seen = alloc_dry;
      model_gen    = gen;
    end
  endtask

  task automatic take_ptr(input int idx, input mptr_t ptr, input string who);
    n_reported++;
    if (!mp_exists || idx < 0 || !mp_valid[idx] || mp_ptr[idx] != '0) begin
      fail($sformatf("%s pointer for line %h that needs none", who, (idx < 0) ? '0 : pool_line(idx)));
    end
    if (ptr == '0 || !mptr_taken[ptr%8192] || mptr_used[ptr%8192]) begin
      fail($sformatf("%s pointer %0d not taken from the allocator or given twice", who, ptr));
    end
    mptr_used[ptr%8192] = 1;
    if (idx >= 0) mp_ptr[idx] = ptr;
  endtask

  task automatic note_skip(input int idx);
    if (idx >= 0 && n_skips < 4096) begin
      skip_idx[n_skips] = idx;
      n_skips++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Outstanding operations
  // ---------------------------------------------------------------------------
  bit                os_busy             [MAX_ENT];
  line_t             os_line             [MAX_ENT];
  epoch_t            os_epoch            [MAX_ENT];
  stamp_t            os_stamp            [MAX_ENT];
  gen_t              os_gen              [MAX_ENT];
  dec_kind_e         os_kind             [MAX_ENT];
  logic        [7:0] os_tag              [MAX_ENT];
  bit                os_fill             [MAX_ENT];
  longint            os_seq              [MAX_ENT];
  bit                os_fwd_wait         [MAX_ENT];
  bit                os_refused          [MAX_ENT];
  line_t             os_fwd_line         [MAX_ENT];
  longint            issue_seq = 0;
  longint            answered = 0;
  longint            issued = 0;
  longint            n_logged_before = 0;
  longint            n_log = 0;
  longint            n_fwd = 0;
  longint            n_nofwd = 0;
  longint            n_fwd_exh = 0;
  longint            n_rel_off = 0;
  longint            mark_seq            [     64];
  int unsigned       mark_head = 0;
  int unsigned       mark_tail = 0;
  longint            first_take = -1;
  longint            last_answer = 0;
  longint            last_fwd = 0;
  bit                ecc_seen = 0;

  always @(posedge clk) if (ecc_uncorr) ecc_seen <= 1'b1;

  always @(posedge clk) if (fwd_exhausted && !fwd_valid) fail("exhaustion pulse without a forward answer");

  // Fills first, so that a fill and its release in one cycle pair up
  always @(posedge clk) begin
    if (rst_n) begin
      if (fill_valid) match_fill();
      if (rel_valid) check_answer(rel_ent, 1'b0, '0);
      if (log_valid && log_ready) begin
        if (log_req.kind == DEC_MARK) begin
          for (int e = 0; e < MAX_ENT; e++) begin
            if (os_busy[e] && os_seq[e] < mark_seq[mark_head%64])
              fail("mark passed an older operation");
            if (os_fwd_wait[e]) fail("mark passed an open forward decision");
          end
          mark_head++;
          model_gen_seen(log_req.epoch.gen);
        end else begin
          check_answer(log_req.ent, 1'b1, log_req);
        end
      end
      if (fwd_valid) check_fwd();
      if (abort) begin
        for (int e = 0; e < MAX_ENT; e++) if (os_busy[e] || os_fwd_wait[e]) os_refused[e] = 1;
      end
      if (trie_lost) begin
        lost_q     = 1;
        lost_cycle = cycle;
      end
      if (start) lost_q = 0;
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
  bit          dq_lost      [MAX_ENT];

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
      dq_lost[dq_count]   = lost_now();
      dq_count++;
      return;
    end
    apply_answer(ent, is_log, lr, lost_now());
    do begin
      progress = 0;
      for (int i = 0; i < dq_count; i++) begin
        if (!older_open(dq_ent[i])) begin
          apply_answer(dq_ent[i], dq_is_log[i], dq_lr[i], dq_lost[i]);
          for (int j = i; j + 1 < dq_count; j++) begin
            dq_ent[j]    = dq_ent[j+1];
            dq_is_log[j] = dq_is_log[j+1];
            dq_lr[j]     = dq_lr[j+1];
            dq_lost[j]   = dq_lost[j+1];
          end
          dq_count--;
          progress = 1;
          break;
        end
      end
    end while (progress);
  endtask

  task automatic apply_answer(input ent_t ent, input bit is_log, input log_req_t lr, input bit lost);
    int idx;
    bit seen_before;
    bit want_fwd;
    os_busy[ent] = 0;
    if (trace_on && os_line[ent] == trace_line) begin
      $display("TRACE @%0d answer ent %0d log %0d stamp %0d gen %0d", cycle, ent, is_log,
               os_stamp[ent], os_gen[ent]);
    end
    answered++;
    last_answer = cycle;
    model_gen_seen(os_gen[ent]);
    idx = line_index(os_line[ent]);
    if (lost || !enable) begin
      if (is_log) fail("log request while tracking is lost or disabled");
      n_rel_off++;
      return;
    end
    if (!os_fill[ent]) fail($sformatf("entry %0d answered with no filter fill", ent));
    seen_before = (idx >= 0) && mc_valid[idx] && !mc_folded[idx] &&
        (mc_stamp[idx] == os_stamp[ent]);
    if (seen_before) begin
      n_logged_before++;
      if (is_log) fail($sformatf("line %h logged twice in one interval", os_line[ent]));
      return;
    end
    if (idx >= 0) begin
      mc_valid[idx]  = 1;
      mc_folded[idx] = 0;
      mc_stamp[idx]  = os_stamp[ent];
    end
    if (!is_log) begin
      fail($sformatf("line %h released but never logged", os_line[ent]));
    end else begin
      n_log++;
      if (lr.kind != os_kind[ent] || lr.line != os_line[ent] || lr.epoch != os_epoch[ent]) begin
        fail("log request fields differ from the operation");
      end
      want_fwd = REDO && fwd_window && mp_exists;
      if (lr.fwd != want_fwd) fail($sformatf("log request fwd %0d, window %0d", lr.fwd, want_fwd));
      if (lr.fwd_ptr != '0) fail("log request carries a pointer");
      if (lr.fwd) begin
        os_fwd_wait[ent] = 1;
        os_fwd_line[ent] = os_line[ent];
      end
    end
  endtask

  // Answers for the line of the order case
  line_t  watch_line = '1;
  bit     watch_fwd_seen;
  bit     watch_fwd_made;
  line_t  reset_line_a = '1;
  line_t  reset_line_b = '1;
  bit     reset_a_seen;
  bit     reset_b_seen;
  longint n_fwd_refused = 0;
  longint watch_claim_cycle;
  int     watch_claim_rsp = -1;

  task automatic check_fwd();
    int idx;
    bit need;
    if (!REDO) fail("forward answer without the redo path");
    if (!os_fwd_wait[fwd_ent]) begin
      fail($sformatf("forward answer for entry %0d with no open log request", fwd_ent));
      return;
    end
    os_fwd_wait[fwd_ent] = 0;
    last_fwd = cycle;
    if (os_fwd_line[fwd_ent] == watch_line) begin
      watch_fwd_seen = 1;
      watch_fwd_made = fwd;
    end
    idx = line_index(os_fwd_line[fwd_ent]);
    need = mp_exists && idx >= 0 && mp_valid[idx] && mp_ptr[idx] == '0;
    if (os_fwd_line[fwd_ent] == reset_line_a) reset_a_seen = os_refused[fwd_ent] && !fwd;
    if (os_fwd_line[fwd_ent] == reset_line_b) reset_b_seen = os_refused[fwd_ent] && !fwd;
    if (os_refused[fwd_ent]) begin
      // A lookup held across a head reset makes no forward. Its entry may
      // keep a pointer that the model does not know.
      n_fwd_refused++;
      if (idx >= 0) mp_held[idx] = 1;
      if (fwd || fwd_exhausted) begin
        fail($sformatf("forward of %h held across a head reset was made", os_fwd_line[fwd_ent]));
      end
      return;
    end
    if (fwd_exhausted) begin
      n_fwd_exh++;
      if (fwd) fail("exhaustion flagged on a forward that was made");
      else if (!need) fail("exhaustion flagged for a line that needs no pointer");
      else if (!exhaust_seen) fail("exhaustion flagged while the allocator was not dry");
    end else if (!fwd && need && !lost_q && enable) begin
      fail($sformatf("no forward and no exhaustion for line %h that needs a pointer",
                     os_fwd_line[fwd_ent]));
    end
    if (fwd) begin
      n_fwd++;
      if (lost_now()) fail("forward made while tracking is lost");
      take_ptr(idx, fwd_ptr, "forward");
    end else begin
      n_nofwd++;
      note_skip(idx);
    end
  endtask

  function automatic bit fwd_open_any();
    for (int e = 0; e < MAX_ENT; e++) if (os_fwd_wait[e]) return 1;
    return 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Operation driver
  // ---------------------------------------------------------------------------
  dec_req_t    q_op            [4096];
  int unsigned q_head = 0;
  int unsigned q_tail = 0;

  function automatic int free_ent(input dec_kind_e kind);
    int lo;
    int hi;
    lo = (kind == DEC_HINT) ? 16 : 0;
    hi = (kind == DEC_HINT) ? 20 : 16;
    for (int e = lo; e < hi; e++) if (!os_busy[e] && !os_fwd_wait[e]) return e;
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
          os_refused[op.ent] = abort;
          os_line[op.ent]  = op.line;
          os_epoch[op.ent] = op.epoch;
          os_stamp[op.ent] = op.epoch.stamp;
          os_gen[op.ent]   = op.epoch.gen;
          os_kind[op.ent]  = op.kind;
          os_tag[op.ent]   = op.epoch.gin[7:0];
          os_fill[op.ent]  = 0;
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

  // ---------------------------------------------------------------------------
  // Claim driver: random free tags, up to eight in flight
  // ---------------------------------------------------------------------------
  line_t       q_claim        [4096];
  int unsigned qc_head = 0;
  int unsigned qc_tail = 0;
  bit          tag_busy       [TAGS];
  bit          tag_refused    [TAGS];
  longint      n_claim_refused = 0;
  line_t       tag_line       [TAGS];
  int unsigned claims_out = 0;
  int unsigned claim_limit = TAGS;
  longint      n_claim_alloc = 0;
  longint      n_claim_skip = 0;
  longint      n_claim_fail = 0;
  longint      claim_first = -1;
  longint      claim_last = 0;
  longint      n_claim_answers = 0;

  function automatic int free_tag();
    int start_tag;
    start_tag = rnd(TAGS);
    for (int k = 0; k < TAGS; k++) begin
      if (!tag_busy[(start_tag+k)%TAGS]) return (start_tag + k) % TAGS;
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    int t;
    if (!rst_n) begin
      pclaim_valid <= 1'b0;
    end else begin
      if (pclaim_valid && pclaim_ready) begin
        tag_busy[pclaim_tag] = 1;
        tag_refused[pclaim_tag] = abort;
        tag_line[pclaim_tag] = pclaim_line;
        claims_out++;
        qc_head++;
        if (claim_first < 0) claim_first = cycle;
      end
      if (pclaim_rsp_valid && pclaim_rsp.rsp != CLAIM_SCAN) check_claim();
      if (abort) begin
        for (int k = 0; k < TAGS; k++) if (tag_busy[k]) tag_refused[k] = 1;
      end
      if (pclaim_valid && !pclaim_ready) begin
        // Hold
      end else begin
        pclaim_valid <= 1'b0;
        t = free_tag();
        if (qc_head != qc_tail && t >= 0 && claims_out < claim_limit) begin
          pclaim_valid <= 1'b1;
          pclaim_line  <= q_claim[qc_head%4096];
          pclaim_tag   <= claim_tag_t'(t);
        end
      end
    end
  end

  task automatic check_claim();
    int idx;
    line_t line;
    if (!tag_busy[pclaim_rsp.tag]) begin
      fail($sformatf("claim answer for idle tag %0d", pclaim_rsp.tag));
      return;
    end
    tag_busy[pclaim_rsp.tag] = 0;
    claims_out--;
    claim_last = cycle;
    line = tag_line[pclaim_rsp.tag];
    n_claim_answers++;
    if (line == watch_line) begin
      watch_claim_rsp   = int'(pclaim_rsp.rsp);
      watch_claim_cycle = cycle;
    end
    idx  = line_index(line);
    if (tag_refused[pclaim_rsp.tag]) begin
      n_claim_refused++;
      if (pclaim_rsp.rsp != CLAIM_FAIL) fail($sformatf("claim of %h held across an abort was not refused", line));
    end else if (pclaim_rsp.rsp == CLAIM_ALLOC) begin
      n_claim_alloc++;
      if (lost_now()) fail("claim allocated while tracking is lost");
      take_ptr(idx, pclaim_rsp.ptr, "claim");
    end else if (pclaim_rsp.rsp == CLAIM_SKIP) begin
      n_claim_skip++;
      if (!mp_exists || lost_now()) fail("claim skipped with no walkable previous trie");
      note_skip(idx);
    end else begin
      n_claim_fail++;
      if (mp_exists && !lost_q && !exhaust_seen) fail($sformatf("claim of %h failed", line));
    end
  endtask

  task automatic push_claim(input line_t line);
    q_claim[qc_tail%4096] = line;
    qc_tail++;
  endtask

  // ---------------------------------------------------------------------------
  // Scan driver: leaf scans of the previous trie, two in flight
  // ---------------------------------------------------------------------------
  page_t       q_scan         [1024];
  int unsigned qs_head = 0;
  int unsigned qs_tail = 0;
  bit          scan_busy      [SCAN_ENTRIES];
  page_t       scan_page      [SCAN_ENTRIES];
  int          scan_sector    [SCAN_ENTRIES];
  bit          scan_offered   [SCAN_ENTRIES][64];
  int unsigned scans_out = 0;
  longint      n_scan = 0;
  longint      n_scan_lines = 0;
  longint      n_scan_answers = 0;
  longint      n_scan_fail = 0;
  longint      n_scan_empty = 0;
  longint      scan_first = -1;
  longint      scan_last = 0;

  always @(posedge clk) begin
    int t;
    if (!rst_n) begin
      scan_valid <= 1'b0;
    end else begin
      if (scan_valid && scan_ready) begin
        scan_busy[scan_req.tag]   = 1;
        scan_page[scan_req.tag]   = scan_req.page;
        scan_sector[scan_req.tag] = 0;
        for (int l = 0; l < 64; l++) scan_offered[scan_req.tag][l] = 0;
        scans_out++;
        qs_head++;
        if (scan_first < 0) scan_first = cycle;
      end
      if (pclaim_rsp_valid && pclaim_rsp.rsp == CLAIM_SCAN) check_scan();
      if (scan_valid && !scan_ready) begin
        // Hold
      end else begin
        scan_valid <= 1'b0;
        t = -1;
        for (int k = SCAN_ENTRIES - 1; k >= 0; k--) if (!scan_busy[k]) t = k;
        if (qs_head != qs_tail && t >= 0) begin
          scan_valid    <= 1'b1;
          scan_req.page <= q_scan[qs_head%1024];
          scan_req.tag  <= claim_tag_t'(t);
        end
      end
    end
  end

  // Every offered line must be valid with pointer 0 in the model, and a line
  // left out that the model still has valid with pointer 0 must get its
  // pointer from a forward already decided
  task automatic check_scan();
    scan_ans_t  a;
    logic [1:0] mask;
    int         id;
    int         idx;
    page_t      page;
    a    = scan_ans_t'(pclaim_rsp.ptr);
    mask = a.mask;
    id = int'(pclaim_rsp.tag);
    n_scan_answers++;
    if (id >= SCAN_ENTRIES || !scan_busy[id]) begin
      fail($sformatf("scan answer for idle scan %0d", id));
      return;
    end
    page = scan_page[id];
    if (a.rsvd != '0) fail("scan answer with reserved bits set");
    if (a.fail) begin
      n_scan_fail++;
      if (!a.last) fail("failed scan answer without its last flag");
      if (mp_exists && !lost_q && enable) fail($sformatf("scan of %h failed", page));
    end else begin
      if (!mp_exists || lost_now()) fail("scan answered with no walkable previous trie");
      if (int'(a.sector) < scan_sector[id]) begin
        fail($sformatf("scan of %h answered sector %0d after sector %0d", page, a.sector,
                       scan_sector[id] - 1));
      end
      scan_sector[id] = int'(a.sector) + 1;
      for (int k = 0; k < 2; k++) begin
        idx = line_index({page, a.sector, 1'(k)});
        if (mask[k]) begin
          n_scan_lines++;
          scan_offered[id][2*int'(a.sector)+k] = 1;
          if (idx < 0 || !mp_valid[idx] || mp_ptr[idx] != '0) begin
            fail($sformatf("scan offered line %h that needs no copy", {page, a.sector, 1'(k)}));
          end
        end
      end
      if (a.last && a.sector != 5'd31) begin
        // No path to the leaf, so no line of the page is valid
        n_scan_empty++;
        for (int l = 0; l < 64; l++) begin
          idx = line_index({page, 6'(l)});
          if (idx >= 0 && mp_valid[idx]) fail($sformatf("scan of %h found no leaf", page));
        end
      end
    end
    if (a.last) begin
      if (!a.fail && mp_exists && !lost_now()) begin
        for (int l = 0; l < 64; l++) begin
          idx = line_index({page, 6'(l)});
          if (idx >= 0 && !scan_offered[id][l] && mp_valid[idx] && mp_ptr[idx] == '0 &&
              !mp_held[idx])
            note_skip(idx);
        end
      end
      scan_busy[id] = 0;
      scans_out--;
      n_scan++;
      scan_last = cycle;
    end
  endtask

  task automatic push_scan(input page_t page);
    q_scan[qs_tail%1024] = page;
    qs_tail++;
  endtask

  // ---------------------------------------------------------------------------
  // Fold driver
  // ---------------------------------------------------------------------------
  fold_req_t   q_fold        [4096];
  int unsigned qf_head = 0;
  int unsigned qf_tail = 0;
  longint      n_fold = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      fold_valid <= 1'b0;
    end else begin
      if (fold_valid && fold_ready) begin
        qf_head++;
        n_fold++;
        apply_fold(fold_req);
      end
      if (fold_valid && !fold_ready) begin
        // Hold
      end else if (qf_head != qf_tail) begin
        fold_valid <= 1'b1;
        fold_req   <= q_fold[qf_head%4096];
      end else begin
        fold_valid <= 1'b0;
      end
    end
  end

  // Order with writes on the same line does not change any answer, so the
  // fold is applied to the model when it is taken
  task automatic apply_fold(input fold_req_t f);
    logic [1:0] mask;
    if (trace_on && f.page == trace_line[29:6] && f.sector == trace_line[5:1]) begin
      $display("TRACE @%0d fold mask %b", cycle, f.mask);
    end
    mask = f.mask;
    for (int k = 0; k < 2; k++) begin
      int idx;
      idx = line_index({f.page, f.sector, 1'(k)});
      if (mask[k] && idx >= 0 && !lost_q && enable && !mc_valid[idx]) begin
        mc_valid[idx]  = 1;
        mc_folded[idx] = 1;
        mc_stamp[idx]  = '0;
        mc_ptr[idx]    = '0;
      end
    end
  endtask

  task automatic push_fold(input page_t page, input logic [4:0] sector, input logic [1:0] mask);
    fold_req_t f;
    f.page   = page;
    f.sector = sector;
    f.mask   = mask;
    q_fold[qf_tail%4096] = f;
    qf_tail++;
  endtask

  task automatic wait_drain();
    longint t0;
    t0 = cycle;
    while (q_head != q_tail || answered != issued || !idle || log_valid || fwd_open_any() ||
           qc_head != qc_tail || claims_out != 0 || qf_head != qf_tail || fold_valid ||
           qs_head != qs_tail || scans_out != 0 || scan_valid) begin
      @(posedge clk);
      if (cycle - t0 > 600_000) begin
        $display("FAIL: drain timeout");
        $finish;
      end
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

  // Every pool line is looked up through the stored pointers; node indices
  // must lie below the counts given for the previous slot
  task automatic check_image(input int slot, input bit use_prev);
    int node;
    logic [127:0] sec;
    leaf_ent_t ent;
    bit m_valid;
    bit m_folded;
    stamp_t m_stamp;
    mptr_t m_ptr;
    int checked;
    int max_int;
    int max_leaf;
    checked  = 0;
    max_int  = 0;
    max_leaf = 0;
    for (int idx = 0; idx < POOL_LINES; idx++) begin
      line_t line;
      line     = pool_line(idx);
      m_valid  = use_prev ? mp_valid[idx] : mc_valid[idx];
      m_folded = use_prev ? mp_folded[idx] : mc_folded[idx];
      m_stamp  = use_prev ? mp_stamp[idx] : mc_stamp[idx];
      m_ptr    = use_prev ? mp_ptr[idx] : mc_ptr[idx];
      node     = 0;
      for (int level = 0; level < 3 && node >= 0; level++) begin
        int k;
        k = (level == 0) ? int'(line[29:22]) : (level == 1) ? int'(line[21:14]) : int'(line[13:6]);
        sec = read_sector(slot, 1'b1, node, k / 4);
        node = int'(sec[(k%4)*24+:24]);
        if (level < 2 && node > max_int) max_int = node;
        if (level == 2 && node > max_leaf) max_leaf = node;
        if (node == 0) node = -1;
      end
      if (node < 0) begin
        if (m_valid) fail($sformatf("line %h missing from the stored trie", line));
        continue;
      end
      sec = read_sector(slot, 1'b0, node, int'(line[5:1]));
      ent = line[0] ? sec[95:48] : sec[47:0];
      if (ent.valid != m_valid || (m_valid && (ent.stamp != m_stamp || ent.ptr != m_ptr ||
          ent.folded != m_folded)) || ent.rsvd != '0) begin
        fail($sformatf(
             "stored entry of %h is %h, model valid %0d folded %0d stamp %0d ptr %0d",
             line,
             ent,
             m_valid,
             m_folded,
             m_stamp,
             m_ptr
             ));
      end
      checked += m_valid;
    end
    if (use_prev && (max_int >= int'(prev_int_count) || max_leaf >= int'(prev_leaf_count))) begin
      fail($sformatf("node counts %0d/%0d do not cover nodes %0d/%0d", prev_int_count,
                     prev_leaf_count, max_int, max_leaf));
    end
    $display("  image of slot %0d: %0d valid lines match", slot, checked);
  endtask

  // Valid, folded and stamp of the stored previous trie. Pointers may
  // still be written back after the flushed level rises, so they are skipped.
  longint n_flush_checks = 0;
  bit     flushed_q = 0;
  bit     flush_check_pend = 0;
  slot_t  flushed_slot_q;

  task automatic check_flushed_image(input int slot);
    int node;
    int bad;
    logic [127:0] sec;
    leaf_ent_t ent;
    bad = 0;
    for (int idx = 0; idx < POOL_LINES; idx++) begin
      line_t line;
      line = pool_line(idx);
      node = 0;
      for (int level = 0; level < 3 && node >= 0; level++) begin
        int k;
        k = (level == 0) ? int'(line[29:22]) : (level == 1) ? int'(line[21:14]) : int'(line[13:6]);
        sec = read_sector(slot, 1'b1, node, k / 4);
        node = int'(sec[(k%4)*24+:24]);
        if (node == 0) node = -1;
      end
      if (node >= 0) begin
        sec = read_sector(slot, 1'b0, node, int'(line[5:1]));
        ent = line[0] ? sec[95:48] : sec[47:0];
      end else begin
        ent = '0;
      end
      if (ent.valid != mp_valid[idx] || (ent.valid && (ent.stamp != mp_stamp[idx] ||
          ent.folded != mp_folded[idx]))) begin
        if (bad < 4) fail($sformatf("flushed slot %0d holds %h for line %h", slot, ent, line));
        bad++;
      end
    end
    n_flush_checks++;
  endtask

  always @(posedge clk) begin
    if (rst_n && !start) begin
      if (prev_flushed && !prev_valid) fail("flushed level high without a walkable previous trie");
      if (flushed_q && !prev_flushed && prev_valid && prev_slot == flushed_slot_q)
        fail("flushed level fell without a swap");
      if (prev_flushed && !flushed_q) flush_check_pend = 1;
      if (!prev_flushed) flush_check_pend = 0;
      if (flush_check_pend && mp_exists && !lost_q && mp_gen == prev_gen) begin
        flush_check_pend = 0;
        check_flushed_image(int'(prev_slot));
      end
    end
    flushed_q = rst_n && !start && prev_flushed;
    flushed_slot_q = prev_slot;
  end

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
  int unsigned cur_slot_tb;
  int unsigned prev_slot_tb;
  int unsigned spare_slot_tb;
  line_t recent[8];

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
    starting <= 1'b1;
    start    <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    t0 = cycle;
    while (!start_done) begin
      @(posedge clk);
      if (cycle - t0 > 900_000) begin
        $display("FAIL: start timeout");
        $finish;
      end
    end
    model_reset();
    cur_slot_tb   = 0;
    spare_slot_tb = 1;
    prev_slot_tb  = 2;
  endtask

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

  // Claims on the lines just written race their forward lookups
  task automatic random_claims(input int count);
    for (int i = 0; i < count; i++) begin
      if (rnd(100) < 50) push_claim(recent[rnd(8)]);
      else push_claim({pool_page[rnd(RAND_PAGES/4)], 6'(rnd(64))});
    end
  endtask

  // Scans of the pages just written race their forward lookups and claims.
  // Some go to pages that were never written and have no leaf.
  task automatic random_scans(input int count);
    for (int i = 0; i < count; i++) begin
      if (rnd(100) < 45) push_scan(line_page(recent[rnd(8)]));
      else if (rnd(100) < 80) push_scan(pool_page[rnd(RAND_PAGES/4)]);
      else push_scan(EMPTY_PAGE + page_t'(rnd(16)));
    end
  endtask

  task automatic random_folds(input int count);
    for (int i = 0; i < count; i++) begin
      line_t line;
      line = (rnd(100) < 50) ? recent[rnd(8)] : {pool_page[rnd(RAND_PAGES)], 6'(rnd(64))};
      push_fold(line[29:6], line[5:1], 2'(1 + rnd(3)));
    end
  endtask

  task automatic wait_slot_ready();
    longint t0;
    t0 = cycle;
    while (!slot_ready) begin
      @(posedge clk);
      if (cycle - t0 > 600_000) begin
        $display("FAIL: slot ready timeout");
        $finish;
      end
    end
  endtask

  task automatic tb_swap();
    int unsigned old_prev;
    old_prev      = prev_slot_tb;
    prev_slot_tb  = cur_slot_tb;
    cur_slot_tb   = spare_slot_tb;
    spare_slot_tb = old_prev;
  endtask

  task automatic new_generation();
    wait_drain();
    wait_slot_ready();
    check_formatted(spare_slot_tb);
    tb_swap();
    next_interval(1'b1);
    wait_drain();
    check_roles();
  endtask

  task automatic check_roles();
    if (cur_slot != slot_t'(cur_slot_tb) || prev_slot != slot_t'(prev_slot_tb)) begin
      fail($sformatf("slots cur %0d prev %0d, expected %0d %0d", cur_slot, prev_slot, cur_slot_tb,
                     prev_slot_tb));
    end
    if (prev_valid != mp_exists) fail($sformatf("previous trie valid %0d, expected %0d", prev_valid,
                                                mp_exists));
    if (mp_exists && prev_gen != mp_gen) fail("previous generation differs");
  endtask

  task automatic close_window();
    @(posedge clk);
    fwd_done <= 1'b1;
    @(posedge clk);
    fwd_done <= 1'b0;
    fwd_window = 0;
  endtask

  // The stored previous trie matches the model once the synced level rises
  task automatic check_synced();
    longint t0;
    wait_drain();
    t0 = cycle;
    while (!prev_synced) begin
      @(posedge clk);
      if (cycle - t0 > 100_000) begin
        fail("previous slot never reported synced");
        break;
      end
    end
    check_roles();
    if (prev_synced && prev_valid && !prev_flushed) fail("previous slot synced but not flushed");
    if (prev_synced && mp_exists) check_image(prev_slot_tb, 1'b1);
  endtask

  task automatic wait_lost(input string what, input int slot);
    longint t0;
    longint base;
    t0 = cycle;
    while (!trie_lost) begin
      @(posedge clk);
      if (cycle - t0 > 50_000) begin
        fail($sformatf("no lost-trie report after %s", what));
        return;
      end
    end
    base = META_BYTE + longint'(slot) * SLOT_BEATS * 16;
    if (flip_addr >= 0 && longint'(lost_addr) != flip_addr) begin
      fail($sformatf("lost address %h, corrupted %h", lost_addr, flip_addr));
    end else if (slot >= 0 && (longint'(lost_addr) < base || longint'(lost_addr) >= base +
                 SLOT_BEATS * 16)) begin
      fail($sformatf("lost address %h is not in slot %0d", lost_addr, slot));
    end else begin
      $display("lost trie: %s reported at %h", what, lost_addr);
    end
  endtask

  // Under a lost trie operations are released, claims fail and folds drop;
  // the next generation mark recovers into the spare slot
  task automatic lost_then_recover();
    longint off0;
    off0 = n_rel_off;
    random_ops(20);
    if (REDO) begin
      random_claims(4);
      random_scans(2);
      random_folds(4);
    end
    wait_drain();
    if (n_rel_off - off0 < 20) fail("operations after the loss were not released");
    wait_slot_ready();
    check_formatted(spare_slot_tb);
    tb_swap();
    next_interval(1'b1);
    wait_drain();
    check_roles();
    if (prev_valid) fail("previous trie walkable after a recovery");
    off0 = n_rel_off;
    random_ops(40);
    if (REDO) begin
      random_folds(8);
      push_claim({pool_page[0], 6'h3});
    end
    wait_drain();
    if (n_rel_off != off0) fail("operations released after the recovery");
    $display("recovery: %0d operations logged since the loss", n_log);
  endtask

  // Occupancy probe for the rate phases
  bit     probe_on = 0;
  longint probe_cycles = 0;
  longint probe_sum [8];
  longint probe_x [8];
  longint probe_y [8];

  always @(posedge clk) begin
    if (probe_on && $test$plusargs("probe")) begin
      probe_cycles++;
      for (int i = 0; i < 32; i++) begin
        if (dut.u_walk.u_ctx.c_state_r[i] != 0) probe_sum[0]++;
        if (dut.u_walk.u_ctx.c_state_r[i] == 4) probe_sum[1]++;
        if (dut.u_walk.u_ctx.c_state_r[i] == 8) probe_sum[2]++;
        if (dut.u_walk.u_ctx.c_state_r[i] == 7) probe_sum[3]++;
        if (dut.u_walk.u_ctx.c_state_r[i] == 1) probe_sum[4]++;
        if (dut.u_walk.u_ctx.c_state_r[i] == 2) probe_sum[5]++;
      end
      probe_sum[6] += $countones(dut.u_cache.u_fill.fill_valid_r);
      probe_sum[7] += dut.u_walk.o_req_valid;
      for (int i = 0; i < 32; i++) begin
        if (dut.u_walk.u_ctx.c_state_r[i] == 9) probe_y[0]++;
        if (dut.u_walk.u_ctx.c_state_r[i] == 3) probe_y[1]++;
      end
      probe_y[2] += $countones(dut.u_cache.leaf_frame_dirty);
      probe_y[3] += !dut.u_cache.leaf_vic_ok;
      probe_y[4] += !dut.u_cache.int_vic_ok;
      probe_y[5] += (dut.u_cache.u_wb.cl_state_r != 0);
      probe_y[6] += $countones(dut.u_cache.int_frame_dirty);
      probe_y[7] += (dut.u_cache.u_fill.fill_valid_r == '1);
      if (dut.u_walk.u_pipe.x_valid_r) begin
        probe_x[dut.u_walk.u_pipe.x_status_r]++;
        if (dut.u_walk.u_pipe.x_stale_r) probe_x[4]++;
        if (dut.u_walk.u_pipe.x_retry_r) probe_x[5]++;
        if (dut.u_walk.u_pipe.o_park) probe_x[6]++;
        if (dut.u_walk.u_pipe.o_next) probe_x[7]++;
      end
    end
  end

  task automatic probe_report(input string name);
    if ($test$plusargs("probe")) begin
      $display("PROBE %s: busy %0.1f fill-wait %0.1f done %0.1f hold %0.1f ready %0.1f chain %0.1f fills %0.1f lookups %0.2f",
               name, real'(probe_sum[0]) / probe_cycles, real'(probe_sum[1]) / probe_cycles,
               real'(probe_sum[2]) / probe_cycles, real'(probe_sum[3]) / probe_cycles,
               real'(probe_sum[4]) / probe_cycles, real'(probe_sum[5]) / probe_cycles,
               real'(probe_sum[6]) / probe_cycles, real'(probe_sum[7]) / probe_cycles);
    end
    if ($test$plusargs("probe")) begin
      $display("PROBE %s steps: hit %0d miss %0d wait %0d busy %0d stale %0d retry %0d park %0d next %0d",
               name, probe_x[0], probe_x[1], probe_x[2], probe_x[3], probe_x[4], probe_x[5], probe_x[6],
               probe_x[7]);
    end
    if ($test$plusargs("probe")) begin
      $display("PROBE %s: busy-wait %0.1f run %0.1f dirty leaves %0.1f no leaf victim %0.2f no int victim %0.2f cleaner %0.2f dirty int %0.1f fills full %0.2f",
               name, real'(probe_y[0]) / probe_cycles, real'(probe_y[1]) / probe_cycles,
               real'(probe_y[2]) / probe_cycles, real'(probe_y[3]) / probe_cycles,
               real'(probe_y[4]) / probe_cycles, real'(probe_y[5]) / probe_cycles,
               real'(probe_y[6]) / probe_cycles, real'(probe_y[7]) / probe_cycles);
    end
    for (int i = 0; i < 8; i++) begin
      probe_sum[i] = 0;
      probe_x[i]   = 0;
      probe_y[i]   = 0;
    end
    probe_cycles = 0;
  endtask

  longint t_rate;
  longint ar0;
  longint w0;

  // ---------------------------------------------------------------------------
  // Fold flood against a first-write stream
  // ---------------------------------------------------------------------------
  // Every sector of FLOOD_PAGES pages is folded, as by a full capture, while
  // first writes go to new pages and, one in eight, to a flooded page.
  localparam int unsigned COLD_PAGES = 8;
  localparam int unsigned SCAN_PAGE0 = 16;
  localparam int unsigned ORDER_LINE = 21;
  localparam int unsigned RESET_LINE = 40;
  localparam int unsigned ORDER_LATENCY = 300;
  localparam int unsigned FLOOD_PAGES = 96;
  localparam int unsigned FLOOD_OPS = 256;
  localparam longint FOLD_WAIT_LIMIT = 1000;

  bit     flood_on = 0;
  longint fold_wait = 0;
  longint fold_wait_max = 0;
  longint flood_folds_at_last = 0;

  always @(posedge clk) begin
    if (flood_on && fold_valid && !fold_ready) fold_wait++;
    else fold_wait = 0;
    if (fold_wait > fold_wait_max) fold_wait_max = fold_wait;
  end

  task automatic flood_stream(input bit with_flood, output real per_op);
    longint folds0;
    do_start();
    repeat (20) @(posedge clk);
    folds0 = n_fold;
    if (with_flood) begin
      for (int p = 0; p < FLOOD_PAGES; p++) begin
        for (int k = 0; k < 32; k++) push_fold(STREAM_BASE + page_t'(p), 5'(k), 2'b11);
      end
    end
    flood_on   = with_flood;
    first_take = -1;
    for (int i = 0; i < FLOOD_OPS; i++) begin
      if (i % 8 == 7) push_op(DEC_WRITE, {STREAM_BASE + page_t'(i / 8), 6'(i % 64)}, epoch);
      else push_op(DEC_WRITE, {STREAM2_BASE + page_t'(i % 64), 6'((i % 64 + (i / 64) * 16) % 64)}, epoch);
    end
    while (q_head != q_tail || answered != issued) @(posedge clk);
    flood_folds_at_last = n_fold - folds0;
    per_op = rate(first_take, last_answer, FLOOD_OPS);
    wait_drain();
    flood_on = 0;
    if (with_flood && n_fold - folds0 != FLOOD_PAGES * 32) begin
      fail($sformatf("%0d of %0d flood folds taken", n_fold - folds0, FLOOD_PAGES * 32));
    end
  endtask

  function automatic real rate(input longint t0, input longint t1, input int n);
    return real'(t1 - t0 + 1) / n;
  endfunction

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    rst_n               = 1'b0;
    start               = 1'b0;
    enable              = 1'b1;
    abort               = 1'b0;
    fwd_done            = 1'b0;
    prev_drop           = 1'b0;
    scrub_tick          = 1'b0;
    pclaim_line         = '0;
    pclaim_tag          = '0;
    scan_req            = '0;
    fold_req            = '0;
    cfg                 = '0;
    cfg.meta_base       = page_t'(META_PAGE);
    cfg.meta_slot_pages = 24'(SLOT_PAGES);
    cfg.meta_int_nodes  = 24'(INT_NODES);
    for (int i = 0; i < MAX_ENT; i++) begin
      os_busy[i]     = 0;
      os_fwd_wait[i] = 0;
    end
    for (int i = 0; i < TAGS; i++) tag_busy[i] = 0;
    for (int i = 0; i < 8192; i++) begin
      mptr_taken[i] = 0;
      mptr_used[i]  = 0;
    end

    // Pages spread over a few root, level-1 and level-2 entries
    for (int p = 0; p < STREAM_PAGES; p++) pool_page[STREAM_IDX+p] = STREAM_BASE + page_t'(p);
    for (int p = 0; p < STREAM2_PAGES; p++) pool_page[STREAM2_IDX+p] = STREAM2_BASE + page_t'(p);
    pool_page[HIT_IDX] = HIT_PAGE;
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
    for (int i = 0; i < 8; i++) recent[i] = {pool_page[0], 6'(i)};
    model_reset();
    epoch.gin   = 32'd100;
    epoch.stamp = 7'd0;
    epoch.gen   = 16'd7;

    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    // Start formats all three slots
    do_start();
    for (int s = 0; s < 3; s++) check_formatted(s);
    $display("start: three slots formatted, %0d format beats", fmt_beats);

    // Random streams over intervals and generations, with folds, claims
    // racing forwards and a window with an exhausted allocator
    if (!$value$plusargs("intervals=%d", n_intervals)) n_intervals = 24;
    for (int interval = 0; interval < n_intervals; interval++) begin
      bit new_gen;
      random_ops(40 + rnd(60));
      if (REDO) random_folds(rnd(24));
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
        // Claims held while the abort is high are refused, operations go on
        @(posedge clk);
        abort <= 1'b1;
        random_ops(30);
        if (REDO) random_claims(12);
        if (REDO) random_scans(2);
        wait_drain();
        abort <= 1'b0;
        @(posedge clk);
      end
      if (REDO && new_gen) begin
        wait_drain();
        check_roles();
        alloc_pct = 10 + rnd(90);
        alloc_dry = (interval == 14);
        if (alloc_dry) exhaust_seen = 1;
        for (int k = 0; k < 6; k++) begin
          random_ops(8);
          random_claims(6);
          random_scans(1);
          random_folds(2);
        end
        wait_drain();
        if (alloc_dry) $display("window with an exhausted allocator: %0d claims failed",
                                n_claim_fail);
        alloc_dry = 0;
      end
      if (REDO && interval % 5 == 1) begin
        wait_drain();
        close_window();
        check_synced();
      end
      if (interval % 3 == 2) begin
        repeat (rnd(50)) @(posedge clk);
        scrub_tick <= 1'b1;
        @(posedge clk);
        scrub_tick <= 1'b0;
      end
      ready_pct     = 40 + rnd(61);
      log_ready_pct = 50 + rnd(51);
      bg_hold_pct   = (interval % 3 == 1) ? 50 : 0;
    end
    log_ready_pct = 100;
    bg_hold_pct   = 0;
    wait_drain();
    check_skips();
    $display(
        "random: %0d ops, %0d logged before, %0d logged, %0d forwarded, %0d not forwarded, %0d folds",
        issued, n_logged_before, n_log, n_fwd, n_nofwd, n_fold);
    $display("random: claims %0d allocated, %0d skipped, %0d failed, %0d refused", n_claim_alloc,
             n_claim_skip, n_claim_fail, n_claim_refused);
    $display("random: %0d scans, %0d answers, %0d lines offered, %0d failed, %0d without a leaf",
             n_scan, n_scan_answers, n_scan_lines, n_scan_fail, n_scan_empty);
    if (REDO && (n_fwd == 0 || n_claim_alloc == 0 || n_claim_skip == 0 || n_fold == 0 ||
                 n_claim_refused == 0 || n_scan_lines == 0 || n_scan_empty == 0))
      fail("random phase did not reach forwards, claims, refused claims, folds and scans");

    // The previous trie is written back after the window closes, and dropped
    // without write-back after that
    if (REDO) begin
      close_window();
      check_synced();
      @(posedge clk);
      prev_drop <= 1'b1;
      @(posedge clk);
      prev_drop <= 1'b0;
      new_generation();
      check_synced();
    end

    // -------------------------------------------------------------------------
    // Formatter burst held back by the hold
    // -------------------------------------------------------------------------
    // A formatter AW is raised as the hold falls for one cycle, so the port
    // does not select it, and the hold then stays high, as it does while the
    // L2 waits with its AW up. First writes to new pages need leaf frames
    // that only write-backs can free, and they must all be answered.
    begin
      longint t0;
      bit     caught;
      new_generation();
      bg_hold_pct = 50;
      bg_run_max  = 2;
      caught      = 0;
      t0          = cycle;
      while (!caught && cycle - t0 < 200_000) begin
        @(posedge clk);
        if (dut.u_fmt.o_aw_valid && !aw_sel && bg_hold) begin
          bg_hold_force = 1;
          caught        = 1;
        end
      end
      bg_hold_pct = 0;
      bg_run_max  = 64;
      if (!caught) begin
        fail("formatter AW never raised against the hold");
      end else begin
        for (int i = 0; i < STREAM_PAGES; i++) push_op(DEC_WRITE, {STREAM_BASE + page_t'(i), 6'(i % 64)}, epoch);
        t0 = cycle;
        while ((q_head != q_tail || answered != issued) && cycle - t0 < 100_000) @(posedge clk);
        if (answered != issued) begin
          fail($sformatf("%0d of %0d operations answered under the hold with a formatter AW raised",
                         answered, issued));
        end
        $display("formatter AW held back: %0d first writes answered in %0d cycles under the hold",
                 STREAM_PAGES, cycle - t0);
      end
      bg_hold_force = 0;
      wait_drain();
    end

    // -------------------------------------------------------------------------
    // Formatter under a hold that never falls
    // -------------------------------------------------------------------------
    // A slot is formatted while the hold stays high, so the port stand-in
    // selects no background AW, and first writes to new pages keep fills and
    // write-backs going. Every formatter burst must go within FMT_WAIT_MAX
    // cycles of the last as write-path traffic, and formatting must take at
    // most two of every FMT_AGE write beats.
    begin
      longint t0;
      longint aws0;
      longint beats0;
      int     saved_ready;
      saved_ready = ready_pct;
      ready_pct   = 100;
      new_generation();
      bg_hold_force = 1;
      boundary_wait = 1'b1;
      t0 = cycle;
      while (fmt_last_aw < t0 && cycle - t0 < 10_000) @(posedge clk);
      if (fmt_last_aw < t0) fail("no formatter AW after a new generation");
      t0          = cycle;
      aws0        = fmt_aws;
      beats0      = fmt_beats;
      fmt_gap_max = 0;
      for (int i = 0; i < STREAM_PAGES; i++) push_op(DEC_WRITE, {STREAM_BASE + page_t'(i), 6'((i + 17) % 64)}, epoch);
      while (cycle - t0 < FMT_HOLD_RUN && !slot_ready) @(posedge clk);
      $display("formatter under the hold: %0d bursts in %0d cycles, longest gap %0d cycles, %0d format beats",
               fmt_aws - aws0, cycle - t0, fmt_gap_max, fmt_beats - beats0);
      if (fmt_gap_max > FMT_WAIT_MAX)
        fail($sformatf("formatter burst waited %0d cycles under the hold", fmt_gap_max));
      if ((fmt_beats - beats0) * FMT_AGE > 2 * (cycle - t0) + 2 * FMT_AGE)
        fail($sformatf("formatter took %0d write beats in %0d cycles under the hold",
                       fmt_beats - beats0, cycle - t0));
      if ((fmt_aws - aws0) * FMT_WAIT_MAX < cycle - t0)
        fail($sformatf("%0d formatter bursts in %0d cycles under the hold", fmt_aws - aws0, cycle - t0));
      bg_hold_force = 0;
      boundary_wait = 1'b0;
      ready_pct     = saved_ready;
      wait_drain();
      if (answered != issued) fail("first writes under the hold not answered");
    end

    // -------------------------------------------------------------------------
    // Rates at a fixed DRAM latency of 40
    // -------------------------------------------------------------------------
    do_start();
    lat_min   = 40;
    lat_span  = 1;
    ready_pct = 100;
    alloc_pct = 100;
    repeat (20) @(posedge clk);

    first_take = -1;
    ar0        = ar_beats;
    w0         = w_beats;
    for (int i = 0; i < STREAM_PAGES; i++) push_op(DEC_WRITE, {STREAM_BASE + page_t'(i), 6'(i % 64)}, epoch);
    wait_drain();
    $display("RATE first writes, new page, no previous trie: %0.2f cycles per op, %0.2f read and %0.2f write beats per op",
             rate(first_take, last_answer, STREAM_PAGES), real'(ar_beats - ar0) / STREAM_PAGES,
             real'(w_beats - w0) / STREAM_PAGES);
    if (rate(first_take, last_answer, STREAM_PAGES) > 12.0)
      fail("new-page first-write stream slower than 12 cycles per op");
    for (int i = 0; i < STREAM_PAGES; i++) push_op(DEC_WRITE, {STREAM_BASE + page_t'(i), 6'((i + 32) % 64)}, epoch);
    wait_drain();

    push_op(DEC_WRITE, {HIT_PAGE, 6'(0)}, epoch);
    wait_drain();
    first_take = -1;
    for (int i = 1; i < 64; i++) push_op(DEC_WRITE, {HIT_PAGE, 6'(i)}, epoch);
    wait_drain();
    $display("RATE leaf-hit first writes: %0.2f cycles per op", rate(first_take, last_answer, 63));
    if (rate(first_take, last_answer, 63) > 4.0) fail("leaf-hit stream slower than 4 cycles per op");
    first_take = -1;
    for (int i = 0; i < 64; i++) push_op(DEC_WRITE, {HIT_PAGE, 6'(i)}, epoch);
    wait_drain();
    $display("RATE leaf-hit logged-before: %0.2f cycles per op", rate(first_take, last_answer, 64));
    if (rate(first_take, last_answer, 64) > 4.0) fail("logged-before stream slower than 4 cycles per op");

    new_generation();
    if (REDO) begin
      claim_first = -1;
      for (int i = 0; i < 64; i++) push_claim({HIT_PAGE, 6'(i)});
      wait_drain();
      $display("RATE claims, 8 in flight, resident leaf: %0.2f cycles per answer (%0d allocated)",
               rate(claim_first, claim_last, 64), n_claim_alloc);
      if (rate(claim_first, claim_last, 64) > 6.0) fail("resident claims slower than 6 cycles per answer");

      first_take = -1;
      probe_on   = 1;
      for (int i = 0; i < STREAM_PAGES; i++) push_op(DEC_WRITE, {STREAM_BASE + page_t'(i), 6'(i % 64)}, epoch);
      wait_drain();
      probe_on = 0;
      probe_report("window");
      $display("RATE first writes, new page, window open: %0.2f cycles per op, last forward at %0.2f cycles per op",
               rate(first_take, last_answer, STREAM_PAGES), rate(first_take, last_fwd, STREAM_PAGES));
      // +no_window_budget reports this figure without checking it, so that
      // the mutant rows of the walker can be decided while it is missed
      if ($test$plusargs("no_window_budget")) $display("window budget of 8 cycles per op not checked");
      else if (rate(first_take, last_answer, STREAM_PAGES) > 8.0)
        fail("first writes in the window slower than 8 cycles per op");

      claim_first = -1;
      for (int i = 0; i < STREAM_PAGES; i++) push_claim({STREAM_BASE + page_t'(i), 6'((i + 32) % 64)});
      wait_drain();
      $display("RATE claims, 8 in flight, new page per claim: %0.2f cycles per answer",
               rate(claim_first, claim_last, STREAM_PAGES));
      close_window();
    end
    first_take = -1;
    for (int i = 0; i < STREAM2_PAGES; i++) push_op(DEC_WRITE, {STREAM2_BASE + page_t'(i), 6'(i % 64)}, epoch);
    wait_drain();
    $display("RATE first writes, new page, window closed: %0.2f cycles per op",
             rate(first_take, last_answer, STREAM2_PAGES));
    if (REDO) check_synced();
    check_skips();

    // The flooded trie is compared with the model once it is the previous one
    if (REDO) begin
      real base_rate;
      real flood_rate;
      flood_stream(1'b0, base_rate);
      flood_stream(1'b1, flood_rate);
      $display("RATE first writes against a fold flood: %0.2f cycles per op, %0.2f without, %0d of %0d folds taken by the last answer, longest fold wait %0d cycles",
               flood_rate, base_rate, flood_folds_at_last, FLOOD_PAGES * 32, fold_wait_max);
      if (flood_rate > base_rate + 1.0) fail("fold flood slows first writes by more than 1 cycle per op");
      if (flood_folds_at_last >= FLOOD_PAGES * 32) fail("fold flood over before the first writes");
      if (fold_wait_max > FOLD_WAIT_LIMIT) fail("folds starved by the first-write stream");
      new_generation();
      check_synced();
      close_window();
    end

    // -------------------------------------------------------------------------
    // Claims behind an older forward lookup, and claims on cold leaves
    // -------------------------------------------------------------------------
    // Every line of the cold pages and line A of the order page are entered,
    // the trie becomes the previous one, and its frames are dropped after the
    // flush, so that every leaf and interior node is read from DRAM again.
    if (REDO) begin
      line_t order_line;
      longint answers0;
      longint refused0;
      longint taken0;
      mptr_t ptr_a;
      longint log_cycle;
      order_line = {STREAM2_BASE + page_t'(COLD_PAGES), 6'(ORDER_LINE)};
      for (int p = 0; p < COLD_PAGES; p++) begin
        for (int l = 0; l < 64; l++) push_op(DEC_WRITE, {STREAM2_BASE + page_t'(p), 6'(l)}, epoch);
      end
      for (int p = SCAN_PAGE0; p < SCAN_PAGE0 + COLD_PAGES; p++) begin
        for (int l = 0; l < 64; l++) push_op(DEC_WRITE, {STREAM2_BASE + page_t'(p), 6'(l)}, epoch);
      end
      push_op(DEC_WRITE, order_line, epoch);
      push_op(DEC_WRITE, {line_page(order_line), 6'(RESET_LINE)}, epoch);
      push_op(DEC_WRITE, {line_page(order_line), 6'(RESET_LINE + 1)}, epoch);
      new_generation();
      check_synced();
      @(posedge clk);
      prev_drop <= 1'b1;
      @(posedge clk);
      prev_drop <= 1'b0;

      // The log queue is filled and held, so that the first write to A is not
      // decided and its lookup stops at the leaf once its slow interior fill
      // has landed. The claim on A arrives during that fill and must wait for
      // the lookup, which then takes the pointer.
      log_ready_pct = 0;
      for (int l = 0; l < 5; l++) push_op(DEC_WRITE, {HIT_PAGE, 6'(l)}, epoch);
      repeat (200) @(posedge clk);
      watch_line = order_line;
      watch_fwd_seen = 0;
      answers0 = n_claim_answers;
      lat_min  = ORDER_LATENCY;
      push_op(DEC_WRITE, order_line, epoch);
      repeat (30) @(posedge clk);
      lat_min = 40;
      push_claim(order_line);
      repeat (ORDER_LATENCY * 3) @(posedge clk);
      if (n_claim_answers != answers0) fail("claim answered ahead of an older lookup of its line");
      log_cycle = cycle;
      log_ready_pct = 100;
      wait_drain();
      if (n_claim_answers != answers0 + 1 || watch_claim_rsp < 0) begin
        fail("claim behind an older lookup was not answered");
      end else begin
        if (watch_claim_rsp != int'(CLAIM_SKIP)) fail("claim took the pointer ahead of an older lookup");
        if (watch_claim_cycle <= log_cycle) fail("claim answered before the older lookup was decided");
      end
      if (!watch_fwd_seen || !watch_fwd_made) fail("older lookup did not forward its line");
      $display("order: claim on %h answered %0d cycles after the release of its lookup, code %0d",
               order_line, watch_claim_cycle - log_cycle, watch_claim_rsp);
      watch_line = '1;

      // Head reset with two forward lookups in the walker. A has taken its
      // pointer and waits for the handshake of its log request, B waits for
      // the decision of its write behind the full log queue. Neither may
      // forward, and B's line must still be free for a claim.
      reset_line_a = {line_page(order_line), 6'(RESET_LINE)};
      reset_line_b = {line_page(order_line), 6'(RESET_LINE + 1)};
      reset_a_seen = 0;
      reset_b_seen = 0;
      refused0 = n_fwd_refused;
      log_ready_pct = 0;
      taken0 = n_taken;
      for (int l = 0; l < 3; l++) push_op(DEC_WRITE, {line_page(order_line), 6'(RESET_LINE + 8 + l)}, epoch);
      push_op(DEC_WRITE, reset_line_a, epoch);
      repeat (300) @(posedge clk);
      push_op(DEC_WRITE, reset_line_b, epoch);
      repeat (100) @(posedge clk);
      if (n_taken != taken0 + 1) begin
        fail($sformatf("head reset case: %0d pointers taken before the reset, 1 expected", n_taken - taken0));
      end
      ptr_a = last_taken;
      @(posedge clk);
      abort <= 1'b1;
      @(posedge clk);
      abort <= 1'b0;
      repeat (50) @(posedge clk);
      log_ready_pct = 100;
      wait_drain();
      if (!reset_a_seen || !reset_b_seen || n_fwd_refused < refused0 + 2) begin
        fail("head reset case: forward answers of A and B missing or not refused");
      end
      if (n_taken != taken0 + 1) fail("head reset case: pointer taken after the reset");
      // The refused pointer of A stays in its entry and is never given out
      mp_ptr[line_index(reset_line_a)] = ptr_a;
      mptr_used[ptr_a%8192] = 1;
      n_reported++;
      push_claim(reset_line_a);
      push_claim(reset_line_b);
      wait_drain();
      if (mp_ptr[line_index(reset_line_b)] == '0) fail("head reset case: B not allocated after the reset");
      $display("head reset: forwards of A and B refused, A keeps pointer %0d, B claimed afterwards",
               ptr_a);
      reset_line_a = '1;
      reset_line_b = '1;

      claim_first = -1;
      for (int p = 0; p < COLD_PAGES; p++) begin
        for (int l = 0; l < 64; l++) push_claim({STREAM2_BASE + page_t'(p), 6'(l)});
      end
      wait_drain();
      $display("RATE claims, 8 in flight, leaf not resident, every line of the page: %0.2f cycles per answer",
               rate(claim_first, claim_last, COLD_PAGES * 64));
      if (rate(claim_first, claim_last, COLD_PAGES * 64) > 4.0)
        fail("claims on leaves that are not resident slower than 4 cycles per answer");

      // Scans of full leaves that are not resident, then claims of every
      // line they offered, as in a copy
      begin
        longint lines0;
        longint scans0;
        lines0     = n_scan_lines;
        scans0     = n_scan;
        scan_first = -1;
        for (int p = SCAN_PAGE0; p < SCAN_PAGE0 + COLD_PAGES; p++) push_scan(STREAM2_BASE + page_t'(p));
        wait_drain();
        $display("RATE scans, 2 in flight, leaf not resident, every line valid: %0.1f cycles per scan",
                 rate(scan_first, scan_last, COLD_PAGES));
        if (n_scan - scans0 != COLD_PAGES || n_scan_lines - lines0 != COLD_PAGES * 64) begin
          fail($sformatf("%0d scans offered %0d lines, want %0d and %0d", n_scan - scans0,
                         n_scan_lines - lines0, COLD_PAGES, COLD_PAGES * 64));
        end
        claim_first = -1;
        for (int p = SCAN_PAGE0; p < SCAN_PAGE0 + COLD_PAGES; p++) begin
          for (int l = 0; l < 64; l++) push_claim({STREAM2_BASE + page_t'(p), 6'(l)});
        end
        wait_drain();
        $display("RATE claims, 8 in flight, leaves left by the scans: %0.2f cycles per answer",
                 rate(claim_first, claim_last, COLD_PAGES * 64));
      end
      close_window();
    end
    lat_min  = 10;
    lat_span = 50;

    // -------------------------------------------------------------------------
    // Lost trie in the current slot: a bit flip on a fill
    // -------------------------------------------------------------------------
    new_generation();
    if (REDO) close_window();
    random_ops(40);
    wait_drain();
    for (int i = 0; i < STREAM2_PAGES; i++) push_op(DEC_WRITE, {STREAM2_BASE + page_t'(i), 6'(i % 64)}, epoch);
    wait_drain();
    flip_arm = 1;
    random_ops(20);
    wait_lost("a corrupted fill of the current trie", cur_slot_tb);
    lost_then_recover();

    // Two generations later both the lost slot and the old previous slot have
    // been formatted before reuse
    random_ops(30);
    new_generation();
    random_ops(30);
    if (REDO) random_claims(8);
    new_generation();

    // Lost trie in the previous slot: a claim fill with a bad CRC
    if (REDO) begin
      for (int i = 0; i < STREAM2_PAGES; i++) push_op(DEC_WRITE, {STREAM2_BASE + page_t'(i), 6'(i % 64)}, epoch);
      wait_drain();
      flip_arm = 1;
      for (int i = 0; i < RAND_PAGES; i++) push_claim({pool_page[i], 6'(i % 64)});
      wait_lost("a corrupted fill of the previous trie", prev_slot_tb);
      wait_drain();
      lost_then_recover();
      random_ops(30);
      new_generation();
    end

    // Lost trie: two flipped bits in a node cache word
    if (REDO) close_window();
    push_op(DEC_WRITE, {HIT_PAGE, 6'(0)}, epoch);
    wait_drain();
    begin
      int frame;
      frame = -1;
      for (int f = 0; f < 32; f++) begin
        if (dut.u_cache.u_leaf.tag_valid_r[f] && dut.u_cache.u_leaf.tag_key_r[f] == HIT_PAGE &&
            dut.u_cache.u_leaf.tag_slot_r[f] == slot_t'(cur_slot_tb)) begin
          frame = f;
        end
      end
      if (frame < 0) begin
        fail("resident leaf not found for the ECC test");
      end else begin
        dut.u_cache.u_leaf.u_ram.flip_bit(10'(frame * 32), 8'd3);
        dut.u_cache.u_leaf.u_ram.flip_bit(10'(frame * 32), 8'd70);
        flip_addr = -1;
        push_op(DEC_WRITE, {HIT_PAGE, 6'(1)}, epoch);
        wait_lost("an uncorrectable node cache error", cur_slot_tb);
        if ((longint'(lost_addr) - META_BYTE - longint'(cur_slot_tb) * SLOT_BEATS * 16 -
             INT_NODES * 1024) % 512 != 0) begin
          fail($sformatf("lost address %h is not sector 0 of a leaf", lost_addr));
        end
      end
      wait_drain();
      if (!ecc_seen) fail("uncorrectable node cache error not reported on o_ecc_uncorr");
    end
    lost_then_recover();

    // Lost trie: an error response on a fill
    new_generation();
    if (REDO) close_window();
    rerr_arm  = 1;
    flip_addr = -1;
    random_ops(10);
    wait_lost("a fill error response", -1);
    if (longint'(lost_addr) != flip_addr) fail("lost address differs from the failed fill");
    lost_then_recover();
    new_generation();
    random_ops(30);
    wait_drain();
    check_skips();

    if (REDO && n_taken != n_reported) begin
      fail($sformatf("%0d pointers taken, %0d given out", n_taken, n_reported));
    end
    if (!REDO && (n_taken != 0 || n_fwd + n_nofwd != 0)) fail("redo traffic in the undo-only build");
    if (REDO && n_fwd_refused < 2) fail($sformatf("%0d refused forwards checked", n_fwd_refused));
    $display("forwards refused at a head reset: %0d", n_fwd_refused);
    // The dry allocator runs in interval 14 only
    if (REDO && (n_flush_checks == 0 || (n_intervals > 14 && n_fwd_exh == 0))) begin
      fail($sformatf("%0d flushed images and %0d exhausted forwards checked", n_flush_checks,
                     n_fwd_exh));
    end
    $display("flushed images checked: %0d, exhausted forwards: %0d", n_flush_checks, n_fwd_exh);
    if (n_recover < (REDO ? 4 : 3)) fail($sformatf("only %0d recoveries seen", n_recover));

    repeat (20) @(posedge clk);
    if (errors == 0) $display("PASS tb_trie (REDO_EN=%0d), %0d operations", REDO, issued);
    else $display("FAIL tb_trie: %0d errors", errors);
    $finish;
  end

endmodule
