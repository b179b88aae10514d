// =============================================================================
// fj_restore_ar.sv : MRAM read merge and read data steering
// =============================================================================

module fj_restore_ar
  import fj_cpr_pkg::*;
  import fj_restore_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Sources: superblock, walk, leaf, line
    input  logic   [3:0] i_req,
    output logic   [3:0] o_grant,
    input  mem_a_t [3:0] i_ar,

    // MRAM client
    output logic   o_ar_valid,
    input  logic   i_ar_ready,
    output mem_a_t o_ar,
    input  logic   i_r_valid,
    input  mem_r_t i_r,

    // Read data valid per stream
    output logic o_r_sb,
    output logic o_r_int,
    output logic o_r_leaf,
    output logic o_r_line
);

  // A stalled request keeps its source
  logic   [3:0] pick;
  logic         take;
  mem_a_t       pick_ar;
  logic         ar_valid_r;
  mem_a_t       ar_r;

  // The request leaves from a register, because the MRAM port budget leaves
  // no room for the arbitration after a unit's own request logic
  assign pick = i_req & ~(i_req - 4'd1);
  assign take = !ar_valid_r || i_ar_ready;

  always_comb begin
    pick_ar = i_ar[3];
    for (int k = 2; k >= 0; k--) begin
      if (pick[k]) pick_ar = i_ar[k];
    end
  end

  assign o_grant = pick & {4{take}};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) ar_valid_r <= 1'b0;
    else if (take) ar_valid_r <= (i_req != '0);
  end

  always_ff @(posedge i_clk) begin
    if (take && (i_req != '0)) ar_r <= pick_ar;
  end

  assign o_ar_valid = ar_valid_r;
  assign o_ar       = ar_r;

  // Each stream has its own IID, line slots have bit 5 clear
  assign o_r_sb     = i_r_valid && (i_r.id == IID_SB);
  assign o_r_int    = i_r_valid && (i_r.id == IID_INT);
  assign o_r_leaf   = i_r_valid && (i_r.id == IID_LEAF);
  assign o_r_line   = i_r_valid && !i_r.id[IID_STREAM];

  logic unused_r;

  assign unused_r = ^{i_r.data, i_r.resp, i_r.last};

`ifdef FJ_ASSERT
  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_ar_valid && !i_ar_ready) |=> (o_ar_valid && $stable(
      o_ar
  )))
  else $error("fj_restore_ar: MRAM AR changed while stalled");

  a_r_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_r_valid |-> (o_r_sb || o_r_int || o_r_leaf || o_r_line))
  else $error("fj_restore_ar: read data with an unknown IID");
`endif

endmodule
