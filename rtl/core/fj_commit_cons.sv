// =============================================================================
// fj_commit_cons.sv : consolidation steps and consolidator port of the committer
// =============================================================================

module fj_commit_cons
  import fj_cpr_pkg::*;
  import fj_commit_pkg::*;
#(
    parameter bit CONSOLIDATOR_EN = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,

    input cfg_t i_cfg,

    // Step dispatch for the controller
    input  step_e   i_step,
    input  logic    i_arena_found,
    output logic    o_step_end,
    output sb_use_e o_step_use,
    output ctl_e    o_step_next,

    // Merge
    input  logic             i_start,
    input  chain_ent_t       i_entry_a,
    input  chain_ent_t       i_entry_b,
    input  arena_t           i_arena,
    input  logic       [1:0] i_level,
    output logic             o_done,
    output chain_ent_t       o_result,
    output logic             o_mram_err,
    output logic             o_node_bad,

    // Lost lines, merged with those of the apply engine
    output logic      o_fold_valid,
    input  logic      i_fold_ready,
    output fold_req_t o_fold,
    input  logic      i_apply_lost,
    input  line_t     i_apply_lost_line,
    output logic      o_lost,
    output line_t     o_lost_line,

    // Returns, merged with those of the copier and the apply engine
    input  logic  i_ret_valid,
    output logic  o_ret_ready,
    input  mptr_t i_ret_ptr,
    output logic  o_fl_ret_valid,
    input  logic  i_fl_ret_ready,
    output mptr_t o_fl_ret_ptr,

    // MRAM sub-client
    output logic   o_mram_aw_valid,
    input  logic   i_mram_aw_ready,
    output mem_a_t o_mram_aw,
    output logic   o_mram_w_valid,
    input  logic   i_mram_w_ready,
    output mem_w_t o_mram_w,
    input  logic   i_mram_b_valid,
    input  mem_b_t i_mram_b,
    output logic   o_mram_ar_valid,
    input  logic   i_mram_ar_ready,
    output mem_a_t o_mram_ar,
    input  logic   i_mram_r_valid,
    input  mem_r_t i_mram_r
);

  logic  merge_idle;
  logic  merge_lost;
  line_t merge_lost_line;
  logic  merge_ret_valid;
  logic  merge_ret_ready;
  mptr_t merge_ret_ptr;

  // ---------------------------------------------------------------------------
  // Step dispatch
  // ---------------------------------------------------------------------------
  // A merge waits in the idle state for a free arena, because arenas are
  // released only by superblocks of the other slot.
  always_comb begin
    o_step_end  = 1'b0;
    o_step_use  = SB_STEP;
    o_step_next = C_FLUSH;
    case (i_step)
      STEP_NONE: begin
        o_step_end  = 1'b1;
        o_step_next = C_IDLE;
      end
      STEP_HOUR_APPLY: o_step_use = SB_MARK;
      STEP_SECOND_MERGE, STEP_MINUTE_MERGE: begin
        o_step_next = ctl_e'((i_arena_found && merge_idle) ? C_MERGE : C_IDLE);
      end
      default: ;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Lost lines and returns
  // ---------------------------------------------------------------------------
  assign o_lost          = i_apply_lost || merge_lost;
  assign o_lost_line     = i_apply_lost ? i_apply_lost_line : merge_lost_line;

  // Copier and apply returns never meet a merge, they keep priority anyway
  assign o_fl_ret_valid  = i_ret_valid || merge_ret_valid;
  assign o_fl_ret_ptr    = i_ret_valid ? i_ret_ptr : merge_ret_ptr;
  assign o_ret_ready     = i_fl_ret_ready;
  assign merge_ret_ready = i_fl_ret_ready && !i_ret_valid;

  // ---------------------------------------------------------------------------
  // Consolidator
  // ---------------------------------------------------------------------------
  if (CONSOLIDATOR_EN) begin : g_consol
    fj_consol u_consol (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_cfg          (i_cfg),
        .i_start        (i_start),
        .i_entry_a      (i_entry_a),
        .i_entry_b      (i_entry_b),
        .i_arena        (i_arena),
        .i_level        (i_level),
        .o_done         (o_done),
        .o_result       (o_result),
        .o_mram_err     (o_mram_err),
        .o_node_bad     (o_node_bad),
        .o_fold_valid   (o_fold_valid),
        .i_fold_ready   (i_fold_ready),
        .o_fold         (o_fold),
        .o_lost         (merge_lost),
        .o_lost_line    (merge_lost_line),
        .o_ret_valid    (merge_ret_valid),
        .i_ret_ready    (merge_ret_ready),
        .o_ret_ptr      (merge_ret_ptr),
        .o_mram_aw_valid(o_mram_aw_valid),
        .i_mram_aw_ready(i_mram_aw_ready),
        .o_mram_aw      (o_mram_aw),
        .o_mram_w_valid (o_mram_w_valid),
        .i_mram_w_ready (i_mram_w_ready),
        .o_mram_w       (o_mram_w),
        .i_mram_b_valid (i_mram_b_valid),
        .i_mram_b       (i_mram_b),
        .o_mram_ar_valid(o_mram_ar_valid),
        .i_mram_ar_ready(i_mram_ar_ready),
        .o_mram_ar      (o_mram_ar),
        .i_mram_r_valid (i_mram_r_valid),
        .i_mram_r       (i_mram_r),
        .o_idle         (merge_idle)
    );
  end else begin : g_no_consol
    assign o_done          = 1'b0;
    assign o_result        = '0;
    assign o_mram_err      = 1'b0;
    assign o_node_bad      = 1'b0;
    assign o_fold_valid    = 1'b0;
    assign o_fold          = '0;
    assign merge_lost      = 1'b0;
    assign merge_lost_line = '0;
    assign merge_ret_valid = 1'b0;
    assign merge_ret_ptr   = '0;
    assign o_mram_aw_valid = 1'b0;
    assign o_mram_aw       = '0;
    assign o_mram_w_valid  = 1'b0;
    assign o_mram_w        = '0;
    assign o_mram_ar_valid = 1'b0;
    assign o_mram_ar       = '0;
    assign merge_idle      = 1'b1;

    // Inputs that this build does not need
    logic unused_inputs;

    assign unused_inputs = ^{
      i_clk,
      i_rst_n,
      i_cfg,
      i_start,
      i_entry_a,
      i_entry_b,
      i_arena,
      i_level,
      i_fold_ready,
      merge_ret_ready,
      i_mram_aw_ready,
      i_mram_w_ready,
      i_mram_b_valid,
      i_mram_b,
      i_mram_ar_ready,
      i_mram_r_valid,
      i_mram_r
    };
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FJ_ASSERT
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> merge_idle)
  else $error("fj_commit_cons: merge started while the consolidator is busy");

  a_one_return :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_ret_valid && merge_ret_valid))
  else $error("fj_commit_cons: merge return beside a copier or apply return");

  a_one_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_apply_lost && merge_lost))
  else $error("fj_commit_cons: merge and apply report a lost line at once");
`endif

endmodule
