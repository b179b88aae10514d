// =============================================================================
// fj_icpt_wbuf.sv : interceptor write data buffer and DRAM W stream
// =============================================================================

module fj_icpt_wbuf
  import fj_cpr_pkg::*;
  import fj_icpt_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // New write entry
    input logic                     i_aw_fire,
    input logic      [WR_IDX_W-1:0] i_aw_idx,
    input beat_idx_t                i_aw_start,
    input logic      [         7:0] i_aw_len,
    input logic                     i_aw_wrap,
    input logic                     i_aw_legal,

    // L2 write data
    input  logic  i_wvalid,
    output logic  o_wready,
    input  beat_t i_wdata,
    input  strb_t i_wstrb,
    input  logic  i_wlast,

    // Entry data state
    output logic [WR_ENTRIES-1:0] o_full,
    output logic                  o_drain_valid,
    output logic [  WR_IDX_W-1:0] o_drain_idx,

    // DRAM AW newly presented, in DRAM AW order
    input logic                i_pick_valid,
    input logic [WR_IDX_W-1:0] i_pick_idx,

    // DRAM W
    output logic                  o_dram_w_valid,
    input  logic                  i_dram_w_ready,
    output mem_w_t                o_dram_w,
    output logic                  o_uncorr_valid,
    output logic   [WR_IDX_W-1:0] o_uncorr_idx,

    // RAM status
    output logic o_init_done,
    input  logic i_scrub_tick,
    output logic o_ecc_corr,
    output logic o_ecc_uncorr
);

  localparam int unsigned ADDR_W = WR_IDX_W + BEAT_W;
  localparam int unsigned WORD_W = DATA_W + STRB_W;
  localparam int unsigned DEPTH = WR_ENTRIES * LINE_BEATS;
  localparam int unsigned COUNT_W = $clog2(WR_ENTRIES + 1);
  localparam int unsigned RCVD_W = $clog2(LINE_BEATS + 1);

  typedef logic [ADDR_W-1:0] buf_addr_t;
  typedef logic [WR_IDX_W-1:0] wr_idx_t;

  // ---------------------------------------------------------------------------
  // Entry geometry
  // ---------------------------------------------------------------------------
  beat_idx_t                  start_r [WR_ENTRIES];
  logic      [           7:0] len_r   [WR_ENTRIES];
  logic      [WR_ENTRIES-1:0] wrap_r;
  logic      [WR_ENTRIES-1:0] legal_r;
  logic      [    RCVD_W-1:0] rcvd_r  [WR_ENTRIES];

  always_ff @(posedge i_clk) begin
    if (i_aw_fire) begin
      start_r[i_aw_idx] <= i_aw_start;
      len_r[i_aw_idx]   <= i_aw_len;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wrap_r  <= '0;
      legal_r <= '0;
    end else if (i_aw_fire) begin
      wrap_r[i_aw_idx]  <= i_aw_wrap;
      legal_r[i_aw_idx] <= i_aw_legal;
    end
  end

  // ---------------------------------------------------------------------------
  // L2 W intake
  // ---------------------------------------------------------------------------
  // W beats belong to entries in AW order. A beat in the AW cycle itself is
  // taken for the new entry when no older entry still expects data.
  logic                    in_queue_valid;
  logic                    in_queue_ready;
  wr_idx_t                 in_queue_idx;
  logic      [COUNT_W-1:0] in_queue_count;
  logic                    in_push;
  logic                    in_pop;
  logic      [        7:0] in_beat_r;
  logic                    in_valid;
  wr_idx_t                 in_idx;
  logic      [        7:0] in_beat;
  logic      [        7:0] in_len;
  beat_idx_t               in_start;
  logic                    in_wrap;
  logic                    in_legal;
  logic                    in_last;
  logic                    w_fire;
  logic                    buf_we;
  buf_addr_t               buf_waddr;

  assign in_valid = in_queue_valid || i_aw_fire;
  assign in_idx = in_queue_valid ? in_queue_idx : i_aw_idx;
  assign in_beat = in_queue_valid ? in_beat_r : '0;
  assign in_len = in_queue_valid ? len_r[in_idx] : i_aw_len;
  assign in_start = in_queue_valid ? start_r[in_idx] : i_aw_start;
  assign in_wrap = in_queue_valid ? wrap_r[in_idx] : i_aw_wrap;
  assign in_legal = in_queue_valid ? legal_r[in_idx] : i_aw_legal;
  assign in_last = (in_beat == in_len);

  assign o_wready = o_init_done && in_valid;
  assign w_fire = i_wvalid && o_wready;
  assign in_push = i_aw_fire && !(!in_queue_valid && w_fire && in_last);
  assign in_pop = in_queue_valid && w_fire && in_last;

  assign buf_we = w_fire && in_legal;
  assign buf_waddr = {in_idx, beat_pos(in_start, in_beat[BEAT_W-1:0], in_len[BEAT_W-1:0], in_wrap)};

  fj_fifo #(
      .WIDTH(WR_IDX_W),
      .DEPTH(WR_ENTRIES)
  ) u_in_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(in_push),
      .o_ready(in_queue_ready),
      .i_data (i_aw_idx),
      .o_valid(in_queue_valid),
      .i_ready(in_pop),
      .o_data (in_queue_idx),
      .o_count(in_queue_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_beat_r <= '0;
    end else if (w_fire) begin
      in_beat_r <= in_last ? '0 : in_beat + 1'b1;
    end
  end

  // Beats received per entry
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int e = 0; e < WR_ENTRIES; e++) rcvd_r[e] <= '0;
    end else begin
      for (int e = 0; e < WR_ENTRIES; e++) begin
        if (i_aw_fire && i_aw_idx == wr_idx_t'(e)) begin
          rcvd_r[e] <= (buf_we && !in_queue_valid) ? RCVD_W'(1) : '0;
        end else if (buf_we && in_idx == wr_idx_t'(e)) begin
          rcvd_r[e] <= rcvd_r[e] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int e = 0; e < WR_ENTRIES; e++) begin
      o_full[e] = (rcvd_r[e] == RCVD_W'(len_r[e][BEAT_W-1:0]) + 1'b1);
    end
  end

  assign o_drain_valid = w_fire && in_last && !in_legal;
  assign o_drain_idx   = in_idx;

  // ---------------------------------------------------------------------------
  // Data RAM
  // ---------------------------------------------------------------------------
  logic                   buf_re;
  buf_addr_t              buf_raddr;
  logic      [WORD_W-1:0] buf_rdata;
  logic      [WORD_W-1:0] buf_rdata_raw;
  logic                   buf_single;
  logic                   buf_double;
  logic                   scrub_corr;
  logic                   scrub_uncorr;

  fj_ram_1r1w #(
      .DATA_W(WORD_W),
      .DEPTH (DEPTH)
  ) u_ram (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_wr_en       (buf_we),
      .i_wr_addr     (buf_waddr),
      .i_wdata       ({i_wstrb, i_wdata}),
      .i_rd_en       (buf_re),
      .i_rd_addr     (buf_raddr),
      .o_rdata       (buf_rdata),
      .o_rdata_raw   (buf_rdata_raw),
      .o_rd_single   (buf_single),
      .o_rd_double   (buf_double),
      .o_init_done   (o_init_done),
      .i_scrub_tick  (i_scrub_tick),
      .o_scrub_corr  (scrub_corr),
      .o_scrub_uncorr(scrub_uncorr)
  );

  // ---------------------------------------------------------------------------
  // DRAM W order queue
  // ---------------------------------------------------------------------------
  wr_idx_t                 out_queue_r    [WR_ENTRIES];
  wr_idx_t                 out_head_r;
  wr_idx_t                 out_tail_r;
  logic      [COUNT_W-1:0] out_count_r;
  beat_idx_t               out_beat_r;
  logic                    out_from_queue;
  logic                    out_valid;
  wr_idx_t                 out_idx;
  beat_idx_t               out_beat;
  beat_idx_t               out_pos;
  logic                    out_last;
  logic                    out_push;
  logic                    out_pop;
  wr_idx_t                 out_second;

  wr_idx_t                 out_third;

  assign out_from_queue = (out_count_r != '0);
  assign out_valid = out_from_queue || i_pick_valid;
  assign out_idx = out_from_queue ? out_queue_r[out_head_r] : i_pick_idx;
  assign out_beat = out_from_queue ? out_beat_r : '0;
  assign out_pos = burst_base(
      start_r[out_idx], len_r[out_idx][BEAT_W-1:0], wrap_r[out_idx]
  ) + out_beat;
  assign out_last = (out_beat == len_r[out_idx][BEAT_W-1:0]);
  assign out_second = out_queue_r[out_head_r+1'b1];
  assign out_third = out_queue_r[out_head_r+WR_IDX_W'(2)];

  // ---------------------------------------------------------------------------
  // W presentation register
  // ---------------------------------------------------------------------------
  // The W beat leaves from a register loaded with the decoded RAM word, so no
  // SECDED logic follows the macro access on the way to the port. A word
  // written in the previous cycle is loaded from its own register instead of
  // the RAM, which keeps the first beat of a released write on time. Each
  // register carries the buffer address of its word, and the tag is dropped
  // when that word is written again.
  logic                   pres_valid_r;
  buf_addr_t              pres_addr_r;
  beat_t                  pres_data_r;
  strb_t                  pres_strb_r;
  logic                   pres_last_r;
  logic                   pres_single_r;
  logic                   pres_double_r;
  logic                   fetch_valid_r;
  buf_addr_t              fetch_addr_r;
  logic                   last_we_r;
  buf_addr_t              last_waddr_r;
  logic      [WORD_W-1:0] last_wword_r;
  logic                   out_avail;
  logic                   out_match;
  logic                   w_present;
  logic                   dram_w_fire;

  assign out_avail      = (rcvd_r[out_idx] > RCVD_W'(out_beat));
  assign out_match      = pres_valid_r && (pres_addr_r == {out_idx, out_pos});
  assign w_present      = out_valid && out_match && out_avail;
  assign dram_w_fire    = w_present && i_dram_w_ready;

  assign o_dram_w_valid = w_present;
  assign o_dram_w.data  = pres_data_r;
  assign o_dram_w.strb  = pres_strb_r;
  assign o_dram_w.last  = pres_last_r;

  assign o_uncorr_valid = dram_w_fire && pres_double_r;
  assign o_uncorr_idx   = out_idx;

  // ---------------------------------------------------------------------------
  // Beat wanted in the next cycle
  // ---------------------------------------------------------------------------
  // The beat after an accepted one, or the presented beat again. With nothing
  // known the word written last cycle is loaded in case its write is the next
  // one issued.
  logic      want_valid;
  wr_idx_t   want_idx;
  beat_idx_t want_beat;
  logic      want_crossed;
  beat_idx_t want_pos;
  buf_addr_t want_addr;
  logic      want_avail;

  always_comb begin
    want_valid   = out_valid;
    want_idx     = out_idx;
    want_beat    = out_beat;
    want_crossed = 1'b0;
    if (dram_w_fire && !out_last) begin
      want_beat = out_beat + 1'b1;
    end else if (dram_w_fire) begin
      want_valid   = 1'b0;
      want_beat    = '0;
      want_crossed = 1'b1;
      if (out_from_queue && out_count_r > COUNT_W'(1)) begin
        want_valid = 1'b1;
        want_idx   = out_second;
      end else if (out_from_queue && i_pick_valid) begin
        want_valid = 1'b1;
        want_idx   = i_pick_idx;
      end
    end
  end

  assign want_pos = burst_base(
      start_r[want_idx], len_r[want_idx][BEAT_W-1:0], wrap_r[want_idx]
  ) + want_beat;
  assign want_addr = {want_idx, want_pos};
  assign want_avail = (rcvd_r[want_idx] > RCVD_W'(want_beat));

  // ---------------------------------------------------------------------------
  // Presentation register load
  // ---------------------------------------------------------------------------
  localparam logic [1:0] LOAD_KEEP = 2'd0;
  localparam logic [1:0] LOAD_WRITE = 2'd1;
  localparam logic [1:0] LOAD_FETCH = 2'd2;

  logic      [1:0] load_sel;
  logic            pres_hit;
  logic            write_hit;
  logic            fetch_hit;
  buf_addr_t       load_addr;
  wr_idx_t         load_idx;
  beat_idx_t       load_pos;
  logic            load_last;

  assign pres_hit  = pres_valid_r && (pres_addr_r == want_addr);
  assign write_hit = last_we_r && (last_waddr_r == want_addr);
  assign fetch_hit = fetch_valid_r && (fetch_addr_r == want_addr);

  always_comb begin
    load_sel = LOAD_KEEP;
    if (want_valid) begin
      if (pres_hit) load_sel = LOAD_KEEP;
      else if (write_hit) load_sel = LOAD_WRITE;
      else if (fetch_hit) load_sel = LOAD_FETCH;
    end else if (last_we_r) begin
      load_sel = LOAD_WRITE;
    end
  end

  assign load_addr = (load_sel == LOAD_WRITE) ? last_waddr_r : fetch_addr_r;
  assign load_idx = load_addr[ADDR_W-1:BEAT_W];
  assign load_pos = load_addr[BEAT_W-1:0];
  assign load_last = (load_pos == burst_base(
      start_r[load_idx], len_r[load_idx][BEAT_W-1:0], wrap_r[load_idx]
  ) + len_r[load_idx][BEAT_W-1:0]);

  always_ff @(posedge i_clk) begin
    if (load_sel == LOAD_WRITE) begin
      pres_data_r <= last_wword_r[DATA_W-1:0];
      pres_strb_r <= last_wword_r[WORD_W-1:DATA_W];
      pres_last_r <= load_last;
    end else if (load_sel == LOAD_FETCH) begin
      pres_data_r <= buf_rdata[DATA_W-1:0];
      pres_strb_r <= buf_double ? '0 : buf_rdata[WORD_W-1:DATA_W];
      pres_last_r <= load_last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (buf_we) last_wword_r <= {i_wstrb, i_wdata};
  end

  // ---------------------------------------------------------------------------
  // Next read
  // ---------------------------------------------------------------------------
  // A read returns its word to the presentation register one cycle later, so
  // the RAM is read for the beat after the wanted one while the wanted beat is
  // loaded. A wanted beat that no register holds is read at once instead.
  logic      want_held;
  logic      after_valid;
  wr_idx_t   after_idx;
  logic      ahead_valid;
  wr_idx_t   ahead_idx;
  beat_idx_t ahead_beat;
  beat_idx_t ahead_pos;
  logic      ahead_avail;
  logic      buf_rd_want;

  assign want_held = pres_hit || write_hit || fetch_hit;

  // Entry after the wanted one in W order
  always_comb begin
    after_valid = 1'b0;
    after_idx   = i_pick_idx;
    if (!want_crossed) begin
      if (out_from_queue && out_count_r > COUNT_W'(1)) begin
        after_valid = 1'b1;
        after_idx   = out_second;
      end else if (out_from_queue) begin
        after_valid = i_pick_valid;
      end
    end else if (out_count_r > COUNT_W'(2)) begin
      after_valid = 1'b1;
      after_idx   = out_third;
    end else if (out_count_r == COUNT_W'(2)) begin
      after_valid = i_pick_valid;
    end
  end

  always_comb begin
    ahead_valid = want_valid;
    ahead_idx   = want_idx;
    ahead_beat  = want_beat + 1'b1;
    if (want_beat == len_r[want_idx][BEAT_W-1:0]) begin
      ahead_valid = want_valid && after_valid;
      ahead_idx   = after_idx;
      ahead_beat  = '0;
    end
  end

  assign ahead_pos = burst_base(
      start_r[ahead_idx], len_r[ahead_idx][BEAT_W-1:0], wrap_r[ahead_idx]
  ) + ahead_beat;
  assign ahead_avail = (rcvd_r[ahead_idx] > RCVD_W'(ahead_beat));

  always_comb begin
    buf_rd_want = 1'b0;
    buf_raddr   = {ahead_idx, ahead_pos};
    if (want_valid && !want_held) begin
      buf_rd_want = want_avail;
      buf_raddr   = want_addr;
    end else if (ahead_valid && ahead_avail) begin
      buf_rd_want = !(fetch_valid_r && fetch_addr_r == buf_raddr);
    end
  end

  // A read of the word being written is dropped, since the macro returns
  // undefined data then. The word is loaded from the write register instead.
  assign buf_re = buf_rd_want && !(buf_we && buf_waddr == buf_raddr);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pres_valid_r  <= 1'b0;
      pres_addr_r   <= '0;
      pres_single_r <= 1'b0;
      pres_double_r <= 1'b0;
      fetch_valid_r <= 1'b0;
      fetch_addr_r  <= '0;
      last_we_r     <= 1'b0;
      last_waddr_r  <= '0;
    end else begin
      last_we_r    <= buf_we;
      last_waddr_r <= buf_waddr;

      // Presentation tag
      if (load_sel != LOAD_KEEP) begin
        pres_valid_r  <= !(buf_we && buf_waddr == load_addr);
        pres_addr_r   <= load_addr;
        pres_single_r <= (load_sel == LOAD_FETCH) && buf_single;
        pres_double_r <= (load_sel == LOAD_FETCH) && buf_double;
      end else if (buf_we && buf_waddr == pres_addr_r) begin
        pres_valid_r <= 1'b0;
      end

      // Read tag
      if (buf_re) begin
        fetch_valid_r <= 1'b1;
        fetch_addr_r  <= buf_raddr;
      end else if (buf_we && buf_waddr == fetch_addr_r) begin
        fetch_valid_r <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Order queue update
  // ---------------------------------------------------------------------------
  assign out_push = i_pick_valid && !(!out_from_queue && dram_w_fire && out_last);
  assign out_pop  = out_from_queue && dram_w_fire && out_last;

  always_ff @(posedge i_clk) begin
    if (out_push) out_queue_r[out_tail_r] <= i_pick_idx;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_head_r  <= '0;
      out_tail_r  <= '0;
      out_count_r <= '0;
      out_beat_r  <= '0;
    end else begin
      if (out_push) out_tail_r <= out_tail_r + 1'b1;
      if (out_pop) out_head_r <= out_head_r + 1'b1;
      if (out_push && !out_pop) out_count_r <= out_count_r + 1'b1;
      else if (out_pop && !out_push) out_count_r <= out_count_r - 1'b1;
      if (dram_w_fire) out_beat_r <= out_last ? '0 : out_beat + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // ECC events
  // ---------------------------------------------------------------------------
  assign o_ecc_corr   = (dram_w_fire && pres_single_r) || scrub_corr;
  assign o_ecc_uncorr = (dram_w_fire && pres_double_r) || scrub_uncorr;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FJ_ASSERT
  logic   w_stall_r;
  mem_w_t w_prev_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_stall_r <= 1'b0;
      w_prev_r  <= '0;
    end else begin
      w_stall_r <= o_dram_w_valid && !i_dram_w_ready;
      w_prev_r  <= o_dram_w;
    end
  end

  a_dram_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !w_stall_r || (o_dram_w_valid && o_dram_w == w_prev_r))
  else $error("fj_icpt_wbuf: DRAM W changed while stalled");

  a_in_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !in_push || in_queue_ready)
  else $error("fj_icpt_wbuf: intake queue overflow");

  a_out_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_count_r <= COUNT_W'(WR_ENTRIES) && in_queue_count <= COUNT_W'(WR_ENTRIES))
  else $error("fj_icpt_wbuf: queue count out of bounds");

  a_wlast_matches_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !w_fire || (i_wlast == in_last))
  else $error("fj_icpt_wbuf: WLAST does not match AWLEN");
`endif

  // Raw data, WLAST and the intake queue status are only used by checks
  logic unused_bits;
  assign unused_bits = ^{buf_rdata_raw, i_wlast, in_queue_ready, in_queue_count};

endmodule
