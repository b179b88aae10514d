// =============================================================================
// fj_skid.sv : registered skid buffer
// =============================================================================

module fj_skid #(
    parameter int unsigned WIDTH = 8
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_valid,
    output logic             o_ready,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_valid,
    input  logic             i_ready,
    output logic [WIDTH-1:0] o_data
);

  logic             out_valid_r;
  logic [WIDTH-1:0] out_data_r;
  logic             skid_valid_r;
  logic [WIDTH-1:0] skid_data_r;
  logic             accept;
  logic             out_free;

  assign o_ready  = !skid_valid_r;
  assign o_valid  = out_valid_r;
  assign o_data   = out_data_r;
  assign accept   = i_valid && !skid_valid_r;
  assign out_free = i_ready || !out_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r  <= 1'b0;
      skid_valid_r <= 1'b0;
    end else if (out_free) begin
      out_valid_r  <= skid_valid_r || accept;
      skid_valid_r <= 1'b0;
    end else if (accept) begin
      skid_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_free) out_data_r <= skid_valid_r ? skid_data_r : i_data;
    if (!out_free && accept) skid_data_r <= i_data;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FJ_ASSERT
  logic reset_seen_r;

  // The stall of the cycle before a one-cycle reset is not carried over it
  always_ff @(posedge i_clk) reset_seen_r <= !i_rst_n;

  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || reset_seen_r) !$past(
      o_valid && !i_ready
  ) || (o_valid && $stable(
      o_data
  )))
  else $error("fj_skid: output changed while stalled");

  a_skid_only_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(skid_valid_r && !out_valid_r))
  else $error("fj_skid: skid entry without output entry");
`endif

endmodule
