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

  assign out_from_queue = (out_count_r != '0);
  assign out_valid = out_from_queue || i_pick_valid;
  assign out_idx = out_from_queue ? out_queue_r[out_head_r] : i_pick_idx;
  assign out_beat = out_from_queue ? out_beat_r : '0;
  assign out_pos = burst_base(
      start_r[out_idx], len_r[out_idx][BEAT_W-1:0], wrap_r[out_idx]
  ) + out_beat;
  assign out_last = (out_beat == len_r[out_idx][BEAT_W-1:0]);
  assign out_second = out_queue_r[out_head_r+1'b1];

  // ---------------------------------------------------------------------------
  // Read tag and W presentation
  // ---------------------------------------------------------------------------
  // The RAM output register holds the last word read. The tag says which
  // buffer word it is, and is dropped when that word is written again.
  logic      tag_valid_r;
  buf_addr_t tag_addr_r;
  logic      last_we_r;
  buf_addr_t last_waddr_r;
  logic      out_avail;
  logic      out_match;
  logic      w_present;
  logic      dram_w_fire;

  assign out_avail      = (rcvd_r[out_idx] > RCVD_W'(out_beat));
  assign out_match      = tag_valid_r && (tag_addr_r == {out_idx, out_pos});
  assign w_present      = out_valid && out_match && out_avail;
  assign dram_w_fire    = w_present && i_dram_w_ready;

  assign o_dram_w_valid = w_present;
  assign o_dram_w.data  = buf_rdata[DATA_W-1:0];
  assign o_dram_w.strb  = buf_double ? '0 : buf_rdata[WORD_W-1:DATA_W];
  assign o_dram_w.last  = out_last;

  assign o_uncorr_valid = dram_w_fire && buf_double;
  assign o_uncorr_idx   = out_idx;

  // ---------------------------------------------------------------------------
  // Next read
  // ---------------------------------------------------------------------------
  // The beat needed next cycle is read when it is in the RAM. With nothing
  // known, the word written last cycle is read in case its write is the next
  // one issued, which keeps the first beat of a released write on time.
  logic      next_valid;
  wr_idx_t   next_idx;
  beat_idx_t next_beat;
  beat_idx_t next_pos;
  logic      next_avail;

  always_comb begin
    next_valid = 1'b0;
    next_idx   = out_idx;
    next_beat  = out_beat;
    if (dram_w_fire && !out_last) begin
      next_valid = 1'b1;
      next_beat  = out_beat + 1'b1;
    end else if (dram_w_fire) begin
      next_beat = '0;
      if (out_from_queue && out_count_r > COUNT_W'(1)) begin
        next_valid = 1'b1;
        next_idx   = out_second;
      end else if (out_from_queue && i_pick_valid) begin
        next_valid = 1'b1;
        next_idx   = i_pick_idx;
      end
    end else if (out_valid && !out_match) begin
      next_valid = 1'b1;
    end
  end

  assign next_pos = burst_base(
      start_r[next_idx], len_r[next_idx][BEAT_W-1:0], wrap_r[next_idx]
  ) + next_beat;
  assign next_avail = (rcvd_r[next_idx] > RCVD_W'(next_beat));

  logic buf_rd_want;

  always_comb begin
    buf_rd_want = 1'b0;
    buf_raddr   = {next_idx, next_pos};
    if (next_valid && next_avail) begin
      buf_rd_want = 1'b1;
    end else if (last_we_r && (dram_w_fire || !w_present)) begin
      buf_rd_want = 1'b1;
      buf_raddr   = last_waddr_r;
    end
  end

  // A read of the word being written is dropped, since the macro returns
  // undefined data then. The tag does not move to that word, so it is read
  // again in a later cycle.
  assign buf_re = buf_rd_want && !(buf_we && buf_waddr == buf_raddr);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_valid_r  <= 1'b0;
      tag_addr_r   <= '0;
      last_we_r    <= 1'b0;
      last_waddr_r <= '0;
    end else begin
      last_we_r    <= buf_we;
      last_waddr_r <= buf_waddr;
      if (buf_re) begin
        tag_valid_r <= 1'b1;
        tag_addr_r  <= buf_raddr;
      end else if (buf_we && buf_waddr == tag_addr_r) begin
        tag_valid_r <= 1'b0;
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
  assign o_ecc_corr   = (dram_w_fire && buf_single) || scrub_corr;
  assign o_ecc_uncorr = (dram_w_fire && buf_double) || scrub_uncorr;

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
