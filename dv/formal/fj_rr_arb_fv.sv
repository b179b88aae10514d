// =============================================================================
// fj_rr_arb_fv.sv : formal properties of fj_rr_arb
// =============================================================================

module fj_rr_arb_fv #(
    parameter  int unsigned N      = 4,
    localparam int unsigned IDX_W  = (N > 1) ? $clog2(N) : 1,
    localparam int unsigned WAIT_W = $clog2(N + 1)
) (
    input logic         i_clk,
    input logic         i_rst_n,
    input logic [N-1:0] i_req,
    input logic         i_take
);

  localparam logic [WAIT_W-1:0] WAIT_LIMIT = WAIT_W'(N - 1);

  logic [    N-1:0] o_grant;
  logic [IDX_W-1:0] o_grant_idx;
  logic             take;

  fj_rr_arb #(
      .N(N)
  ) u_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_req),
      .i_take     (take),
      .o_grant    (o_grant),
      .o_grant_idx(o_grant_idx)
  );

  // The arbiter is only told to take when something is requested
  assign take = i_take && (i_req != '0);

  // ---------------------------------------------------------------------------
  // Waiting requesters
  // ---------------------------------------------------------------------------
  // wait_r counts the grants taken by others while a request is held.
  logic [N-1:0][WAIT_W-1:0] wait_r;
  logic [N-1:0]             grant_taken;

  assign grant_taken = take ? o_grant : '0;

  for (genvar r = 0; r < N; r++) begin : g_wait
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !i_req[r] || grant_taken[r]) wait_r[r] <= '0;
      else if (take && wait_r[r] != '1) wait_r[r] <= wait_r[r] + 1'b1;
    end
  end

  // Induction aid: the requester searched first and the distance to each
  // requester from there
  logic [IDX_W-1:0]             start;
  logic [    N-1:0][WAIT_W-1:0] distance;
  logic [    N-1:0]             mask_low;

  assign mask_low = ~u_arb.mask_r;

  always_comb begin
    start = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (u_arb.mask_r[i]) start = IDX_W'(i);
    end
  end

  for (genvar r = 0; r < N; r++) begin : g_distance
    assign distance[r] = WAIT_W'((r + N - int'(start)) % N);
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FORMAL
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  a_grant_onehot :
  assert property (@(posedge i_clk) !i_rst_n || ((o_grant & (o_grant - 1'b1)) == '0));
  a_grant_requested :
  assert property (@(posedge i_clk) !i_rst_n || ((o_grant & ~i_req) == '0));
  a_grant_any :
  assert property (@(posedge i_clk) !i_rst_n || ((i_req == '0) == (o_grant == '0)));
  a_grant_idx :
  assert property (@(posedge i_clk) !i_rst_n || (o_grant == '0) || (o_grant == (N'(1) << o_grant_idx)));
  a_mask_shape :
  assert property (@(posedge i_clk) !i_rst_n || ((mask_low & (mask_low + 1'b1)) == '0));

  for (genvar r = 0; r < N; r++) begin : g_fair
    a_fair :
    assert property (@(posedge i_clk) !i_rst_n || (wait_r[r] <= WAIT_LIMIT));
    a_fair_distance :
    assert property (@(posedge i_clk) !i_rst_n || !i_req[r] || (int'(wait_r[r]) + int'(distance[r]) <= N - 1));
  end

  c_longest_wait :
  cover property (@(posedge i_clk) i_rst_n && wait_r[N-1] == WAIT_LIMIT && grant_taken[N-1]);
`else
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant))
  else $error("fj_rr_arb_fv: grant not one-hot");

  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0)
  else $error("fj_rr_arb_fv: grant without request");

  a_grant_any :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_req != '0) |-> (o_grant != '0))
  else $error("fj_rr_arb_fv: request without grant");

  a_grant_idx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant != '0) |-> o_grant[o_grant_idx])
  else $error("fj_rr_arb_fv: index differs from grant");

  for (genvar r = 0; r < N; r++) begin : g_fair
    a_fair :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_req[r] && wait_r[r] == WAIT_LIMIT && take) |-> grant_taken[r])
    else $error("fj_rr_arb_fv: requester %0d passed over %0d times", r, N);
  end
`endif

endmodule
