// =============================================================================
// fj_cpr_redo.sv : redo copier, committer and base apply
// =============================================================================

module fj_cpr_redo
  import fj_cpr_pkg::*;
  import fj_copier_pkg::*;
#(
    parameter bit CONSOLIDATOR_EN = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Control
    input  cfg_t i_cfg,
    input  logic i_enable,
    input  logic i_start,
    output logic o_start_done,
    output logic o_start_fail,
    input  logic i_restore,
    output logic o_busy,
    output logic o_mram_idle,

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
    input  logic       i_prev_flushed,
    output logic       o_fwd_done,
    output logic       o_prev_drop,
    input  logic       i_trie_lost,
    input  logic       i_trie_lost_level,
    output logic       o_alloc_valid,
    output mptr_t      o_alloc_ptr,
    output logic       o_alloc_exhausted,
    input  logic       i_alloc_take,
    output logic       o_alloc_reset,
    output logic       o_pclaim_valid,
    input  logic       i_pclaim_ready,
    output line_t      o_pclaim_line,
    output claim_tag_t o_pclaim_tag,
    input  logic       i_pclaim_rsp_valid,
    input  claim_rsp_t i_pclaim_rsp,
    output logic       o_scan_valid,
    input  logic       i_scan_ready,
    output scan_req_t  o_scan,
    output logic       o_fold_valid,
    input  logic       i_fold_ready,
    output fold_req_t  o_fold,
    input  logic       i_write_busy,

    // Interceptor claims
    output logic                           o_claim_valid,
    input  logic                           i_claim_ready,
    output claim_tag_t                     o_claim_tag,
    output line_t                          o_claim_line,
    input  logic       [CLAIM_ENTRIES-1:0] i_claim_granted,
    output logic                           o_claim_drop_valid,
    output claim_tag_t                     o_claim_drop_tag,

    // Forwards of the undo-log writer
    input logic i_fwd_idle,
    input logic i_fwd_err,
    input logic i_fwd_exhausted,

    // Rollback across a redo boundary
    input  logic i_rb_cross,
    output logic o_rb_cross_done,
    input  logic i_rb_folded,

    // Restore engine
    input logic                  i_rs_start,
    input logic                  i_rs_done,
    input logic                  i_rs_ok,
    input sb_t                   i_rs_new_sb,
    input logic                  i_rs_new_slot,
    input mptr_t [RING_PTRS-1:0] i_rs_tail_words,

    // Status, events and counters
    output logic     [15:0] o_redo_status,
    output logic     [63:0] o_sb_seq,
    output logic     [31:0] o_redo_gen,
    output logic     [31:0] o_free_places,
    output logic            o_ev_valid,
    output log_ent_t        o_ev,
    output logic            o_irq_commit,
    output logic            o_irq_abort,
    output logic            o_irq_point_lost,
    output logic            o_cnt_commit,
    output logic            o_cnt_abort,
    output logic            o_cnt_ring_bad,
    output logic            o_cnt_copied,

    // DRAM reads of the copier and the committer
    output logic   o_dram_ar_valid,
    input  logic   i_dram_ar_ready,
    output mem_a_t o_dram_ar,
    input  logic   i_dram_r_valid,
    input  mem_r_t i_dram_r,

    // MRAM master control
    output logic o_mram_stop,
    input  logic i_mram_idle,

    // MRAM client of the copier
    output logic   o_copy_aw_valid,
    input  logic   i_copy_aw_ready,
    output mem_a_t o_copy_aw,
    output logic   o_copy_w_valid,
    input  logic   i_copy_w_ready,
    output mem_w_t o_copy_w,
    input  logic   i_copy_b_valid,
    output logic   o_copy_ar_valid,
    input  logic   i_copy_ar_ready,
    output mem_a_t o_copy_ar,
    input  logic   i_copy_r_valid,

    // MRAM client of the committer
    output logic   o_commit_aw_valid,
    input  logic   i_commit_aw_ready,
    output mem_a_t o_commit_aw,
    output logic   o_commit_w_valid,
    input  logic   i_commit_w_ready,
    output mem_w_t o_commit_w,
    input  logic   i_commit_b_valid,
    output logic   o_commit_ar_valid,
    input  logic   i_commit_ar_ready,
    output mem_a_t o_commit_ar,
    input  logic   i_commit_r_valid,

    // MRAM client of the base apply engine
    output logic   o_base_aw_valid,
    input  logic   i_base_aw_ready,
    output mem_a_t o_base_aw,
    output logic   o_base_w_valid,
    input  logic   i_base_w_ready,
    output mem_w_t o_base_w,
    input  logic   i_base_b_valid,
    output logic   o_base_ar_valid,
    input  logic   i_base_ar_ready,
    output mem_a_t o_base_ar,
    input  logic   i_base_r_valid,

    // MRAM responses
    input mem_b_t i_mram_b,
    input mem_r_t i_mram_r
);

  localparam int unsigned OPEN_W = 8;
  localparam int unsigned CLAIMS = 2 ** CLAIM_TAG_W;
  localparam int unsigned FOLD_GAP = 16;
  localparam int unsigned GAP_W = $clog2(FOLD_GAP);

  // ===========================================================================
  // Declarations
  // ===========================================================================
  // Run and stop
  logic run_r;
  logic starting_r;
  logic stop_r;
  logic stop_go;
  logic stop_now;
  logic clear;
  logic drained;
  logic commit_en;
  logic live;
  logic unit_rst_n;
  logic resume_pend_r;
  logic resume;
  logic keep_r;

  // Copier jobs and apply
  logic cjob_valid;
  logic cjob_ready;
  copy_job_t cjob;
  logic cjob_done;
  copy_stat_e cjob_status;
  logic cabort;
  logic apply_start;
  logic apply_return_only;
  chain_ent_t apply_entry;
  logic apply_base_valid;
  logic apply_base_area;
  logic apply_done;
  logic apply_mram_err;
  logic apply_node_bad;
  logic apply_lost;
  line_t apply_lost_line;

  // Folds and returns
  logic copy_fold_valid;
  logic copy_fold_ready;
  fold_req_t copy_fold;
  logic apply_fold_valid;
  logic apply_fold_ready;
  fold_req_t apply_fold;
  logic commit_fold_valid;
  logic commit_fold_ready;
  fold_req_t commit_fold;
  logic copy_ret_valid;
  mptr_t copy_ret_ptr;
  logic apply_ret_valid;
  mptr_t apply_ret_ptr;
  logic ret_ready;

  // Walker view of the committer
  logic commit_fwd_done;
  logic commit_alloc_valid;
  logic commit_alloc_exhausted;
  logic commit_rb_cross_done;
  logic commit_start_done;
  logic commit_start_fail;
  logic commit_idle;
  logic copy_idle;
  logic apply_idle;

  // DRAM reads
  logic copy_ar_valid;
  logic copy_ar_ready;
  mem_a_t copy_ar;
  logic commit_ar_valid;
  logic commit_ar_ready;
  mem_a_t commit_ar;
  logic copy_ar_go;
  logic commit_ar_go;

  // ===========================================================================
  // Run and stop
  // ===========================================================================
  // A stop of the engine, or a restore that must own MRAM, freezes the
  // committer and halts the copier. No new MRAM burst or committer read is
  // issued after it. The halted copier still reads the lines it has claimed,
  // because each claim is dropped only at its data. The cluster is cleared
  // once every response and every claim is back and no request is offered
  // that a port could still take.
  logic [OPEN_W-1:0] dram_open_r;
  logic [OPEN_W-1:0] pclaim_open_r;
  logic [CLAIMS-1:0] claim_open_r;
  logic dar_pass_r;
  logic offered;

  // A restore stops the cluster once. The committer resumed by the restore
  // runs on while the restore request is still high.
  logic restore_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_restore) restore_seen_r <= 1'b0;
    else if (stop_go || resume) restore_seen_r <= 1'b1;
  end

  assign stop_go = (run_r || starting_r) && !stop_r &&
      (!i_enable || (i_restore && !restore_seen_r));
  assign drained = i_mram_idle && (dram_open_r == '0) && (pclaim_open_r == '0) &&
      (claim_open_r == '0) && !offered;
  assign clear = stop_r && drained;

  // A scan is open until its last answer
  logic      scan_rsp_part;
  // Only the last flag is used
  /* verilator lint_off UNUSEDSIGNAL */
  scan_ans_t scan_ans;
  /* verilator lint_on UNUSEDSIGNAL */

  assign scan_ans      = scan_ans_t'(i_pclaim_rsp.ptr);
  assign scan_rsp_part = (i_pclaim_rsp.rsp == CLAIM_SCAN) && !scan_ans.last;
  assign commit_en = i_enable || stop_r || stop_go;
  assign live = run_r && !stop_r;
  assign unit_rst_n = i_rst_n && !clear;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r      <= 1'b0;
      starting_r <= 1'b0;
      stop_r     <= 1'b0;
    end else begin
      if (stop_go) stop_r <= 1'b1;
      else if (clear) stop_r <= 1'b0;

      if (clear || !commit_en) begin
        run_r      <= 1'b0;
        starting_r <= 1'b0;
      end else if (resume) begin
        run_r <= 1'b1;
      end else if (i_start) begin
        run_r      <= 1'b0;
        starting_r <= 1'b1;
      end else if (commit_start_done) begin
        run_r      <= 1'b1;
        starting_r <= 1'b0;
      end else if (commit_start_fail) begin
        starting_r <= 1'b0;
      end
    end
  end

  // A restore that ended well leaves its superblock to the committer, which
  // takes it once idle and then runs on the restored chain and free list. A
  // restore that stopped the running committer has it keep its chain through
  // the clear, so that after a failure it goes on from that chain.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) keep_r <= 1'b0;
    else if (i_start || resume || !commit_en || (i_rs_done && i_rs_ok)) keep_r <= 1'b0;
    else if (stop_go && i_enable && run_r) keep_r <= 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) resume_pend_r <= 1'b0;
    else if (i_start || i_rs_start || resume) resume_pend_r <= 1'b0;
    else if (i_rs_done && (i_rs_ok || keep_r)) resume_pend_r <= 1'b1;
  end

  assign resume = resume_pend_r && commit_idle && commit_en && !stop_now && !run_r && !starting_r;

  // A request that the port has already seen must be held until it is
  // taken, so only those go on after the stop.
  assign stop_now = stop_r || stop_go;
  assign o_mram_stop = stop_now;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) dar_pass_r <= 1'b0;
    else dar_pass_r <= commit_ar_go && !commit_ar_ready;
  end

  // The MRAM stop gate passes a request that waited at the port in the cycle
  // before, so the same rule is kept here to see what the port can still take.
  localparam int unsigned MREQS = 6;

  logic [MREQS-1:0] mreq_valid;
  logic [MREQS-1:0] mreq_ready;
  logic [MREQS-1:0] mreq_shown;
  logic [MREQS-1:0] mreq_wait_r;

  assign mreq_valid = {o_copy_aw_valid, o_copy_ar_valid, o_commit_aw_valid, o_commit_ar_valid,
                       o_base_aw_valid, o_base_ar_valid};
  assign mreq_ready = {i_copy_aw_ready, i_copy_ar_ready, i_commit_aw_ready, i_commit_ar_ready,
                       i_base_aw_ready, i_base_ar_ready};
  assign mreq_shown = mreq_valid & ({MREQS{!stop_now}} | mreq_wait_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) mreq_wait_r <= '0;
    else mreq_wait_r <= mreq_shown & ~mreq_ready;
  end

  // Requests that a port or the walker could take in the cycle of the clear
  assign offered = o_dram_ar_valid || o_claim_valid || o_pclaim_valid || o_scan_valid ||
      (mreq_shown != '0);

  // Open DRAM reads and claims
  logic dram_issue;
  logic dram_end;

  assign dram_issue = o_dram_ar_valid && i_dram_ar_ready;
  assign dram_end   = i_dram_r_valid && i_dram_r.last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dram_open_r   <= '0;
      pclaim_open_r <= '0;
      claim_open_r  <= '0;
    end else begin
      dram_open_r <= dram_open_r + OPEN_W'(dram_issue) - OPEN_W'(dram_end);
      pclaim_open_r <= pclaim_open_r + OPEN_W'(o_pclaim_valid && i_pclaim_ready) +
          OPEN_W'(o_scan_valid && i_scan_ready) - OPEN_W'(i_pclaim_rsp_valid && !scan_rsp_part);
      for (int t = 0; t < CLAIMS; t++) begin
        if (o_claim_valid && i_claim_ready && (o_claim_tag == claim_tag_t'(t)))
          claim_open_r[t] <= 1'b1;
        else if (o_claim_drop_valid && (o_claim_drop_tag == claim_tag_t'(t)))
          claim_open_r[t] <= 1'b0;
      end
    end
  end

  assign o_busy = stop_r || stop_go;
  assign o_mram_idle = !run_r && !starting_r && !stop_r && i_mram_idle;

  assign o_start_done = commit_start_done;
  assign o_start_fail = commit_start_fail;

  // ===========================================================================
  // Redo copier
  // ===========================================================================
  fj_copier u_copier (
      .i_clk             (i_clk),
      .i_rst_n           (unit_rst_n),
      .i_cfg             (i_cfg),
      .i_job_valid       (cjob_valid),
      .o_job_ready       (cjob_ready),
      .i_job             (cjob),
      .o_job_done        (cjob_done),
      .o_job_status      (cjob_status),
      .i_abort           (cabort),
      .i_halt            (stop_now),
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
      .o_scan_valid      (o_scan_valid),
      .i_scan_ready      (i_scan_ready),
      .o_scan            (o_scan),
      .o_fold_valid      (copy_fold_valid),
      .i_fold_ready      (copy_fold_ready),
      .o_fold            (copy_fold),
      .o_ret_valid       (copy_ret_valid),
      .i_ret_ready       (ret_ready),
      .o_ret_ptr         (copy_ret_ptr),
      .o_dram_ar_valid   (copy_ar_valid),
      .i_dram_ar_ready   (copy_ar_ready),
      .o_dram_ar         (copy_ar),
      .i_dram_r_valid    (i_dram_r_valid && !i_dram_r.id[IID_W-2]),
      .i_dram_r          (i_dram_r),
      .o_mram_aw_valid   (o_copy_aw_valid),
      .i_mram_aw_ready   (i_copy_aw_ready),
      .o_mram_aw         (o_copy_aw),
      .o_mram_w_valid    (o_copy_w_valid),
      .i_mram_w_ready    (i_copy_w_ready),
      .o_mram_w          (o_copy_w),
      .i_mram_b_valid    (i_copy_b_valid),
      .i_mram_b          (i_mram_b),
      .o_mram_ar_valid   (o_copy_ar_valid),
      .i_mram_ar_ready   (i_copy_ar_ready),
      .o_mram_ar         (o_copy_ar),
      .i_mram_r_valid    (i_copy_r_valid),
      .i_mram_r          (i_mram_r),
      .o_idle            (copy_idle),
      .o_cnt_copied      (o_cnt_copied)
  );

  // ===========================================================================
  // Commit controller, node mover, superblocks, free list and consolidator
  // ===========================================================================
  fj_commit #(
      .CONSOLIDATOR_EN(CONSOLIDATOR_EN)
  ) u_commit (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (i_cfg),
      .i_enable          (commit_en),
      .i_stop            (stop_now),
      .i_clear           (clear),
      .i_start           (i_start),
      .i_resume          (resume),
      .i_resume_sb       (i_rs_new_sb),
      .i_resume_slot     (i_rs_new_slot),
      .i_resume_ring     (i_rs_tail_words),
      .i_keep            (keep_r),
      .o_start_done      (commit_start_done),
      .o_start_fail      (commit_start_fail),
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
      .i_prev_flushed    (i_prev_flushed),
      .o_fwd_done        (commit_fwd_done),
      .o_prev_drop       (o_prev_drop),
      .i_trie_lost       (i_trie_lost),
      .i_trie_lost_level (i_trie_lost_level),
      .o_alloc_valid     (commit_alloc_valid),
      .o_alloc_ptr       (o_alloc_ptr),
      .o_alloc_exhausted (commit_alloc_exhausted),
      .i_alloc_take      (i_alloc_take && o_alloc_valid),
      .o_alloc_reset     (o_alloc_reset),
      .o_cjob_valid      (cjob_valid),
      .i_cjob_ready      (cjob_ready),
      .o_cjob            (cjob),
      .i_cjob_done       (cjob_done),
      .i_cjob_status     (cjob_status),
      .o_cabort          (cabort),
      .o_apply_start     (apply_start),
      .o_apply_return_only(apply_return_only),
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
      .o_fold_valid      (commit_fold_valid),
      .i_fold_ready      (commit_fold_ready),
      .o_fold            (commit_fold),
      .i_fwd_idle        (i_fwd_idle),
      .i_fwd_err         (i_fwd_err),
      .i_fwd_exhausted   (i_fwd_exhausted),
      .i_rb_cross        (i_rb_cross),
      .o_rb_cross_done   (commit_rb_cross_done),
      .i_rb_done         (i_rb_folded),
      .o_redo_status     (o_redo_status),
      .o_sb_seq          (o_sb_seq),
      .o_redo_gen        (o_redo_gen),
      .o_free_places     (o_free_places),
      .o_ev_valid        (o_ev_valid),
      .i_ev_ready        (1'b1),
      .o_ev              (o_ev),
      .o_irq_commit      (o_irq_commit),
      .o_irq_abort       (o_irq_abort),
      .o_irq_point_lost  (o_irq_point_lost),
      .o_cnt_commit      (o_cnt_commit),
      .o_cnt_abort       (o_cnt_abort),
      .o_cnt_ring_bad    (o_cnt_ring_bad),
      .o_mram_aw_valid   (o_commit_aw_valid),
      .i_mram_aw_ready   (i_commit_aw_ready),
      .o_mram_aw         (o_commit_aw),
      .o_mram_w_valid    (o_commit_w_valid),
      .i_mram_w_ready    (i_commit_w_ready),
      .o_mram_w          (o_commit_w),
      .i_mram_b_valid    (i_commit_b_valid),
      .i_mram_b          (i_mram_b),
      .o_mram_ar_valid   (o_commit_ar_valid),
      .i_mram_ar_ready   (i_commit_ar_ready),
      .o_mram_ar         (o_commit_ar),
      .i_mram_r_valid    (i_commit_r_valid),
      .i_mram_r          (i_mram_r),
      .o_dram_ar_valid   (commit_ar_valid),
      .i_dram_ar_ready   (commit_ar_ready),
      .o_dram_ar         (commit_ar),
      .i_dram_r_valid    (i_dram_r_valid && i_dram_r.id[IID_W-2]),
      .i_dram_r          (i_dram_r),
      .o_idle            (commit_idle)
  );

  // The walker sees no window and no pool while the committer does not run
  assign o_fwd_done        = !live || commit_fwd_done;
  assign o_alloc_valid     = live && commit_alloc_valid;
  assign o_alloc_exhausted = !live || commit_alloc_exhausted;

  // A rollback that meets a stopped cluster has nothing to abort or drop
  assign o_rb_cross_done   = commit_rb_cross_done || (i_rb_cross && (stop_r || !commit_en));

  // ===========================================================================
  // Base apply engine
  // ===========================================================================
  fj_apply u_apply (
      .i_clk          (i_clk),
      .i_rst_n        (unit_rst_n),
      .i_cfg          (i_cfg),
      .i_start        (apply_start),
      .i_return_only  (apply_return_only),
      .i_entry        (apply_entry),
      .i_base_valid   (apply_base_valid),
      .i_base_area    (apply_base_area),
      .o_done         (apply_done),
      .o_mram_err     (apply_mram_err),
      .o_node_bad     (apply_node_bad),
      .o_fold_valid   (apply_fold_valid),
      .i_fold_ready   (apply_fold_ready),
      .o_fold         (apply_fold),
      .o_lost         (apply_lost),
      .o_lost_line    (apply_lost_line),
      .o_ret_valid    (apply_ret_valid),
      .i_ret_ready    (ret_ready && !copy_ret_valid),
      .o_ret_ptr      (apply_ret_ptr),
      .o_mram_aw_valid(o_base_aw_valid),
      .i_mram_aw_ready(i_base_aw_ready),
      .o_mram_aw      (o_base_aw),
      .o_mram_w_valid (o_base_w_valid),
      .i_mram_w_ready (i_base_w_ready),
      .o_mram_w       (o_base_w),
      .i_mram_b_valid (i_base_b_valid),
      .i_mram_b       (i_mram_b),
      .o_mram_ar_valid(o_base_ar_valid),
      .i_mram_ar_ready(i_base_ar_ready),
      .o_mram_ar      (o_base_ar),
      .i_mram_r_valid (i_base_r_valid),
      .i_mram_r       (i_mram_r),
      .o_idle         (apply_idle)
  );

  // ===========================================================================
  // Folds into the current trie
  // ===========================================================================
  // One job runs at a time, so the three sources never fold together. The
  // fixed order only settles the case the assertions rule out.
  logic                  fold_any;
  fold_req_t             fold_pick;
  logic                  fold_open;
  logic                  fold_shown_r;
  logic      [GAP_W-1:0] fold_gap_r;

  always_comb begin
    fold_any = copy_fold_valid || apply_fold_valid || commit_fold_valid;
    if (copy_fold_valid) fold_pick = copy_fold;
    else if (apply_fold_valid) fold_pick = apply_fold;
    else fold_pick = commit_fold;
  end

  // Every fold dirties a leaf sector whose write-back shares the DRAM write
  // channel with first writes. While the interceptor holds writes, a fold is
  // let through once every FOLD_GAP cycles, so that a full capture cannot
  // take the channel from the write path. A fold once offered stays offered.
  assign fold_open = !i_write_busy || (fold_gap_r == '0) || fold_shown_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fold_shown_r <= 1'b0;
      fold_gap_r   <= '0;
    end else begin
      fold_shown_r <= o_fold_valid && !i_fold_ready;
      if (o_fold_valid && i_fold_ready) fold_gap_r <= GAP_W'(FOLD_GAP - 1);
      else if (fold_gap_r != '0) fold_gap_r <= fold_gap_r - 1'b1;
    end
  end

  assign o_fold_valid      = fold_any && fold_open;
  assign o_fold            = fold_pick;
  assign copy_fold_ready   = i_fold_ready && fold_open;
  assign apply_fold_ready  = i_fold_ready && fold_open && !copy_fold_valid;
  assign commit_fold_ready = i_fold_ready && fold_open && !copy_fold_valid && !apply_fold_valid;

  // ===========================================================================
  // DRAM reads
  // ===========================================================================
  // The copier sets IID[5:4] to 2'b10 and the committer to 2'b11. The grant
  // is held while an address waits, so the offered request never changes
  // before it is taken.
  logic grant_commit_r;
  logic grant_commit;
  logic ar_wait_r;

  assign copy_ar_go   = copy_ar_valid;
  assign commit_ar_go = commit_ar_valid && (!stop_now || dar_pass_r);

  always_comb begin
    if (ar_wait_r) grant_commit = grant_commit_r;
    else if (copy_ar_go && commit_ar_go) grant_commit = !grant_commit_r;
    else grant_commit = commit_ar_go;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grant_commit_r <= 1'b0;
      ar_wait_r      <= 1'b0;
    end else begin
      if (o_dram_ar_valid) grant_commit_r <= grant_commit;
      ar_wait_r <= o_dram_ar_valid && !i_dram_ar_ready;
    end
  end

  assign o_dram_ar_valid = grant_commit ? commit_ar_go : copy_ar_go;
  assign o_dram_ar       = grant_commit ? commit_ar : copy_ar;
  assign copy_ar_ready   = i_dram_ar_ready && !grant_commit;
  assign commit_ar_ready = i_dram_ar_ready && grant_commit;

  // Status that only the assertions use
  logic unused;
  assign unused = ^{copy_idle, apply_idle, dram_issue, dram_end};

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifdef FJ_ASSERT
  a_one_folder :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {copy_fold_valid, apply_fold_valid, commit_fold_valid}
  ))
  else $error("fj_cpr_redo: two units fold at once");

  a_one_returner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(copy_ret_valid && apply_ret_valid))
  else $error("fj_cpr_redo: copier and apply engine return at once");

  a_dram_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_dram_ar_valid && !i_dram_ar_ready) |=> (o_dram_ar_valid && $stable(
      o_dram_ar
  )))
  else $error("fj_cpr_redo: DRAM AR changed while stalled");

  a_restore_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rs_start |-> (!run_r && !starting_r && i_mram_idle))
  else $error("fj_cpr_redo: restore started beside the committer");

  a_open_bounds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(dram_end && (dram_open_r == '0)))
  else $error("fj_cpr_redo: DRAM response with no open read");
`endif

endmodule
