// =============================================================================
// fj_rr_arb.sv : round-robin arbiter
// =============================================================================

module fj_rr_arb #(
    parameter  int unsigned N     = 4,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [    N-1:0] i_req,
    input  logic             i_take,
    output logic [    N-1:0] o_grant,
    output logic [IDX_W-1:0] o_grant_idx
);

  // Requesters at or above the last winner plus one have priority
  logic [N-1:0] mask_r;
  logic [N-1:0] masked;
  logic [N-1:0] pool;

  assign masked  = i_req & mask_r;
  assign pool    = (masked != '0) ? masked : i_req;
  assign o_grant = pool & (~pool + 1'b1);

  always_comb begin
    o_grant_idx = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (o_grant[i]) o_grant_idx = o_grant_idx | IDX_W'(i);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) mask_r <= '1;
    else if (i_take && (i_req != '0)) mask_r <= ~((o_grant << 1) - 1'b1);
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FJ_ASSERT
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant))
  else $error("fj_rr_arb: grant not one-hot");

  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0)
  else $error("fj_rr_arb: grant without request");

  a_take_with_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_take && i_req == '0))
  else $error("fj_rr_arb: take without request");
`endif

endmodule
