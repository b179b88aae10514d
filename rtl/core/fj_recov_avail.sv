// =============================================================================
// fj_recov_avail.sv : rollback depths available from the segment table
// =============================================================================

module fj_recov_avail
  import fj_cpr_pkg::*;
  import fj_recov_pkg::*;
#(
    parameter  bit          REDO_EN   = 1'b1,
    localparam int unsigned SEG_CNT_W = $clog2(RETAINED + 1)
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic [          6:0] i_redo_ratio,
    // verilator lint_off UNUSEDSIGNAL
    // Only the abort flags and the interval numbers are used here.
    input  seg_t [ RETAINED-1:0] i_seg,
    // verilator lint_on UNUSEDSIGNAL
    input  logic [SEG_CNT_W-1:0] i_seg_count,
    input  gin_t                 i_gin,
    input  gin_t                 i_prev_gin,
    output logic [ RETAINED-1:0] o_depth_ok,
    output logic [SEG_CNT_W-1:0] o_retained
);

  logic [RETAINED-1:0] depth_ok;
  logic [RETAINED-1:0] seg_aborted;
  logic                mark_due;
  logic [RETAINED-1:0] depth_aborted;
  logic [RETAINED-1:0] seg_early;
  logic [RETAINED-1:0] depth_early;
  logic [ SEG_CNT_W:0] depth_count;

  // Intervals that began before the previous redo boundary. A rollback to one
  // of them would cross a second boundary, whose committed trie the chain
  // would keep, so these depths are never offered.
  for (genvar k = 0; k < RETAINED; k++) begin : g_aborted
    assign seg_aborted[k] = i_seg[k].aborted;
    assign seg_early[k]   = REDO_EN && (i_seg[k].gin < i_prev_gin);
  end

  // The new interval counts as depth 1 from the advance, but the writer opens
  // its segment only when the mark arrives. Until then the table is read one
  // place deeper, so the retained count does not lag the advance.
  assign mark_due = (i_seg_count != '0) && (i_gin != i_seg[0].gin);

  always_comb begin
    if (mark_due) begin
      depth_aborted = {seg_aborted[RETAINED-2:0], 1'b0};
      depth_early   = {seg_early[RETAINED-2:0], 1'b0};
      depth_count   = {1'b0, i_seg_count} + 1'b1;
    end else begin
      depth_aborted = seg_aborted;
      depth_early   = seg_early;
      depth_count   = {1'b0, i_seg_count};
    end
  end

  always_comb begin
    logic clean;
    clean = 1'b1;
    for (int d = 1; d <= RETAINED; d++) begin
      clean = clean && !depth_aborted[d-1] && !depth_early[d-1];
      depth_ok[d-1] = clean && ((SEG_CNT_W + 1)'(d) <= depth_count) && (7'(d) <= i_redo_ratio);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_depth_ok <= '0;
      o_retained <= '0;
    end else begin
      o_depth_ok <= depth_ok;
      o_retained <= '0;
      for (int d = 0; d < RETAINED; d++) begin
        if (depth_ok[d]) o_retained <= SEG_CNT_W'(d + 1);
      end
    end
  end

endmodule
