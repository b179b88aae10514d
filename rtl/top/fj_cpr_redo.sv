// =============================================================================
// fj_cpr_redo.sv : redo checkpoint cluster and MRAM master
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
    output logic                     o_claim_valid,
    input  logic                     i_claim_ready,
    output claim_tag_t               o_claim_tag,
    output line_t                    o_claim_line,
    input  logic [CLAIM_ENTRIES-1:0] i_claim_granted,
    output logic                     o_claim_drop_valid,
    output claim_tag_t               o_claim_drop_tag,

    // Forwards of the undo-log writer
    input  logic   i_fwd_idle,
    input  logic   i_fwd_err,
    input  logic   i_fwd_exhausted,
    input  logic   i_fwd_aw_valid,
    output logic   o_fwd_aw_ready,
    input  mem_a_t i_fwd_aw,
    input  logic   i_fwd_w_valid,
    output logic   o_fwd_w_ready,
    input  mem_w_t i_fwd_w,
    output logic   o_fwd_b_valid,
    input  logic   i_fwd_ar_valid,
    output logic   o_fwd_ar_ready,
    input  mem_a_t i_fwd_ar,
    output logic   o_fwd_r_valid,
    output mem_b_t o_mram_b,
    output mem_r_t o_mram_r,

    // Rollback across a redo boundary
    input  logic i_rb_cross,
    output logic o_rb_cross_done,
    input  logic i_rb_folded,

    // Restore engine
    input  logic              i_rs_start,
    input  logic       [ 3:0] i_rs_position,
    input  logic              i_rs_abandon,
    output logic              o_rs_busy,
    output logic              o_rs_done,
    output rs_result_t        o_rs_result,
    output gen_t              o_rs_gen,
    output logic              o_rs_aw_valid,
    input  logic              i_rs_aw_ready,
    output mem_a_t            o_rs_aw,
    output logic              o_rs_w_valid,
    input  logic              i_rs_w_ready,
    output mem_w_t            o_rs_w,
    input  logic              i_rs_b_valid,
    input  mem_b_t            i_rs_b,

    // Status, events and counters
    output logic     [15:0] o_redo_status,
    output logic     [63:0] o_sb_seq,
    output logic     [31:0] o_redo_gen,
    output logic     [31:0] o_free_places,
    output logic            o_ev_valid,
    output log_ent_t        o_ev,
    output logic            o_rs_ev_valid,
    output log_ent_t        o_rs_ev,
    output logic            o_irq_commit,
    output logic            o_irq_abort,
    output logic            o_irq_point_lost,
    output logic            o_cnt_commit,
    output logic            o_cnt_abort,
    output logic            o_cnt_ring_bad,
    output logic            o_cnt_copied,
    output logic            o_guard_hit,
    output logic [SRC_W-1:0] o_guard_client,
    output pa_t             o_guard_addr,

    // DRAM reads of the copier and the committer
    output logic   o_dram_ar_valid,
    input  logic   i_dram_ar_ready,
    output mem_a_t o_dram_ar,
    input  logic   i_dram_r_valid,
    input  mem_r_t i_dram_r,

    // MRAM master
    output logic              o_m_mram_axi_awvalid,
    input  logic              i_m_mram_axi_awready,
    output logic [M_ID_W-1:0] o_m_mram_axi_awid,
    output logic [  MA_W-1:0] o_m_mram_axi_awaddr,
    output logic [       7:0] o_m_mram_axi_awlen,
    output logic [       2:0] o_m_mram_axi_awsize,
    output logic [       1:0] o_m_mram_axi_awburst,
    output logic              o_m_mram_axi_wvalid,
    input  logic              i_m_mram_axi_wready,
    output logic [DATA_W-1:0] o_m_mram_axi_wdata,
    output logic [STRB_W-1:0] o_m_mram_axi_wstrb,
    output logic              o_m_mram_axi_wlast,
    input  logic              i_m_mram_axi_bvalid,
    output logic              o_m_mram_axi_bready,
    input  logic [M_ID_W-1:0] i_m_mram_axi_bid,
    input  logic [       1:0] i_m_mram_axi_bresp,
    output logic              o_m_mram_axi_arvalid,
    input  logic              i_m_mram_axi_arready,
    output logic [M_ID_W-1:0] o_m_mram_axi_arid,
    output logic [  MA_W-1:0] o_m_mram_axi_araddr,
    output logic [       7:0] o_m_mram_axi_arlen,
    output logic [       2:0] o_m_mram_axi_arsize,
    output logic [       1:0] o_m_mram_axi_arburst,
    input  logic              i_m_mram_axi_rvalid,
    output logic              o_m_mram_axi_rready,
    input  logic [M_ID_W-1:0] i_m_mram_axi_rid,
    input  logic [DATA_W-1:0] i_m_mram_axi_rdata,
    input  logic [       1:0] i_m_mram_axi_rresp,
    input  logic              i_m_mram_axi_rlast
);

  localparam int unsigned N_MCLI = 4;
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

  // Copier jobs and apply
  logic cjob_valid;
  logic cjob_ready;
  copy_job_t cjob;
  logic cjob_done;
  copy_stat_e cjob_status;
  logic cabort;
  logic apply_start;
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

  // MRAM clients before and after the stop gate
  logic [N_MCLI-1:0] c_aw_valid;
  mem_a_t [N_MCLI-1:0] c_aw;
  logic [N_MCLI-1:0] c_ar_valid;
  mem_a_t [N_MCLI-1:0] c_ar;
  logic [N_MCLI-1:0] m_aw_valid;
  logic [N_MCLI-1:0] m_aw_ready;
  logic [N_MCLI-1:0] m_w_valid;
  logic [N_MCLI-1:0] m_w_ready;
  mem_w_t [N_MCLI-1:0] m_w;
  logic [N_MCLI-1:0] m_b_valid;
  mem_b_t m_b;
  logic [N_MCLI-1:0] m_ar_valid;
  logic [N_MCLI-1:0] m_ar_ready;
  logic [N_MCLI-1:0] m_r_valid;
  mem_r_t m_r;

  // Committer and restore engine on client 2
  logic rs_own;
  sb_t rs_new_sb;
  logic rs_new_slot;
  mptr_t [RING_PTRS-1:0] rs_tail_words;
  logic cm_aw_valid;
  mem_a_t cm_aw;
  logic cm_w_valid;
  mem_w_t cm_w;
  logic cm_ar_valid;
  mem_a_t cm_ar;
  logic rs_m_aw_valid;
  mem_a_t rs_m_aw;
  logic rs_m_w_valid;
  mem_w_t rs_m_w;
  logic rs_m_ar_valid;
  mem_a_t rs_m_ar;

  // ===========================================================================
  // Run and stop
  // ===========================================================================
  // A stop of the engine, or a restore that must own MRAM, freezes the
  // committer and halts the copier. No new MRAM burst or DRAM read of the
  // cluster is issued after it, and the cluster is cleared once every
  // response and every claim is back.
  logic [OPEN_W-1:0] mram_open_r;
  logic [OPEN_W-1:0] dram_open_r;
  logic [OPEN_W-1:0] pclaim_open_r;
  logic [CLAIMS-1:0] claim_open_r;
  logic [N_MCLI-1:0] aw_pass_r;
  logic [N_MCLI-1:0] ar_pass_r;
  logic [1:0] dar_pass_r;

  // A restore stops the cluster once. The committer resumed by the restore
  // runs on while the restore request is still high.
  logic restore_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_restore) restore_seen_r <= 1'b0;
    else if (stop_go || resume) restore_seen_r <= 1'b1;
  end

  assign stop_go = (run_r || starting_r) && !stop_r &&
      (!i_enable || (i_restore && !restore_seen_r));
  assign drained = (mram_open_r == '0) && (dram_open_r == '0) && (pclaim_open_r == '0) &&
      (claim_open_r == '0);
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
  // takes it once idle and then runs on the restored chain and free list
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) resume_pend_r <= 1'b0;
    else if (i_start || i_rs_start || resume) resume_pend_r <= 1'b0;
    else if (o_rs_done && o_rs_result.ok) resume_pend_r <= 1'b1;
  end

  assign resume = resume_pend_r && commit_idle && commit_en && !stop_now && !run_r && !starting_r;

  // A request that the port has already seen must be held until it is
  // taken, so only those go on after the stop.
  assign stop_now = stop_r || stop_go;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_pass_r  <= '0;
      ar_pass_r  <= '0;
      dar_pass_r <= '0;
    end else begin
      aw_pass_r  <= m_aw_valid & ~m_aw_ready;
      ar_pass_r  <= m_ar_valid & ~m_ar_ready;
      dar_pass_r <= {commit_ar_go && !commit_ar_ready, copy_ar_go && !copy_ar_ready};
    end
  end

  // Open bursts, DRAM reads and claims
  logic mram_issue;
  logic mram_end;
  logic dram_issue;
  logic dram_end;

  assign mram_issue = |(m_aw_valid & m_aw_ready) || |(m_ar_valid & m_ar_ready);
  assign mram_end = |m_b_valid || (|m_r_valid && m_r.last);
  assign dram_issue = o_dram_ar_valid && i_dram_ar_ready;
  assign dram_end = i_dram_r_valid && i_dram_r.last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mram_open_r   <= '0;
      dram_open_r   <= '0;
      pclaim_open_r <= '0;
      claim_open_r  <= '0;
    end else begin
      mram_open_r <= mram_open_r + OPEN_W'(|(m_aw_valid & m_aw_ready)) +
          OPEN_W'(|(m_ar_valid & m_ar_ready)) - OPEN_W'(|m_b_valid) -
          OPEN_W'(|m_r_valid && m_r.last);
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
  assign o_mram_idle = !run_r && !starting_r && !stop_r && (mram_open_r == '0);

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
      .o_mram_aw_valid   (c_aw_valid[MSRC_COPY]),
      .i_mram_aw_ready   (m_aw_ready[MSRC_COPY]),
      .o_mram_aw         (c_aw[MSRC_COPY]),
      .o_mram_w_valid    (m_w_valid[MSRC_COPY]),
      .i_mram_w_ready    (m_w_ready[MSRC_COPY]),
      .o_mram_w          (m_w[MSRC_COPY]),
      .i_mram_b_valid    (m_b_valid[MSRC_COPY]),
      .i_mram_b          (m_b),
      .o_mram_ar_valid   (c_ar_valid[MSRC_COPY]),
      .i_mram_ar_ready   (m_ar_ready[MSRC_COPY]),
      .o_mram_ar         (c_ar[MSRC_COPY]),
      .i_mram_r_valid    (m_r_valid[MSRC_COPY]),
      .i_mram_r          (m_r),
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
      .i_resume_sb       (rs_new_sb),
      .i_resume_slot     (rs_new_slot),
      .i_resume_ring     (rs_tail_words),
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
      .o_mram_aw_valid   (cm_aw_valid),
      .i_mram_aw_ready   (m_aw_ready[MSRC_COMMIT] && !rs_own),
      .o_mram_aw         (cm_aw),
      .o_mram_w_valid    (cm_w_valid),
      .i_mram_w_ready    (m_w_ready[MSRC_COMMIT] && !rs_own),
      .o_mram_w          (cm_w),
      .i_mram_b_valid    (m_b_valid[MSRC_COMMIT] && !rs_own),
      .i_mram_b          (m_b),
      .o_mram_ar_valid   (cm_ar_valid),
      .i_mram_ar_ready   (m_ar_ready[MSRC_COMMIT] && !rs_own),
      .o_mram_ar         (cm_ar),
      .i_mram_r_valid    (m_r_valid[MSRC_COMMIT] && !rs_own),
      .i_mram_r          (m_r),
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
      .o_mram_aw_valid(c_aw_valid[MSRC_BASE]),
      .i_mram_aw_ready(m_aw_ready[MSRC_BASE]),
      .o_mram_aw      (c_aw[MSRC_BASE]),
      .o_mram_w_valid (m_w_valid[MSRC_BASE]),
      .i_mram_w_ready (m_w_ready[MSRC_BASE]),
      .o_mram_w       (m_w[MSRC_BASE]),
      .i_mram_b_valid (m_b_valid[MSRC_BASE]),
      .i_mram_b       (m_b),
      .o_mram_ar_valid(c_ar_valid[MSRC_BASE]),
      .i_mram_ar_ready(m_ar_ready[MSRC_BASE]),
      .o_mram_ar      (c_ar[MSRC_BASE]),
      .i_mram_r_valid (m_r_valid[MSRC_BASE]),
      .i_mram_r       (m_r),
      .o_idle         (apply_idle)
  );

  // ===========================================================================
  // Folds into the current trie
  // ===========================================================================
  // One job runs at a time, so the three sources never fold together. The
  // fixed order only settles the case the assertions rule out.
  logic      fold_any;
  fold_req_t fold_pick;
  logic      fold_open;
  logic      fold_shown_r;
  logic [GAP_W-1:0] fold_gap_r;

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
  // Restore engine
  // ===========================================================================
  // Line and cycle counts are read by the unit testbench only
  /* verilator lint_off PINCONNECTEMPTY */
  fj_restore u_restore (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (i_cfg),
      .i_start         (i_rs_start),
      .i_position      (i_rs_position),
      .i_abandon       (i_rs_abandon),
      .o_busy          (o_rs_busy),
      .o_done          (o_rs_done),
      .o_result        (o_rs_result),
      .o_new_sb        (rs_new_sb),
      .o_new_slot      (rs_new_slot),
      .o_point_gen     (o_rs_gen),
      .o_tail_words    (rs_tail_words),
      .o_lines_restored(),
      .o_apply_cycles  (),
      .o_ev_valid      (o_rs_ev_valid),
      .i_ev_ready      (1'b1),
      .o_ev            (o_rs_ev),
      .o_mram_ar_valid (rs_m_ar_valid),
      .i_mram_ar_ready (m_ar_ready[MSRC_COMMIT] && rs_own),
      .o_mram_ar       (rs_m_ar),
      .i_mram_r_valid  (m_r_valid[MSRC_COMMIT] && rs_own),
      .i_mram_r        (m_r),
      .o_mram_aw_valid (rs_m_aw_valid),
      .i_mram_aw_ready (m_aw_ready[MSRC_COMMIT] && rs_own),
      .o_mram_aw       (rs_m_aw),
      .o_mram_w_valid  (rs_m_w_valid),
      .i_mram_w_ready  (m_w_ready[MSRC_COMMIT] && rs_own),
      .o_mram_w        (rs_m_w),
      .i_mram_b_valid  (m_b_valid[MSRC_COMMIT] && rs_own),
      .i_mram_b        (m_b),
      .o_dram_aw_valid (o_rs_aw_valid),
      .i_dram_aw_ready (i_rs_aw_ready),
      .o_dram_aw       (o_rs_aw),
      .o_dram_w_valid  (o_rs_w_valid),
      .i_dram_w_ready  (i_rs_w_ready),
      .o_dram_w        (o_rs_w),
      .i_dram_b_valid  (i_rs_b_valid),
      .i_dram_b        (i_rs_b)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // The restore engine uses the committer's client, whose guard windows
  // hold the superblock slots. It starts only once the cluster is cleared and
  // every MRAM burst is back, so the client changes hands while idle.
  assign rs_own = o_rs_busy || i_rs_start;

  always_comb begin
    c_aw_valid[MSRC_COMMIT] = rs_own ? rs_m_aw_valid : cm_aw_valid;
    c_aw[MSRC_COMMIT]       = rs_own ? rs_m_aw : cm_aw;
    m_w_valid[MSRC_COMMIT]  = rs_own ? rs_m_w_valid : cm_w_valid;
    m_w[MSRC_COMMIT]        = rs_own ? rs_m_w : cm_w;
    c_ar_valid[MSRC_COMMIT] = rs_own ? rs_m_ar_valid : cm_ar_valid;
    c_ar[MSRC_COMMIT]       = rs_own ? rs_m_ar : cm_ar;
  end

  // ===========================================================================
  // DRAM reads
  // ===========================================================================
  // The copier sets IID[5:4] to 2'b10 and the committer to 2'b11. The grant
  // is held while an address waits, so the offered request never changes
  // before it is taken.
  logic grant_commit_r;
  logic grant_commit;
  logic ar_wait_r;

  assign copy_ar_go   = copy_ar_valid && (!stop_now || dar_pass_r[0]);
  assign commit_ar_go = commit_ar_valid && (!stop_now || dar_pass_r[1]);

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

  // ===========================================================================
  // MRAM master
  // ===========================================================================
  // Client 0 carries the forwards of the undo-log writer
  assign c_aw_valid[MSRC_FWD] = i_fwd_aw_valid;
  assign c_aw[MSRC_FWD]       = i_fwd_aw;
  assign m_w_valid[MSRC_FWD]  = i_fwd_w_valid;
  assign m_w[MSRC_FWD]        = i_fwd_w;
  assign c_ar_valid[MSRC_FWD] = i_fwd_ar_valid;
  assign c_ar[MSRC_FWD]       = i_fwd_ar;
  assign o_fwd_aw_ready       = m_aw_ready[MSRC_FWD];
  assign o_fwd_w_ready        = m_w_ready[MSRC_FWD];
  assign o_fwd_b_valid        = m_b_valid[MSRC_FWD];
  assign o_fwd_ar_ready       = m_ar_ready[MSRC_FWD];
  assign o_fwd_r_valid        = m_r_valid[MSRC_FWD];
  assign o_mram_b             = m_b;
  assign o_mram_r             = m_r;

  // Stop gate of the cluster's own clients
  always_comb begin
    m_aw_valid = c_aw_valid;
    m_ar_valid = c_ar_valid;
    for (int c = 1; c < N_MCLI; c++) begin
      if (stop_now && !aw_pass_r[c]) m_aw_valid[c] = 1'b0;
      if (stop_now && !ar_pass_r[c]) m_ar_valid[c] = 1'b0;
    end
  end

  // Guard windows: pool and tags for forwards and copies, superblocks,
  // arenas and the ring for the committer, base images and tags for the
  // base apply.
  region_t [N_MCLI-1:0][NUM_REGIONS-1:0] guard_win;
  logic    [      23:0]                  prot_pages_r;
  ma_t                                   base_tag_addr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prot_pages_r <= '0;
    end else begin
      prot_pages_r <= i_cfg.region[0].pages + i_cfg.region[1].pages + i_cfg.region[2].pages +
          i_cfg.region[3].pages;
    end
  end

  // Base-image tags follow the pool tags: 2P tags of 16 bytes, that is half
  // a page per protected page, plus a page for the unaligned start
  assign base_tag_addr = i_cfg.mram_tag_base + MA_W'({i_cfg.mram_pool_lines, 4'd0});

  always_comb begin
    guard_win                       = '0;
    guard_win[MSRC_FWD][0].base     = page_t'(i_cfg.mram_pool_base[MA_W-1:12]);
    guard_win[MSRC_FWD][0].pages    = (i_cfg.mram_pool_lines + 24'd63) >> 6;
    guard_win[MSRC_FWD][1].base     = page_t'(i_cfg.mram_tag_base[MA_W-1:12]);
    guard_win[MSRC_FWD][1].pages    = (i_cfg.mram_pool_lines + 24'd255) >> 8;
    guard_win[MSRC_COPY]            = guard_win[MSRC_FWD];
    guard_win[MSRC_COMMIT][0].base  = '0;
    guard_win[MSRC_COMMIT][0].pages = 24'(SB_AREA_END >> 12);
    guard_win[MSRC_COMMIT][1].base  = page_t'(i_cfg.mram_arena_base[MA_W-1:12]);
    guard_win[MSRC_COMMIT][1].pages = 24'(i_cfg.mram_arena_pages) << 3;
    guard_win[MSRC_COMMIT][2].base  = page_t'(i_cfg.mram_ring_base[MA_W-1:12]);
    guard_win[MSRC_COMMIT][2].pages = 24'(i_cfg.mram_ring_pages);
    guard_win[MSRC_BASE][0].base    = page_t'(i_cfg.mram_base_image[MA_W-1:12]);
    guard_win[MSRC_BASE][0].pages   = prot_pages_r << 1;
    guard_win[MSRC_BASE][1].base    = page_t'(base_tag_addr[MA_W-1:12]);
    guard_win[MSRC_BASE][1].pages   = (prot_pages_r >> 1) + 24'd2;
  end

  fj_mem_port #(
      .N_CLIENTS(N_MCLI),
      .ADDR_W   (MA_W)
  ) u_mram_port (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_c_aw_valid  (m_aw_valid),
      .o_c_aw_ready  (m_aw_ready),
      .i_c_aw        (c_aw),
      .i_c_aw_bg     ('0),
      .i_c_w_valid   (m_w_valid),
      .o_c_w_ready   (m_w_ready),
      .i_c_w         (m_w),
      .o_c_b_valid   (m_b_valid),
      .o_c_b         (m_b),
      .i_c_ar_valid  (m_ar_valid),
      .o_c_ar_ready  (m_ar_ready),
      .i_c_ar        (c_ar),
      .i_c_ar_bg     ('0),
      .o_c_r_valid   (m_r_valid),
      .o_c_r         (m_r),
      .i_bg_aw_hold  (1'b0),
      .o_m_awvalid   (o_m_mram_axi_awvalid),
      .i_m_awready   (i_m_mram_axi_awready),
      .o_m_awid      (o_m_mram_axi_awid),
      .o_m_awaddr    (o_m_mram_axi_awaddr),
      .o_m_awlen     (o_m_mram_axi_awlen),
      .o_m_awsize    (o_m_mram_axi_awsize),
      .o_m_awburst   (o_m_mram_axi_awburst),
      .o_m_wvalid    (o_m_mram_axi_wvalid),
      .i_m_wready    (i_m_mram_axi_wready),
      .o_m_wdata     (o_m_mram_axi_wdata),
      .o_m_wstrb     (o_m_mram_axi_wstrb),
      .o_m_wlast     (o_m_mram_axi_wlast),
      .i_m_bvalid    (i_m_mram_axi_bvalid),
      .o_m_bready    (o_m_mram_axi_bready),
      .i_m_bid       (i_m_mram_axi_bid),
      .i_m_bresp     (i_m_mram_axi_bresp),
      .o_m_arvalid   (o_m_mram_axi_arvalid),
      .i_m_arready   (i_m_mram_axi_arready),
      .o_m_arid      (o_m_mram_axi_arid),
      .o_m_araddr    (o_m_mram_axi_araddr),
      .o_m_arlen     (o_m_mram_axi_arlen),
      .o_m_arsize    (o_m_mram_axi_arsize),
      .o_m_arburst   (o_m_mram_axi_arburst),
      .i_m_rvalid    (i_m_mram_axi_rvalid),
      .o_m_rready    (o_m_mram_axi_rready),
      .i_m_rid       (i_m_mram_axi_rid),
      .i_m_rdata     (i_m_mram_axi_rdata),
      .i_m_rresp     (i_m_mram_axi_rresp),
      .i_m_rlast     (i_m_mram_axi_rlast),
      .i_guard_en    ('1),
      .i_guard_win   (guard_win),
      .o_guard_hit   (o_guard_hit),
      .o_guard_client(o_guard_client),
      .o_guard_addr  (o_guard_addr)
  );

  // Status that only the assertions use
  logic unused;
  assign unused = ^{base_tag_addr[11:0], copy_idle, apply_idle, mram_issue, mram_end,
                    dram_issue, dram_end};

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifdef FJ_ASSERT
  a_one_folder :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $onehot0({copy_fold_valid, apply_fold_valid, commit_fold_valid}))
  else $error("fj_cpr_redo: two units fold at once");

  a_one_returner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(copy_ret_valid && apply_ret_valid))
  else $error("fj_cpr_redo: copier and apply engine return at once");

  a_dram_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_dram_ar_valid && !i_dram_ar_ready) |=> (o_dram_ar_valid && $stable(o_dram_ar)))
  else $error("fj_cpr_redo: DRAM AR changed while stalled");

  a_restore_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rs_start |-> (!run_r && !starting_r && (mram_open_r == '0)))
  else $error("fj_cpr_redo: restore started beside the committer");

  a_open_bounds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(mram_end && (mram_open_r == '0) && !mram_issue) && !(dram_end && (dram_open_r == '0)))
  else $error("fj_cpr_redo: response with no open request");
`endif

endmodule
