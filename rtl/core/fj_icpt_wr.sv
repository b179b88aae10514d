// =============================================================================
// fj_icpt_wr.sv : interceptor write table, DRAM AW and B ordering
// =============================================================================

module fj_icpt_wr
  import fj_cpr_pkg::*;
  import fj_icpt_pkg::*;
#(
    parameter int unsigned S_ID_W = 6
) (
    input logic i_clk,
    input logic i_rst_n,

    // New entry
    output logic                     o_free_any,
    output logic      [WR_IDX_W-1:0] o_free_idx,
    input  logic                     i_aw_fire,
    input  logic      [  S_ID_W-1:0] i_aw_id,
    input  beat_idx_t                i_aw_start,
    input  beat_idx_t                i_aw_len,
    input  logic                     i_aw_wrap,
    input  logic                     i_aw_legal,
    input  logic                     i_aw_released,

    // Release, hazards and data state
    input  logic  [WR_ENTRIES-1:0] i_release,
    input  logic  [WR_ENTRIES-1:0] i_clear,
    input  line_t                  i_line        [WR_ENTRIES],
    input  logic  [WR_ENTRIES-1:0] i_full,
    input  logic                   i_drain_valid,
    input  logic  [  WR_IDX_W-1:0] i_drain_idx,
    input  logic                   i_uncorr_valid,
    input  logic  [  WR_IDX_W-1:0] i_uncorr_idx,
    output logic  [WR_ENTRIES-1:0] o_retire,
    output logic  [WR_ENTRIES-1:0] o_held,

    // DRAM AW, newly presented entry for the W stream
    output logic                  o_dram_aw_valid,
    input  logic                  i_dram_aw_ready,
    output mem_a_t                o_dram_aw,
    output logic                  o_pick_valid,
    output logic   [WR_IDX_W-1:0] o_pick_idx,

    // DRAM B
    input logic   i_dram_b_valid,
    input mem_b_t i_dram_b,

    // L2 B
    output logic              o_bvalid,
    input  logic              i_bready,
    output logic [S_ID_W-1:0] o_bid,
    output logic [       1:0] o_bresp
);

  typedef logic [WR_IDX_W-1:0] wr_idx_t;
  typedef logic [WR_ENTRIES-1:0] wr_vec_t;

  // ---------------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------------
  wr_vec_t                valid_r;
  wr_vec_t                legal_r;
  wr_vec_t                released_r;
  wr_vec_t                sent_r;
  wr_vec_t                done_r;
  wr_vec_t                uncorr_r;
  wr_vec_t                wrap_r;
  logic      [       1:0] resp_r     [WR_ENTRIES];
  logic      [S_ID_W-1:0] id_r       [WR_ENTRIES];
  wr_vec_t                order_r    [WR_ENTRIES];
  beat_idx_t              start_r    [WR_ENTRIES];
  beat_idx_t              len_r      [WR_ENTRIES];

  wr_vec_t                alloc;
  wr_vec_t                free_now;
  wr_vec_t                same_id;

  // Lowest free entry
  always_comb begin
    o_free_any = 1'b0;
    o_free_idx = '0;
    for (int e = WR_ENTRIES - 1; e >= 0; e--) begin
      if (!valid_r[e]) begin
        o_free_any = 1'b1;
        o_free_idx = wr_idx_t'(e);
      end
    end
  end

  always_comb begin
    alloc = '0;
    alloc[o_free_idx] = i_aw_fire;
    for (int e = 0; e < WR_ENTRIES; e++) begin
      same_id[e] = valid_r[e] && !free_now[e] && (id_r[e] == i_aw_id);
    end
  end

  // ---------------------------------------------------------------------------
  // DRAM AW
  // ---------------------------------------------------------------------------
  // The AW is picked from registered state only, so a release seen in cycle
  // t+1 presents its AW in t+2. A presented AW is held until accepted.
  wr_vec_t eligible;
  wr_vec_t aw_grant;
  wr_idx_t aw_grant_idx;
  logic    aw_hold_r;
  wr_idx_t aw_hold_idx_r;
  wr_idx_t aw_idx;

  assign eligible = valid_r & legal_r & (released_r | i_release) & i_clear & ~sent_r &
      (~wrap_r | i_full);

  fj_rr_arb #(
      .N(WR_ENTRIES)
  ) u_aw_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (eligible),
      .i_take     (o_pick_valid),
      .o_grant    (aw_grant),
      .o_grant_idx(aw_grant_idx)
  );

  assign o_pick_valid = !aw_hold_r && (eligible != '0);
  assign o_pick_idx = aw_grant_idx;
  assign aw_idx = aw_hold_r ? aw_hold_idx_r : aw_grant_idx;
  assign o_dram_aw_valid = aw_hold_r || o_pick_valid;
  assign o_dram_aw.addr = {
    i_line[aw_idx], burst_base(start_r[aw_idx], len_r[aw_idx], wrap_r[aw_idx]), 4'b0
  };
  assign o_dram_aw.len = {6'b0, len_r[aw_idx]};
  assign o_dram_aw.id = iid_t'(aw_idx);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_hold_r     <= 1'b0;
      aw_hold_idx_r <= '0;
    end else begin
      aw_hold_r     <= o_dram_aw_valid && !i_dram_aw_ready;
      aw_hold_idx_r <= aw_idx;
    end
  end

  // ---------------------------------------------------------------------------
  // L2 B
  // ---------------------------------------------------------------------------
  // A DRAM B that is next in order for its ID and finds nothing else waiting
  // goes to the L2 in the same cycle. Anything else is marked done and sent
  // from the table, and a presented B is held until accepted.
  wr_idx_t dram_b_idx;
  wr_vec_t order_clear;
  wr_vec_t b_ready;
  wr_vec_t b_grant;
  wr_idx_t b_grant_idx;
  logic    b_hold_r;
  wr_idx_t b_hold_idx_r;
  logic    b_from_table;
  logic    b_through;
  wr_idx_t b_idx;
  logic    b_fire;

  assign dram_b_idx = wr_idx_t'(i_dram_b.id);

  always_comb begin
    for (int e = 0; e < WR_ENTRIES; e++) order_clear[e] = (order_r[e] == '0);
  end

  assign b_ready = valid_r & done_r & order_clear;

  fj_rr_arb #(
      .N(WR_ENTRIES)
  ) u_b_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (b_ready),
      .i_take     (b_from_table),
      .o_grant    (b_grant),
      .o_grant_idx(b_grant_idx)
  );

  assign b_from_table = !b_hold_r && (b_ready != '0);
  assign b_through    = !b_hold_r && (b_ready == '0) && i_dram_b_valid && order_clear[dram_b_idx];
  assign b_idx        = b_hold_r ? b_hold_idx_r : (b_from_table ? b_grant_idx : dram_b_idx);
  assign o_bvalid     = b_hold_r || b_from_table || b_through;
  assign o_bid        = id_r[b_idx];
  assign o_bresp      = !b_through ? resp_r[b_idx] : (uncorr_r[b_idx] ? AXI_SLVERR : i_dram_b.resp);
  assign b_fire       = o_bvalid && i_bready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_hold_r     <= 1'b0;
      b_hold_idx_r <= '0;
    end else begin
      b_hold_r     <= o_bvalid && !i_bready;
      b_hold_idx_r <= b_idx;
    end
  end

  always_comb begin
    free_now = '0;
    free_now[b_idx] = b_fire;
    o_retire = '0;
    o_retire[dram_b_idx] = i_dram_b_valid;
  end

  // ---------------------------------------------------------------------------
  // Table update
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r    <= '0;
      legal_r    <= '0;
      released_r <= '0;
      sent_r     <= '0;
      done_r     <= '0;
      uncorr_r   <= '0;
      wrap_r     <= '0;
      for (int e = 0; e < WR_ENTRIES; e++) begin
        resp_r[e]  <= AXI_OKAY;
        order_r[e] <= '0;
      end
    end else begin
      valid_r    <= (valid_r & ~free_now) | alloc;
      released_r <= (released_r | i_release) & ~alloc | (alloc & {WR_ENTRIES{i_aw_released}});
      sent_r     <= (sent_r | (o_pick_valid ? aw_grant : '0)) & ~alloc;

      for (int e = 0; e < WR_ENTRIES; e++) begin
        if (alloc[e]) begin
          legal_r[e]  <= i_aw_legal;
          wrap_r[e]   <= i_aw_wrap;
          done_r[e]   <= 1'b0;
          uncorr_r[e] <= 1'b0;
          resp_r[e]   <= AXI_OKAY;
          order_r[e]  <= same_id;
        end else begin
          order_r[e] <= order_r[e] & ~free_now;
        end
      end

      if (i_uncorr_valid) uncorr_r[i_uncorr_idx] <= 1'b1;

      if (i_dram_b_valid) begin
        done_r[dram_b_idx] <= 1'b1;
        resp_r[dram_b_idx] <= uncorr_r[dram_b_idx] ? AXI_SLVERR : i_dram_b.resp;
      end

      if (i_drain_valid) begin
        done_r[i_drain_idx] <= 1'b1;
        resp_r[i_drain_idx] <= AXI_SLVERR;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < WR_ENTRIES; e++) begin
      if (alloc[e]) begin
        id_r[e]    <= i_aw_id;
        start_r[e] <= i_aw_start;
        len_r[e]   <= i_aw_len;
      end
    end
  end

  assign o_held = valid_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FJ_ASSERT
  logic                b_stall_r;
  logic   [S_ID_W+1:0] b_prev_r;
  mem_a_t              aw_prev_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_stall_r <= 1'b0;
      b_prev_r  <= '0;
      aw_prev_r <= '0;
    end else begin
      b_stall_r <= o_bvalid && !i_bready;
      b_prev_r  <= {o_bid, o_bresp};
      aw_prev_r <= o_dram_aw;
    end
  end

  a_b_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !b_stall_r || (o_bvalid && {o_bid, o_bresp} == b_prev_r))
  else $error("fj_icpt_wr: L2 B changed while stalled");

  a_dram_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !aw_hold_r || (o_dram_aw_valid && o_dram_aw == aw_prev_r))
  else $error("fj_icpt_wr: DRAM AW changed while stalled");

  a_dram_aw_allowed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_pick_valid || (i_clear[aw_idx] && (released_r[aw_idx] || i_release[aw_idx]) &&
      legal_r[aw_idx] && valid_r[aw_idx]))
  else $error("fj_icpt_wr: DRAM AW for a write that is held or not released");

  a_dram_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_dram_b_valid || (valid_r[dram_b_idx] && sent_r[dram_b_idx] && !done_r[dram_b_idx]))
  else $error("fj_icpt_wr: DRAM B for an entry with no write outstanding");

  a_release_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_release & ~(valid_r & ~released_r)) == '0)
  else $error("fj_icpt_wr: release for a write that is not waiting for one");

  a_free_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_aw_fire || o_free_any)
  else $error("fj_icpt_wr: AW accepted with a full table");
`endif

  // Only the low bits of the id name an entry, and the grants are used by index
  logic unused_bits;
  assign unused_bits = ^{i_dram_b.id, b_grant};

endmodule
