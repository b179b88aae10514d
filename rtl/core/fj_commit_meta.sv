// =============================================================================
// fj_commit_meta.sv : metadata writers behind the commit controller
// =============================================================================

module fj_commit_meta
  import fj_cpr_pkg::*;
  import fj_commit_pkg::*;
#(
    parameter bit CONSOLIDATOR_EN = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    input cfg_t   i_cfg,
    input arena_t i_arena,

    // Node mover
    input  logic  i_node_start,
    input  slot_t i_node_slot,
    input  gen_t  i_node_gen,
    input  node_t i_node_int_count,
    input  node_t i_node_leaf_count,
    output logic  o_node_done,
    output logic  o_node_check_fail,
    output logic  o_node_mram_err,
    output logic  o_node_ready,

    // Superblock writer
    input  logic                  i_resume,
    input  logic  [         63:0] i_resume_seq,
    input  logic                  i_resume_slot,
    input  fpos_t                 i_resume_head,
    input  fpos_t                 i_resume_tail,
    input  mptr_t [RING_PTRS-1:0] i_resume_ring,
    input  logic                  i_resume_fetch,
    input  logic                  i_sb_scan,
    output logic                  o_sb_scan_done,
    input  logic                  i_sb_write,
    input  sb_t                   i_sb_image,
    input  logic                  i_sb_both,
    input  logic                  i_sb_retry,
    output logic                  o_sb_write_done,
    output logic                  o_sb_write_ok,
    output logic                  o_sb_good,
    output logic                  o_sb_bad,
    output logic                  o_sb_out_slot,
    output logic  [         63:0] o_sb_out_seq,
    output logic                  o_sb_ready,

    // Free list
    input  logic         i_fl_format,
    output logic         o_fl_format_done,
    output logic         o_alloc_valid,
    output mptr_t        o_alloc_ptr,
    output logic         o_alloc_exhausted,
    input  logic         i_alloc_take,
    output fpos_t        o_fl_head,
    input  logic         i_fl_head_reset,
    input  fpos_t        i_fl_head_value,
    input  fpos_t        i_limit,
    output logic  [31:0] o_free_places,
    input  logic         i_fl_flush,
    output fpos_t        o_fl_tail,
    output logic         o_fl_ret_idle,
    output logic         o_fl_ring_bad,
    output ma_t          o_fl_ring_bad_addr,
    output logic         o_fl_mram_err,

    // Consolidator
    input  step_e            i_step,
    input  logic             i_arena_found,
    output logic             o_step_end,
    output sb_use_e          o_step_use,
    output ctl_e             o_step_next,
    input  logic             i_merge_start,
    input  chain_ent_t       i_step_a,
    input  chain_ent_t       i_step_b,
    input  logic       [1:0] i_step_level,
    output logic             o_merge_done,
    output chain_ent_t       o_merge_result,
    output logic             o_merge_mram_err,
    output logic             o_merge_node_bad,
    output logic             o_fold_valid,
    input  logic             i_fold_ready,
    output fold_req_t        o_fold,
    input  logic             i_apply_lost,
    input  line_t            i_apply_lost_line,
    output logic             o_lost,
    output line_t            o_lost_line,

    // Returns from copier and apply engine
    input  logic  i_ret_valid,
    output logic  o_ret_ready,
    input  mptr_t i_ret_ptr,

    // MRAM client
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
    input  mem_r_t i_mram_r,

    // DRAM read client
    output logic   o_dram_ar_valid,
    input  logic   i_dram_ar_ready,
    output mem_a_t o_dram_ar,
    input  logic   i_dram_r_valid,
    input  mem_r_t i_dram_r
);

  localparam logic [1:0] DRAM_IID_COMMIT = 2'b11;
  localparam int unsigned SUBS = 4;

  logic              sub_rst_n;
  logic   [    63:0] sb_scan_seq;
  logic              fl_ret_valid;
  logic              fl_ret_ready;
  mptr_t             fl_ret_ptr;

  // ---------------------------------------------------------------------------
  // Node mover, superblocks and free list
  // ---------------------------------------------------------------------------
  logic   [SUBS-1:0] m_aw_valid;
  logic   [SUBS-1:0] m_aw_ready;
  mem_a_t [SUBS-1:0] m_aw;
  logic   [SUBS-1:0] m_w_valid;
  logic   [SUBS-1:0] m_w_ready;
  mem_w_t [SUBS-1:0] m_w;
  logic   [SUBS-1:0] m_b_valid;
  logic   [SUBS-1:0] m_ar_valid;
  logic   [SUBS-1:0] m_ar_ready;
  mem_a_t [SUBS-1:0] m_ar;
  logic   [SUBS-1:0] m_r_valid;
  mem_a_t            node_dram_ar;

  // Sub-units are cleared with the controller at the end of a stop
  assign sub_rst_n = i_rst_n && !i_clear;

  fj_commit_node u_node (
      .i_clk          (i_clk),
      .i_rst_n        (sub_rst_n),
      .i_cfg          (i_cfg),
      .i_start        (i_node_start),
      .i_slot         (i_node_slot),
      .i_arena        (i_arena),
      .i_gen          (i_node_gen),
      .i_int_count    (i_node_int_count),
      .i_leaf_count   (i_node_leaf_count),
      .o_done         (o_node_done),
      .o_check_fail   (o_node_check_fail),
      .o_mram_err     (o_node_mram_err),
      .o_ready        (o_node_ready),
      .o_dram_ar_valid(o_dram_ar_valid),
      .i_dram_ar_ready(i_dram_ar_ready),
      .o_dram_ar      (node_dram_ar),
      .i_dram_r_valid (i_dram_r_valid),
      .i_dram_r       (i_dram_r),
      .o_mram_aw_valid(m_aw_valid[0]),
      .i_mram_aw_ready(m_aw_ready[0]),
      .o_mram_aw      (m_aw[0]),
      .o_mram_w_valid (m_w_valid[0]),
      .i_mram_w_ready (m_w_ready[0]),
      .o_mram_w       (m_w[0]),
      .i_mram_b_valid (m_b_valid[0]),
      .i_mram_b       (i_mram_b)
  );

  always_comb begin
    o_dram_ar    = node_dram_ar;
    o_dram_ar.id = {DRAM_IID_COMMIT, node_dram_ar.id[3:0]};
  end

  assign m_ar_valid[0] = 1'b0;
  assign m_ar[0]       = '0;

  fj_commit_sb u_sb (
      .i_clk          (i_clk),
      .i_rst_n        (sub_rst_n),
      .i_scan         (i_sb_scan),
      .o_scan_done    (o_sb_scan_done),
      .o_scan_seq     (sb_scan_seq),
      .i_resume       (i_resume),
      .i_resume_seq   (i_resume_seq),
      .i_resume_slot  (i_resume_slot),
      .i_write        (i_sb_write),
      .i_sb           (i_sb_image),
      .i_both         (i_sb_both),
      .i_retry        (i_sb_retry),
      .o_write_done   (o_sb_write_done),
      .o_write_ok     (o_sb_write_ok),
      .o_good         (o_sb_good),
      .o_bad          (o_sb_bad),
      .o_out_slot     (o_sb_out_slot),
      .o_out_seq      (o_sb_out_seq),
      .o_ready        (o_sb_ready),
      .o_mram_aw_valid(m_aw_valid[1]),
      .i_mram_aw_ready(m_aw_ready[1]),
      .o_mram_aw      (m_aw[1]),
      .o_mram_w_valid (m_w_valid[1]),
      .i_mram_w_ready (m_w_ready[1]),
      .o_mram_w       (m_w[1]),
      .i_mram_b_valid (m_b_valid[1]),
      .i_mram_b       (i_mram_b),
      .o_mram_ar_valid(m_ar_valid[1]),
      .i_mram_ar_ready(m_ar_ready[1]),
      .o_mram_ar      (m_ar[1]),
      .i_mram_r_valid (m_r_valid[1]),
      .i_mram_r       (i_mram_r)
  );

  fj_freelist u_free (
      .i_clk            (i_clk),
      .i_rst_n          (sub_rst_n),
      .i_cfg            (i_cfg),
      .i_format         (i_fl_format),
      .o_format_done    (o_fl_format_done),
      .o_alloc_valid    (o_alloc_valid),
      .o_alloc_ptr      (o_alloc_ptr),
      .o_alloc_exhausted(o_alloc_exhausted),
      .i_alloc_take     (i_alloc_take),
      .o_head           (o_fl_head),
      .i_head_reset     (i_fl_head_reset || i_resume),
      .i_head_value     (i_resume ? i_resume_head : i_fl_head_value),
      .i_tail_load      (i_resume),
      .i_tail_value     (i_resume_tail),
      .i_tail_words     (i_resume_ring),
      .i_tail_fetch     (i_resume_fetch),
      .i_limit          (i_limit),
      .o_free_places    (o_free_places),
      .i_ret_valid      (fl_ret_valid),
      .o_ret_ready      (fl_ret_ready),
      .i_ret_ptr        (fl_ret_ptr),
      .i_ret_flush      (i_fl_flush),
      .o_tail           (o_fl_tail),
      .o_ret_idle       (o_fl_ret_idle),
      .o_ring_bad       (o_fl_ring_bad),
      .o_ring_bad_addr  (o_fl_ring_bad_addr),
      .o_mram_err       (o_fl_mram_err),
      .o_mram_aw_valid  (m_aw_valid[2]),
      .i_mram_aw_ready  (m_aw_ready[2]),
      .o_mram_aw        (m_aw[2]),
      .o_mram_w_valid   (m_w_valid[2]),
      .i_mram_w_ready   (m_w_ready[2]),
      .o_mram_w         (m_w[2]),
      .i_mram_b_valid   (m_b_valid[2]),
      .i_mram_b         (i_mram_b),
      .o_mram_ar_valid  (m_ar_valid[2]),
      .i_mram_ar_ready  (m_ar_ready[2]),
      .o_mram_ar        (m_ar[2]),
      .i_mram_r_valid   (m_r_valid[2]),
      .i_mram_r         (i_mram_r)
  );

  // ---------------------------------------------------------------------------
  // Consolidator
  // ---------------------------------------------------------------------------
  fj_commit_cons #(
      .CONSOLIDATOR_EN(CONSOLIDATOR_EN)
  ) u_cons (
      .i_clk            (i_clk),
      .i_rst_n          (sub_rst_n),
      .i_cfg            (i_cfg),
      .i_step           (i_step),
      .i_arena_found    (i_arena_found),
      .o_step_end       (o_step_end),
      .o_step_use       (o_step_use),
      .o_step_next      (o_step_next),
      .i_start          (i_merge_start),
      .i_entry_a        (i_step_a),
      .i_entry_b        (i_step_b),
      .i_arena          (i_arena),
      .i_level          (i_step_level),
      .o_done           (o_merge_done),
      .o_result         (o_merge_result),
      .o_mram_err       (o_merge_mram_err),
      .o_node_bad       (o_merge_node_bad),
      .o_fold_valid     (o_fold_valid),
      .i_fold_ready     (i_fold_ready),
      .o_fold           (o_fold),
      .i_apply_lost     (i_apply_lost),
      .i_apply_lost_line(i_apply_lost_line),
      .o_lost           (o_lost),
      .o_lost_line      (o_lost_line),
      .i_ret_valid      (i_ret_valid),
      .o_ret_ready      (o_ret_ready),
      .i_ret_ptr        (i_ret_ptr),
      .o_fl_ret_valid   (fl_ret_valid),
      .i_fl_ret_ready   (fl_ret_ready),
      .o_fl_ret_ptr     (fl_ret_ptr),
      .o_mram_aw_valid  (m_aw_valid[3]),
      .i_mram_aw_ready  (m_aw_ready[3]),
      .o_mram_aw        (m_aw[3]),
      .o_mram_w_valid   (m_w_valid[3]),
      .i_mram_w_ready   (m_w_ready[3]),
      .o_mram_w         (m_w[3]),
      .i_mram_b_valid   (m_b_valid[3]),
      .i_mram_b         (i_mram_b),
      .o_mram_ar_valid  (m_ar_valid[3]),
      .i_mram_ar_ready  (m_ar_ready[3]),
      .o_mram_ar        (m_ar[3]),
      .i_mram_r_valid   (m_r_valid[3]),
      .i_mram_r         (i_mram_r)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  fj_commit_mux #(
      .N(SUBS)
  ) u_mux (
      .i_clk     (i_clk),
      .i_rst_n   (sub_rst_n),
      .i_aw_valid(m_aw_valid),
      .o_aw_ready(m_aw_ready),
      .i_aw      (m_aw),
      .i_w_valid (m_w_valid),
      .o_w_ready (m_w_ready),
      .i_w       (m_w),
      .o_b_valid (m_b_valid),
      .i_ar_valid(m_ar_valid),
      .o_ar_ready(m_ar_ready),
      .i_ar      (m_ar),
      .o_r_valid (m_r_valid),
      .o_aw_valid(o_mram_aw_valid),
      .i_aw_ready(i_mram_aw_ready),
      .o_aw      (o_mram_aw),
      .o_w_valid (o_mram_w_valid),
      .i_w_ready (i_mram_w_ready),
      .o_w       (o_mram_w),
      .i_b_valid (i_mram_b_valid),
      .i_b       (i_mram_b),
      .o_ar_valid(o_mram_ar_valid),
      .i_ar_ready(i_mram_ar_ready),
      .o_ar      (o_mram_ar),
      .i_r_valid (i_mram_r_valid),
      .i_r       (i_mram_r)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Fields that this unit does not need
  logic unused_inputs;

  assign unused_inputs = ^{sb_scan_seq, m_r_valid[0], m_ar_ready[0]};

endmodule
