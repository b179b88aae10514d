// =============================================================================
// fj_cpr_redo.sv : redo checkpoint cluster
// =============================================================================

module fj_cpr_redo
  import fj_cpr_pkg::*;
  import fj_copier_pkg::*;
#(
    localparam int unsigned N_MCLI = 3
) (
    input logic i_clk,
    input logic i_rst_n,

    input  cfg_t i_cfg,
    input  logic i_enable,
    input  logic i_start,
    output logic o_start_done,
    output logic o_start_fail,

    // Scheduler
    input  logic i_redo_boundary,
    input  gen_t i_gen,
    input  logic i_mid,
    input  logic i_overrun,
    output logic o_hold_commit,
    output logic o_hold_job,
    output logic o_force_redo,

    // Trie walker
    input  logic       i_prev_valid,
    input  slot_t      i_prev_slot,
    input  gen_t       i_prev_gen,
    input  node_t      i_prev_int_count,
    input  node_t      i_prev_leaf_count,
    input  logic       i_prev_synced,
    output logic       o_fwd_done,
    output logic       o_prev_drop,
    input  logic       i_trie_lost,
    output logic       o_alloc_valid,
    output mptr_t      o_alloc_ptr,
    output logic       o_alloc_exhausted,
    input  logic       i_alloc_take,
    output logic       o_pclaim_valid,
    input  logic       i_pclaim_ready,
    output line_t      o_pclaim_line,
    output claim_tag_t o_pclaim_tag,
    input  logic       i_pclaim_rsp_valid,
    input  claim_rsp_t i_pclaim_rsp,
    output logic       o_fold_valid,
    input  logic       i_fold_ready,
    output fold_req_t  o_fold,

    // Interceptor claims
    output logic                     o_claim_valid,
    input  logic                     i_claim_ready,
    output claim_tag_t               o_claim_tag,
    output line_t                    o_claim_line,
    input  logic [CLAIM_ENTRIES-1:0] i_claim_granted,
    output logic                     o_claim_drop_valid,
    output claim_tag_t               o_claim_drop_tag,

    // Undo-log writer forwards
    input logic i_fwd_idle,
    input logic i_fwd_err,
    input logic i_fwd_exhausted,

    // Rollback across a redo boundary
    input  logic i_rb_cross,
    output logic o_rb_cross_done,
    input  logic i_rb_folded,

    // Status, events and counters
    output logic     [15:0] o_redo_status,
    output logic     [63:0] o_sb_seq,
    output logic     [31:0] o_redo_gen,
    output logic     [31:0] o_free_places,
    output logic            o_ev_valid,
    input  logic            i_ev_ready,
    output log_ent_t        o_ev,
    output logic            o_irq_commit,
    output logic            o_irq_abort,
    output logic            o_irq_point_lost,
    output logic            o_cnt_commit,
    output logic            o_cnt_abort,
    output logic            o_cnt_ring_bad,
    output logic            o_cnt_copied,

    // DRAM read client, on the recovery source with IID[5] set
    output logic   o_dram_ar_valid,
    input  logic   i_dram_ar_ready,
    output mem_a_t o_dram_ar,
    input  logic   i_dram_r_valid,
    input  mem_r_t i_dram_r,

    // MRAM clients: copier, committer and base apply
    output logic   [N_MCLI-1:0] o_mram_aw_valid,
    input  logic   [N_MCLI-1:0] i_mram_aw_ready,
    output mem_a_t [N_MCLI-1:0] o_mram_aw,
    output logic   [N_MCLI-1:0] o_mram_w_valid,
    input  logic   [N_MCLI-1:0] i_mram_w_ready,
    output mem_w_t [N_MCLI-1:0] o_mram_w,
    input  logic   [N_MCLI-1:0] i_mram_b_valid,
    input  mem_b_t              i_mram_b,
    output logic   [N_MCLI-1:0] o_mram_ar_valid,
    input  logic   [N_MCLI-1:0] i_mram_ar_ready,
    output mem_a_t [N_MCLI-1:0] o_mram_ar,
    input  logic   [N_MCLI-1:0] i_mram_r_valid,
    input  mem_r_t              i_mram_r,

    output logic o_idle
);

  localparam int unsigned CLI_COPY = 0;
  localparam int unsigned CLI_COMMIT = 1;
  localparam int unsigned CLI_BASE = 2;
  localparam logic [1:0] IID_HI_COPY = 2'b10;
  localparam logic [1:0] IID_HI_COMMIT = 2'b11;

  // ---------------------------------------------------------------------------
  // Job and status signals
  // ---------------------------------------------------------------------------
  logic       cjob_valid;
  logic       cjob_ready;
  copy_job_t  cjob;
  logic       cjob_done;
  copy_stat_e cjob_status;
  logic       cabort;

  logic       apply_start;
  chain_ent_t apply_entry;
  logic       apply_base_valid;
  logic       apply_base_area;
  logic       apply_done;
  logic       apply_mram_err;
  logic       apply_node_bad;
  logic       apply_lost;
  line_t      apply_lost_line;

  logic       copy_fold_valid;
  fold_req_t  copy_fold;
  logic       apply_fold_valid;
  fold_req_t  apply_fold;
  logic       copy_ret_valid;
  mptr_t      copy_ret_ptr;
  logic       apply_ret_valid;
  mptr_t      apply_ret_ptr;
  logic       ret_ready;

  logic       copy_idle;
  logic       commit_idle;
  logic       apply_idle;

  // DRAM read clients before the merge
  logic       copy_ar_valid;
  logic       copy_ar_ready;
  mem_a_t     copy_ar;
  logic       commit_ar_valid;
  logic       commit_ar_ready;
  mem_a_t     commit_ar;

  // ---------------------------------------------------------------------------
  // Redo copier
  // ---------------------------------------------------------------------------
  fj_copier u_copier (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (i_cfg),
      .i_job_valid       (cjob_valid),
      .o_job_ready       (cjob_ready),
      .i_job             (cjob),
      .o_job_done        (cjob_done),
      .o_job_status      (cjob_status),
      .i_abort           (cabort),
      .o_claim_valid     (o_claim_valid),
      .i_claim_ready     (i_claim_ready),
      .o_claim_tag       (o_claim_tag),
      .o_claim_line      (o_claim_line),
      .i_claim_granted   (i_claim_granted),
      .o_claim_drop_valid(o_claim_drop_valid),
      .o_claim_drop_tag  (o_claim_drop_tag),
      .o_pclaim_valid    (o_pclaim_valid),
      .i_pclaim_ready    (i_pclaim_ready),
      .o_pclaim_line     (o_pclaim_line),
      .o_pclaim_tag      (o_pclaim_tag),
      .i_pclaim_rsp_valid(i_pclaim_rsp_valid),
      .i_pclaim_rsp      (i_pclaim_rsp),
      .o_fold_valid      (copy_fold_valid),
      .i_fold_ready      (i_fold_ready),
      .o_fold            (copy_fold),
      .o_ret_valid       (copy_ret_valid),
      .i_ret_ready       (ret_ready),
      .o_ret_ptr         (copy_ret_ptr),
      .o_dram_ar_valid   (copy_ar_valid),
      .i_dram_ar_ready   (copy_ar_ready),
      .o_dram_ar         (copy_ar),
      .i_dram_r_valid    (i_dram_r_valid && (i_dram_r.id[5:4] == IID_HI_COPY)),
      .i_dram_r          (i_dram_r),
      .o_mram_aw_valid   (o_mram_aw_valid[CLI_COPY]),
      .i_mram_aw_ready   (i_mram_aw_ready[CLI_COPY]),
      .o_mram_aw         (o_mram_aw[CLI_COPY]),
      .o_mram_w_valid    (o_mram_w_valid[CLI_COPY]),
      .i_mram_w_ready    (i_mram_w_ready[CLI_COPY]),
      .o_mram_w          (o_mram_w[CLI_COPY]),
      .i_mram_b_valid    (i_mram_b_valid[CLI_COPY]),
      .i_mram_b          (i_mram_b),
      .o_mram_ar_valid   (o_mram_ar_valid[CLI_COPY]),
      .i_mram_ar_ready   (i_mram_ar_ready[CLI_COPY]),
      .o_mram_ar         (o_mram_ar[CLI_COPY]),
      .i_mram_r_valid    (i_mram_r_valid[CLI_COPY]),
      .i_mram_r          (i_mram_r),
      .o_idle            (copy_idle),
      .o_cnt_copied      (o_cnt_copied)
  );

  // ---------------------------------------------------------------------------
  // Commit controller, node mover, superblocks and free list
  // ---------------------------------------------------------------------------
  fj_commit u_commit (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (i_cfg),
      .i_enable          (i_enable),
      .i_start           (i_start),
      .o_start_done      (o_start_done),
      .o_start_fail      (o_start_fail),
      .i_redo_boundary   (i_redo_boundary),
      .i_gen             (i_gen),
      .i_mid             (i_mid),
      .o_hold_commit     (o_hold_commit),
      .o_hold_job        (o_hold_job),
      .i_overrun         (i_overrun),
      .o_force_redo      (o_force_redo),
      .i_prev_valid      (i_prev_valid),
      .i_prev_slot       (i_prev_slot),
      .i_prev_gen        (i_prev_gen),
      .i_prev_int_count  (i_prev_int_count),
      .i_prev_leaf_count (i_prev_leaf_count),
      .i_prev_synced     (i_prev_synced),
      .o_fwd_done        (o_fwd_done),
      .o_prev_drop       (o_prev_drop),
      .i_trie_lost       (i_trie_lost),
      .o_alloc_valid     (o_alloc_valid),
      .o_alloc_ptr       (o_alloc_ptr),
      .o_alloc_exhausted (o_alloc_exhausted),
      .i_alloc_take      (i_alloc_take),
      .o_cjob_valid      (cjob_valid),
      .i_cjob_ready      (cjob_ready),
      .o_cjob            (cjob),
      .i_cjob_done       (cjob_done),
      .i_cjob_status     (cjob_status),
      .o_cabort          (cabort),
      .o_apply_start     (apply_start),
      .o_apply_entry     (apply_entry),
      .o_apply_base_valid(apply_base_valid),
      .o_apply_base_area (apply_base_area),
      .i_apply_done      (apply_done),
      .i_apply_mram_err  (apply_mram_err),
      .i_apply_node_bad  (apply_node_bad),
      .i_apply_lost      (apply_lost),
      .i_apply_lost_line (apply_lost_line),
      .i_ret_valid       (copy_ret_valid || apply_ret_valid),
      .o_ret_ready       (ret_ready),
      .i_ret_ptr         (copy_ret_valid ? copy_ret_ptr : apply_ret_ptr),
      .i_fwd_idle        (i_fwd_idle),
      .i_fwd_err         (i_fwd_err),
      .i_fwd_exhausted   (i_fwd_exhausted),
      .i_rb_cross        (i_rb_cross),
      .o_rb_cross_done   (o_rb_cross_done),
      .i_rb_done         (i_rb_folded),
      .o_redo_status     (o_redo_status),
      .o_sb_seq          (o_sb_seq),
      .o_redo_gen        (o_redo_gen),
      .o_free_places     (o_free_places),
      .o_ev_valid        (o_ev_valid),
      .i_ev_ready        (i_ev_ready),
      .o_ev              (o_ev),
      .o_irq_commit      (o_irq_commit),
      .o_irq_abort       (o_irq_abort),
      .o_irq_point_lost  (o_irq_point_lost),
      .o_cnt_commit      (o_cnt_commit),
      .o_cnt_abort       (o_cnt_abort),
      .o_cnt_ring_bad    (o_cnt_ring_bad),
      .o_mram_aw_valid   (o_mram_aw_valid[CLI_COMMIT]),
      .i_mram_aw_ready   (i_mram_aw_ready[CLI_COMMIT]),
      .o_mram_aw         (o_mram_aw[CLI_COMMIT]),
      .o_mram_w_valid    (o_mram_w_valid[CLI_COMMIT]),
      .i_mram_w_ready    (i_mram_w_ready[CLI_COMMIT]),
      .o_mram_w          (o_mram_w[CLI_COMMIT]),
      .i_mram_b_valid    (i_mram_b_valid[CLI_COMMIT]),
      .i_mram_b          (i_mram_b),
      .o_mram_ar_valid   (o_mram_ar_valid[CLI_COMMIT]),
      .i_mram_ar_ready   (i_mram_ar_ready[CLI_COMMIT]),
      .o_mram_ar         (o_mram_ar[CLI_COMMIT]),
      .i_mram_r_valid    (i_mram_r_valid[CLI_COMMIT]),
      .i_mram_r          (i_mram_r),
      .o_dram_ar_valid   (commit_ar_valid),
      .i_dram_ar_ready   (commit_ar_ready),
      .o_dram_ar         (commit_ar),
      .i_dram_r_valid    (i_dram_r_valid && (i_dram_r.id[5:4] == IID_HI_COMMIT)),
      .i_dram_r          (i_dram_r),
      .o_idle            (commit_idle)
  );

  // ---------------------------------------------------------------------------
  // Base apply engine
  // ---------------------------------------------------------------------------
  fj_apply u_apply (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (i_cfg),
      .i_start        (apply_start),
      .i_entry        (apply_entry),
      .i_base_valid   (apply_base_valid),
      .i_base_area    (apply_base_area),
      .o_done         (apply_done),
      .o_mram_err     (apply_mram_err),
      .o_node_bad     (apply_node_bad),
      .o_fold_valid   (apply_fold_valid),
      .i_fold_ready   (i_fold_ready && !copy_fold_valid),
      .o_fold         (apply_fold),
      .o_lost         (apply_lost),
      .o_lost_line    (apply_lost_line),
      .o_ret_valid    (apply_ret_valid),
      .i_ret_ready    (ret_ready && !copy_ret_valid),
      .o_ret_ptr      (apply_ret_ptr),
      .o_mram_aw_valid(o_mram_aw_valid[CLI_BASE]),
      .i_mram_aw_ready(i_mram_aw_ready[CLI_BASE]),
      .o_mram_aw      (o_mram_aw[CLI_BASE]),
      .o_mram_w_valid (o_mram_w_valid[CLI_BASE]),
      .i_mram_w_ready (i_mram_w_ready[CLI_BASE]),
      .o_mram_w       (o_mram_w[CLI_BASE]),
      .i_mram_b_valid (i_mram_b_valid[CLI_BASE]),
      .i_mram_b       (i_mram_b),
      .o_mram_ar_valid(o_mram_ar_valid[CLI_BASE]),
      .i_mram_ar_ready(i_mram_ar_ready[CLI_BASE]),
      .o_mram_ar      (o_mram_ar[CLI_BASE]),
      .i_mram_r_valid (i_mram_r_valid[CLI_BASE]),
      .i_mram_r       (i_mram_r),
      .o_idle         (apply_idle)
  );

  // ---------------------------------------------------------------------------
  // Fold and return merges
  // ---------------------------------------------------------------------------
  // The commit controller runs one job at a time, so the copier and the apply
  // engine never offer a fold or a return together; the copier still wins.
  assign o_fold_valid = copy_fold_valid || apply_fold_valid;
  assign o_fold       = copy_fold_valid ? copy_fold : apply_fold;

  // ---------------------------------------------------------------------------
  // DRAM read merge
  // ---------------------------------------------------------------------------
  // The grant is held while an address waits, so the offered request never
  // changes before it is taken.
  logic grant_commit_r;
  logic grant_commit;
  logic ar_busy_r;

  always_comb begin
    if (ar_busy_r) grant_commit = grant_commit_r;
    else if (copy_ar_valid && commit_ar_valid) grant_commit = !grant_commit_r;
    else grant_commit = commit_ar_valid;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grant_commit_r <= 1'b0;
      ar_busy_r      <= 1'b0;
    end else begin
      if (o_dram_ar_valid) grant_commit_r <= grant_commit;
      ar_busy_r <= o_dram_ar_valid && !i_dram_ar_ready;
    end
  end

  always_comb begin
    o_dram_ar_valid = grant_commit ? commit_ar_valid : copy_ar_valid;
    o_dram_ar       = grant_commit ? commit_ar : copy_ar;
    o_dram_ar.id[5:4] = grant_commit ? IID_HI_COMMIT : IID_HI_COPY;
  end

  assign copy_ar_ready   = i_dram_ar_ready && !grant_commit;
  assign commit_ar_ready = i_dram_ar_ready && grant_commit;

  assign o_idle = copy_idle && commit_idle && apply_idle;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FJ_ASSERT
  a_one_folder :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(copy_fold_valid && apply_fold_valid))
  else $error("fj_cpr_redo: copier and apply engine fold at once");

  a_one_returner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(copy_ret_valid && apply_ret_valid))
  else $error("fj_cpr_redo: copier and apply engine return at once");

  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_dram_ar_valid && !i_dram_ar_ready) |=> (o_dram_ar_valid && $stable(
      o_dram_ar
  )))
  else $error("fj_cpr_redo: DRAM AR changed while stalled");
`endif

endmodule
