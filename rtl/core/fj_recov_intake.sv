// =============================================================================
// fj_recov_intake.sv : error line edge capture and selection
// =============================================================================

module fj_recov_intake
  import fj_cpr_pkg::*;
#(
    localparam int unsigned LINE_IDX_W = $clog2(ERR_LINES)
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic       [  ERR_LINES-1:0] i_err_valid,
    input  logic       [2*ERR_LINES-1:0] i_err_class,
    input  logic       [  ERR_LINES-1:0] i_err_mask,
    output logic                         o_valid,
    input  logic                         i_take,
    output logic       [ LINE_IDX_W-1:0] o_line,
    output err_class_e                   o_class
);

  logic       [ ERR_LINES-1:0] valid_prev_r;
  logic       [ ERR_LINES-1:0] pending_r;
  err_class_e                  class_r      [  ERR_LINES];
  logic       [ ERR_LINES-1:0] rise;
  logic       [ ERR_LINES-1:0] by_class     [ERR_CLASSES];
  logic       [ ERR_LINES-1:0] pick;
  err_class_e                  top_class;
  logic       [LINE_IDX_W-1:0] sel_line;

  assign rise = i_err_valid & ~valid_prev_r & i_err_mask;

  // ---------------------------------------------------------------------------
  // Selection
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int c = 0; c < ERR_CLASSES; c++) begin
      for (int l = 0; l < ERR_LINES; l++) begin
        by_class[c][l] = pending_r[l] && (class_r[l] == err_class_e'(c));
      end
    end

    top_class = CLASS_LOCKSTEP;
    for (int c = 0; c < ERR_CLASSES; c++) begin
      if (by_class[c] != '0) top_class = err_class_e'(c);
    end
    pick = by_class[top_class];

    sel_line = '0;
    for (int l = ERR_LINES - 1; l >= 0; l--) begin
      if (pick[l]) sel_line = LINE_IDX_W'(l);
    end
  end

  assign o_valid = (pending_r != '0);
  assign o_line  = sel_line;
  assign o_class = top_class;

  // ---------------------------------------------------------------------------
  // Pending events
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_prev_r <= '0;
      pending_r    <= '0;
      for (int l = 0; l < ERR_LINES; l++) class_r[l] <= CLASS_LOCKSTEP;
    end else begin
      valid_prev_r <= i_err_valid;
      for (int l = 0; l < ERR_LINES; l++) begin
        if (rise[l]) begin
          pending_r[l] <= 1'b1;
          if (!pending_r[l] || (i_take && (sel_line == LINE_IDX_W'(l))) ||
              (i_err_class[2*l+:2] > class_r[l])) begin
            class_r[l] <= err_class_e'(i_err_class[2*l+:2]);
          end
        end else if (i_take && (sel_line == LINE_IDX_W'(l))) begin
          pending_r[l] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FJ_ASSERT
  a_take_when_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_take && !o_valid))
  else $error("fj_recov_intake: take with nothing pending");

  a_pick_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_valid || pending_r[sel_line])
  else $error("fj_recov_intake: selected line not pending");
`endif

endmodule
