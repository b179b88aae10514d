// =============================================================================
// fj_icpt_rd.sv : interceptor read table, data slots and R ordering
// =============================================================================

module fj_icpt_rd
  import fj_cpr_pkg::*;
  import fj_icpt_pkg::*;
#(
    parameter int unsigned S_ID_W = 6
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_accept,

    // L2 AR
    input  logic              i_arvalid,
    output logic              o_arready,
    input  logic [S_ID_W-1:0] i_arid,
    input  pa_t               i_araddr,
    input  logic [       7:0] i_arlen,
    input  logic [       2:0] i_arsize,
    input  logic [       1:0] i_arburst,

    // L2 R
    output logic               o_rvalid,
    input  logic               i_rready,
    output logic  [S_ID_W-1:0] o_rid,
    output beat_t              o_rdata,
    output logic  [       1:0] o_rresp,
    output logic               o_rlast,

    // Hazards
    output logic  [RD_ENTRIES-1:0] o_alloc,
    output line_t                  o_line,
    input  logic  [RD_ENTRIES-1:0] i_clear,
    input  line_t                  i_line  [RD_ENTRIES],
    output logic  [RD_ENTRIES-1:0] o_retire,

    // DRAM AR and R
    output logic   o_dram_ar_valid,
    input  logic   i_dram_ar_ready,
    output mem_a_t o_dram_ar,
    input  logic   i_dram_r_valid,
    input  mem_r_t i_dram_r,

    // RAM status
    output logic o_init_done,
    input  logic i_scrub_tick,
    output logic o_ecc_corr,
    output logic o_ecc_uncorr
);

  localparam int unsigned ADDR_W = RD_IDX_W + BEAT_W;
  localparam int unsigned WORD_W = DATA_W + 2;
  localparam int unsigned DEPTH = RD_ENTRIES * LINE_BEATS;

  typedef logic [RD_IDX_W-1:0] rd_idx_t;
  typedef logic [RD_ENTRIES-1:0] rd_vec_t;
  typedef logic [ADDR_W-1:0] buf_addr_t;

  // ---------------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------------
  rd_vec_t                valid_r;
  rd_vec_t                legal_r;
  rd_vec_t                wrap_r;
  rd_vec_t                sent_r;
  rd_vec_t                done_r;
  rd_vec_t                started_r;
  logic      [S_ID_W-1:0] id_r      [RD_ENTRIES];
  rd_vec_t                order_r   [RD_ENTRIES];
  beat_idx_t              start_r   [RD_ENTRIES];
  logic      [       7:0] len_r     [RD_ENTRIES];
  beat_idx_t              rcvd_r    [RD_ENTRIES];

  logic                   free_any;
  rd_idx_t                free_idx;
  logic                   ar_fire;
  logic                   ar_legal;
  rd_vec_t                alloc;
  rd_vec_t                free_now;
  rd_vec_t                same_id;

  always_comb begin
    free_any = 1'b0;
    free_idx = '0;
    for (int e = RD_ENTRIES - 1; e >= 0; e--) begin
      if (!valid_r[e]) begin
        free_any = 1'b1;
        free_idx = rd_idx_t'(e);
      end
    end
  end

  assign o_arready = i_accept && free_any;
  assign ar_fire   = i_arvalid && o_arready;
  assign ar_legal  = burst_legal(i_araddr[5:0], i_arlen, i_arsize, i_arburst);
  assign o_line    = pa_line(i_araddr);

  always_comb begin
    alloc = '0;
    alloc[free_idx] = ar_fire;
    o_alloc = ar_legal ? alloc : '0;
    for (int e = 0; e < RD_ENTRIES; e++) begin
      same_id[e] = valid_r[e] && !free_now[e] && (id_r[e] == i_arid);
    end
  end

  // ---------------------------------------------------------------------------
  // DRAM AR
  // ---------------------------------------------------------------------------
  rd_vec_t ar_eligible;
  rd_vec_t ar_grant;
  rd_idx_t ar_grant_idx;
  logic    ar_pick;
  logic    ar_hold_r;
  rd_idx_t ar_hold_idx_r;
  rd_idx_t ar_idx;

  assign ar_eligible = valid_r & legal_r & i_clear & ~sent_r;

  fj_rr_arb #(
      .N(RD_ENTRIES)
  ) u_ar_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (ar_eligible),
      .i_take     (ar_pick),
      .o_grant    (ar_grant),
      .o_grant_idx(ar_grant_idx)
  );

  assign ar_pick = !ar_hold_r && (ar_eligible != '0);
  assign ar_idx = ar_hold_r ? ar_hold_idx_r : ar_grant_idx;
  assign o_dram_ar_valid = ar_hold_r || ar_pick;
  assign o_dram_ar.addr = {
    i_line[ar_idx], burst_base(start_r[ar_idx], len_r[ar_idx][BEAT_W-1:0], wrap_r[ar_idx]), 4'b0
  };
  assign o_dram_ar.len = {6'b0, len_r[ar_idx][BEAT_W-1:0]};
  assign o_dram_ar.id = iid_t'(ar_idx);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_hold_r     <= 1'b0;
      ar_hold_idx_r <= '0;
    end else begin
      ar_hold_r     <= o_dram_ar_valid && !i_dram_ar_ready;
      ar_hold_idx_r <= ar_idx;
    end
  end

  // ---------------------------------------------------------------------------
  // DRAM R into the slots
  // ---------------------------------------------------------------------------
  // Every read owns its slot from AR on, so DRAM R is always taken.
  rd_idx_t   dram_r_idx;
  buf_addr_t slot_waddr;

  assign dram_r_idx = rd_idx_t'(i_dram_r.id);
  assign slot_waddr = {
    dram_r_idx,
    burst_base(
        start_r[dram_r_idx], len_r[dram_r_idx][BEAT_W-1:0], wrap_r[dram_r_idx]
    ) + rcvd_r[dram_r_idx]
  };

  always_comb begin
    o_retire = '0;
    o_retire[dram_r_idx] = i_dram_r_valid && i_dram_r.last;
  end

  // ---------------------------------------------------------------------------
  // Slot RAM
  // ---------------------------------------------------------------------------
  logic                   slot_re;
  buf_addr_t              slot_raddr;
  logic      [WORD_W-1:0] slot_rdata;
  logic      [WORD_W-1:0] slot_rdata_raw;
  logic                   slot_single;
  logic                   slot_double;
  logic                   scrub_corr;
  logic                   scrub_uncorr;

  fj_ram_1r1w #(
      .DATA_W(WORD_W),
      .DEPTH (DEPTH)
  ) u_ram (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_wr_en       (i_dram_r_valid),
      .i_wr_addr     (slot_waddr),
      .i_wdata       ({i_dram_r.resp, i_dram_r.data}),
      .i_rd_en       (slot_re),
      .i_rd_addr     (slot_raddr),
      .o_rdata       (slot_rdata),
      .o_rdata_raw   (slot_rdata_raw),
      .o_rd_single   (slot_single),
      .o_rd_double   (slot_double),
      .o_init_done   (o_init_done),
      .i_scrub_tick  (i_scrub_tick),
      .o_scrub_corr  (scrub_corr),
      .o_scrub_uncorr(scrub_uncorr)
  );

  // ---------------------------------------------------------------------------
  // R stream
  // ---------------------------------------------------------------------------
  // A read whose data is complete and whose older same-ID reads have all
  // issued their last beat is streamed from its slot, one beat a cycle.
  rd_vec_t              order_clear;
  rd_vec_t              r_cand;
  rd_vec_t              r_grant;
  rd_idx_t              r_grant_idx;
  logic                 cur_valid_r;
  rd_idx_t              cur_idx_r;
  logic    [       7:0] cur_beat_r;
  logic                 r_pick;
  logic                 src_valid;
  rd_idx_t              src_idx;
  logic    [       7:0] src_beat;
  logic                 src_last;
  logic                 out_valid_r;
  logic    [S_ID_W-1:0] out_id_r;
  logic                 out_last_r;
  logic                 out_zero_r;
  logic                 r_fire;
  logic                 issue;

  always_comb begin
    for (int e = 0; e < RD_ENTRIES; e++) order_clear[e] = (order_r[e] == '0);
  end

  assign r_cand = valid_r & done_r & order_clear & ~started_r;

  fj_rr_arb #(
      .N(RD_ENTRIES)
  ) u_r_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (r_cand),
      .i_take     (r_pick),
      .o_grant    (r_grant),
      .o_grant_idx(r_grant_idx)
  );

  assign r_pick = !cur_valid_r && (r_cand != '0);
  assign src_valid = cur_valid_r || r_pick;
  assign src_idx = cur_valid_r ? cur_idx_r : r_grant_idx;
  assign src_beat = cur_valid_r ? cur_beat_r : '0;
  assign src_last = (src_beat == len_r[src_idx]);
  assign r_fire = o_rvalid && i_rready;
  assign issue = src_valid && (!out_valid_r || r_fire);
  assign slot_re = issue && legal_r[src_idx];
  assign slot_raddr = {
    src_idx,
    beat_pos(start_r[src_idx], src_beat[BEAT_W-1:0], len_r[src_idx][BEAT_W-1:0], wrap_r[src_idx])
  };

  always_comb begin
    free_now = '0;
    free_now[src_idx] = issue && src_last;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_valid_r <= 1'b0;
      cur_idx_r   <= '0;
      cur_beat_r  <= '0;
      out_valid_r <= 1'b0;
      out_id_r    <= '0;
      out_last_r  <= 1'b0;
      out_zero_r  <= 1'b0;
    end else begin
      if (issue) begin
        cur_valid_r <= !src_last;
        cur_idx_r   <= src_idx;
        cur_beat_r  <= src_beat + 1'b1;
      end else if (r_pick) begin
        cur_valid_r <= 1'b1;
        cur_idx_r   <= src_idx;
        cur_beat_r  <= '0;
      end

      if (issue) begin
        out_valid_r <= 1'b1;
        out_id_r    <= id_r[src_idx];
        out_last_r  <= src_last;
        out_zero_r  <= !legal_r[src_idx];
      end else if (r_fire) begin
        out_valid_r <= 1'b0;
      end
    end
  end

  // Illegal bursts return zero data with SLVERR
  assign o_rvalid = out_valid_r;
  assign o_rid    = out_id_r;
  assign o_rlast  = out_last_r;
  assign o_rdata  = out_zero_r ? '0 : slot_rdata[DATA_W-1:0];
  assign o_rresp  = (out_zero_r || slot_double) ? AXI_SLVERR : slot_rdata[WORD_W-1:DATA_W];

  // ---------------------------------------------------------------------------
  // Table update
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r   <= '0;
      legal_r   <= '0;
      wrap_r    <= '0;
      sent_r    <= '0;
      done_r    <= '0;
      started_r <= '0;
      for (int e = 0; e < RD_ENTRIES; e++) begin
        order_r[e] <= '0;
        rcvd_r[e]  <= '0;
      end
    end else begin
      valid_r   <= (valid_r & ~free_now) | alloc;
      sent_r    <= (sent_r | (ar_pick ? ar_grant : '0)) & ~alloc;
      started_r <= (started_r | (r_pick ? r_grant : '0)) & ~alloc;

      for (int e = 0; e < RD_ENTRIES; e++) begin
        if (alloc[e]) begin
          legal_r[e] <= ar_legal;
          wrap_r[e]  <= (i_arburst == AXI_WRAP);
          done_r[e]  <= !ar_legal;
          rcvd_r[e]  <= '0;
          order_r[e] <= same_id;
        end else begin
          order_r[e] <= order_r[e] & ~free_now;
        end
      end

      if (i_dram_r_valid) begin
        rcvd_r[dram_r_idx] <= rcvd_r[dram_r_idx] + 1'b1;
        if (i_dram_r.last) done_r[dram_r_idx] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < RD_ENTRIES; e++) begin
      if (alloc[e]) begin
        id_r[e]    <= i_arid;
        start_r[e] <= i_araddr[5:4];
        len_r[e]   <= i_arlen;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ECC events
  // ---------------------------------------------------------------------------
  assign o_ecc_corr   = (r_fire && !out_zero_r && slot_single) || scrub_corr;
  assign o_ecc_uncorr = (r_fire && !out_zero_r && slot_double) || scrub_uncorr;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FJ_ASSERT
  logic                       r_stall_r;
  logic   [S_ID_W+DATA_W+2:0] r_prev_r;
  logic                       ar_stall_r;
  mem_a_t                     ar_prev_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_stall_r  <= 1'b0;
      r_prev_r   <= '0;
      ar_stall_r <= 1'b0;
      ar_prev_r  <= '0;
    end else begin
      r_stall_r  <= o_rvalid && !i_rready;
      r_prev_r   <= {o_rid, o_rdata, o_rresp, o_rlast};
      ar_stall_r <= o_dram_ar_valid && !i_dram_ar_ready;
      ar_prev_r  <= o_dram_ar;
    end
  end

  a_r_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !r_stall_r || (o_rvalid && {o_rid, o_rdata, o_rresp, o_rlast} == r_prev_r))
  else $error("fj_icpt_rd: L2 R changed while stalled");

  a_dram_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !ar_stall_r || (o_dram_ar_valid && o_dram_ar == ar_prev_r))
  else $error("fj_icpt_rd: DRAM AR changed while stalled");

  a_dram_ar_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_dram_ar_valid || (i_clear[ar_idx] && valid_r[ar_idx] && legal_r[ar_idx]))
  else $error("fj_icpt_rd: DRAM AR for a read with an older write outstanding");

  a_dram_r_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_dram_r_valid || (valid_r[dram_r_idx] && sent_r[dram_r_idx] && !done_r[dram_r_idx]))
  else $error("fj_icpt_rd: DRAM R for an entry with no read outstanding");
`endif

  // Raw data, id high bits and grant vectors are not needed
  logic unused_bits;
  assign unused_bits = ^{slot_rdata_raw, i_dram_r.id, r_grant[0], ar_grant[0]};

endmodule
