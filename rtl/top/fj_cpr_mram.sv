// =============================================================================
// fj_cpr_mram.sv : redo cluster or its undo-only tie-offs
// =============================================================================

module fj_cpr_mram
  import fj_cpr_pkg::*;
#(
    parameter bit REDO_EN         = 1'b1,
    parameter bit CONSOLIDATOR_EN = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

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
    input  logic              i_m_mram_axi_rlast,

    // Configuration and control
    input cfg_t i_cfg,

    // Scheduler
    input gen_t i_epoch_gen,
    input logic i_redo_boundary,

    // Trie
    output logic       o_pclaim_valid,
    input  logic       i_pclaim_ready,
    output line_t      o_pclaim_line,
    output claim_tag_t o_pclaim_tag,
    input  logic       i_pclaim_rsp_valid,
    input  claim_rsp_t i_pclaim_rsp,
    output logic       o_scan_valid,
    input  logic       i_scan_ready,
    output scan_req_t  o_scan,
    output logic       o_fwd_done,
    output logic       o_fold_valid,
    input  logic       i_fold_ready,
    output fold_req_t  o_fold,
    output logic       o_alloc_valid,
    output mptr_t      o_alloc_ptr,
    output logic       o_alloc_exhausted,
    input  logic       i_alloc_take,
    output logic       o_alloc_reset,
    input  slot_t      i_prev_slot,
    input  logic       i_prev_valid,
    input  gen_t       i_prev_gen,
    input  node_t      i_prev_int_count,
    input  node_t      i_prev_leaf_count,
    input  logic       i_prev_synced,
    input  logic       i_prev_flushed,
    output logic       o_prev_drop,
    input  logic       i_fwd_exhausted,
    input  logic       i_trie_lost,
    input  logic       i_trie_lost_level,

    // Interceptor
    output logic                           o_claim_valid,
    output claim_tag_t                     o_claim_tag,
    output line_t                          o_claim_line,
    output logic                           o_claim_drop_valid,
    output claim_tag_t                     o_claim_drop_tag,
    input  logic       [CLAIM_ENTRIES-1:0] i_claim_granted,
    input  logic                           i_icpt_idle,
    input  logic                           i_claim_take,

    // Undo-log writer
    input logic i_undo_fwd_error,
    input logic i_undo_fwd_idle,

    // Restore from MRAM
    input  logic             i_restore_active,
    output rs_result_t       o_rs_result,
    output gen_t             o_rs_gen,
    input  logic             i_rs_start,
    input  logic       [3:0] i_rs_position,
    input  logic             i_rs_abandon,
    output logic             o_rs_busy,
    output logic             o_rs_done,
    output logic             o_rs_aw_valid,
    input  logic             i_rs_aw_ready,
    output mem_a_t           o_rs_aw,
    output logic             o_rs_w_valid,
    input  logic             i_rs_w_ready,
    output mem_w_t           o_rs_w,
    input  logic             i_rs_b_valid,
    output logic             o_rs_ev_valid,
    output log_ent_t         o_rs_ev,

    // Redo cluster control and status
    output logic            o_start_fail,
    output logic            o_redo_start_done,
    output logic            o_redo_hold_commit,
    output logic            o_redo_hold_job,
    output logic            o_redo_force,
    input  logic            i_sched_mid,
    input  logic            i_sched_overrun,
    output logic            o_redo_ev_valid,
    output log_ent_t        o_redo_ev,
    output logic            o_redo_irq_commit,
    output logic            o_redo_irq_abort,
    output logic            o_redo_irq_point_lost,
    output logic            o_cnt_commit,
    output logic            o_cnt_redo_abort,
    output logic            o_cnt_ring_bad,
    output logic            o_cnt_copied,
    output logic            o_redo_idle,
    output logic            o_redo_busy,
    input  logic            i_redo_start,
    output logic     [15:0] o_redo_status,
    output logic     [63:0] o_sb_seq,
    output logic     [31:0] o_redo_gen,
    output logic     [31:0] o_free_places,
    input  logic            i_redo_on,

    // Rollback across a redo boundary
    input  logic i_rb_cross,
    output logic o_rb_cross_done,
    input  logic i_rb_folded,

    // DRAM reads of the redo cluster
    input  logic   i_recov_r_valid,
    output logic   o_redo_ar_valid,
    input  logic   i_redo_ar_ready,
    output mem_a_t o_redo_ar,

    // DRAM responses
    input mem_b_t i_dram_b,
    input mem_r_t i_dram_r,

    // MRAM client of the forwards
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

    // MRAM guard
    output logic             o_mram_guard_hit,
    output logic [SRC_W-1:0] o_mram_guard_client,
    output pa_t              o_mram_guard_addr
);

  if (REDO_EN) begin : g_redo
    // MRAM master control
    logic                   mram_stop;
    logic                   mram_idle;

    // Restore engine to committer
    sb_t                    rs_new_sb;
    logic                   rs_new_slot;
    mptr_t  [RING_PTRS-1:0] rs_tail_words;

    // MRAM client of the redo copier
    logic                   copy_aw_valid;
    logic                   copy_aw_ready;
    mem_a_t                 copy_aw;
    logic                   copy_w_valid;
    logic                   copy_w_ready;
    mem_w_t                 copy_w;
    logic                   copy_b_valid;
    logic                   copy_ar_valid;
    logic                   copy_ar_ready;
    mem_a_t                 copy_ar;
    logic                   copy_r_valid;

    // MRAM client of the committer
    logic                   commit_aw_valid;
    logic                   commit_aw_ready;
    mem_a_t                 commit_aw;
    logic                   commit_w_valid;
    logic                   commit_w_ready;
    mem_w_t                 commit_w;
    logic                   commit_b_valid;
    logic                   commit_ar_valid;
    logic                   commit_ar_ready;
    mem_a_t                 commit_ar;
    logic                   commit_r_valid;

    // MRAM client of the base apply engine
    logic                   base_aw_valid;
    logic                   base_aw_ready;
    mem_a_t                 base_aw;
    logic                   base_w_valid;
    logic                   base_w_ready;
    mem_w_t                 base_w;
    logic                   base_b_valid;
    logic                   base_ar_valid;
    logic                   base_ar_ready;
    mem_a_t                 base_ar;
    logic                   base_r_valid;

    fj_cpr_redo #(
        .CONSOLIDATOR_EN(CONSOLIDATOR_EN)
    ) u_redo (
        .i_clk             (i_clk),
        .i_rst_n           (i_rst_n),
        .i_cfg             (i_cfg),
        .i_enable          (i_redo_on),
        .i_start           (i_redo_start),
        .o_start_done      (o_redo_start_done),
        .o_start_fail      (o_start_fail),
        .i_restore         (i_restore_active),
        .o_busy            (o_redo_busy),
        .o_mram_idle       (o_redo_idle),
        .i_redo_boundary   (i_redo_boundary),
        .i_gen             (i_epoch_gen),
        .i_mid             (i_sched_mid),
        .i_overrun         (i_sched_overrun),
        .o_hold_commit     (o_redo_hold_commit),
        .o_hold_job        (o_redo_hold_job),
        .o_force_redo      (o_redo_force),
        .i_prev_valid      (i_prev_valid),
        .i_prev_slot       (i_prev_slot),
        .i_prev_gen        (i_prev_gen),
        .i_prev_int_count  (i_prev_int_count),
        .i_prev_leaf_count (i_prev_leaf_count),
        .i_prev_synced     (i_prev_synced),
        .i_prev_flushed    (i_prev_flushed),
        .o_fwd_done        (o_fwd_done),
        .o_prev_drop       (o_prev_drop),
        .i_trie_lost       (i_trie_lost),
        .i_trie_lost_level (i_trie_lost_level),
        .o_alloc_valid     (o_alloc_valid),
        .o_alloc_ptr       (o_alloc_ptr),
        .o_alloc_exhausted (o_alloc_exhausted),
        .i_alloc_take      (i_alloc_take),
        .o_alloc_reset     (o_alloc_reset),
        .o_pclaim_valid    (o_pclaim_valid),
        .i_pclaim_ready    (i_pclaim_ready),
        .o_pclaim_line     (o_pclaim_line),
        .o_pclaim_tag      (o_pclaim_tag),
        .i_pclaim_rsp_valid(i_pclaim_rsp_valid),
        .i_pclaim_rsp      (i_pclaim_rsp),
        .o_scan_valid      (o_scan_valid),
        .i_scan_ready      (i_scan_ready),
        .o_scan            (o_scan),
        .o_fold_valid      (o_fold_valid),
        .i_fold_ready      (i_fold_ready),
        .o_fold            (o_fold),
        .i_write_busy      (!i_icpt_idle),
        .o_claim_valid     (o_claim_valid),
        .i_claim_ready     (i_claim_take),
        .o_claim_tag       (o_claim_tag),
        .o_claim_line      (o_claim_line),
        .i_claim_granted   (i_claim_granted),
        .o_claim_drop_valid(o_claim_drop_valid),
        .o_claim_drop_tag  (o_claim_drop_tag),
        .i_fwd_idle        (i_undo_fwd_idle),
        .i_fwd_err         (i_undo_fwd_error),
        .i_fwd_exhausted   (i_fwd_exhausted),
        .i_rb_cross        (i_rb_cross),
        .o_rb_cross_done   (o_rb_cross_done),
        .i_rb_folded       (i_rb_folded),
        .i_rs_start        (i_rs_start),
        .i_rs_done         (o_rs_done),
        .i_rs_ok           (o_rs_result.ok),
        .i_rs_new_sb       (rs_new_sb),
        .i_rs_new_slot     (rs_new_slot),
        .i_rs_tail_words   (rs_tail_words),
        .o_redo_status     (o_redo_status),
        .o_sb_seq          (o_sb_seq),
        .o_redo_gen        (o_redo_gen),
        .o_free_places     (o_free_places),
        .o_ev_valid        (o_redo_ev_valid),
        .o_ev              (o_redo_ev),
        .o_irq_commit      (o_redo_irq_commit),
        .o_irq_abort       (o_redo_irq_abort),
        .o_irq_point_lost  (o_redo_irq_point_lost),
        .o_cnt_commit      (o_cnt_commit),
        .o_cnt_abort       (o_cnt_redo_abort),
        .o_cnt_ring_bad    (o_cnt_ring_bad),
        .o_cnt_copied      (o_cnt_copied),
        .o_dram_ar_valid   (o_redo_ar_valid),
        .i_dram_ar_ready   (i_redo_ar_ready),
        .o_dram_ar         (o_redo_ar),
        .i_dram_r_valid    (i_recov_r_valid && i_dram_r.id[IID_W-1]),
        .i_dram_r          (i_dram_r),
        .o_mram_stop       (mram_stop),
        .i_mram_idle       (mram_idle && i_undo_fwd_idle),
        .o_copy_aw_valid   (copy_aw_valid),
        .i_copy_aw_ready   (copy_aw_ready),
        .o_copy_aw         (copy_aw),
        .o_copy_w_valid    (copy_w_valid),
        .i_copy_w_ready    (copy_w_ready),
        .o_copy_w          (copy_w),
        .i_copy_b_valid    (copy_b_valid),
        .o_copy_ar_valid   (copy_ar_valid),
        .i_copy_ar_ready   (copy_ar_ready),
        .o_copy_ar         (copy_ar),
        .i_copy_r_valid    (copy_r_valid),
        .o_commit_aw_valid (commit_aw_valid),
        .i_commit_aw_ready (commit_aw_ready),
        .o_commit_aw       (commit_aw),
        .o_commit_w_valid  (commit_w_valid),
        .i_commit_w_ready  (commit_w_ready),
        .o_commit_w        (commit_w),
        .i_commit_b_valid  (commit_b_valid),
        .o_commit_ar_valid (commit_ar_valid),
        .i_commit_ar_ready (commit_ar_ready),
        .o_commit_ar       (commit_ar),
        .i_commit_r_valid  (commit_r_valid),
        .o_base_aw_valid   (base_aw_valid),
        .i_base_aw_ready   (base_aw_ready),
        .o_base_aw         (base_aw),
        .o_base_w_valid    (base_w_valid),
        .i_base_w_ready    (base_w_ready),
        .o_base_w          (base_w),
        .i_base_b_valid    (base_b_valid),
        .o_base_ar_valid   (base_ar_valid),
        .i_base_ar_ready   (base_ar_ready),
        .o_base_ar         (base_ar),
        .i_base_r_valid    (base_r_valid),
        .i_mram_b          (o_mram_b),
        .i_mram_r          (o_mram_r)
    );

    fj_cpr_redo_mram u_redo_mram (
        .i_clk               (i_clk),
        .i_rst_n             (i_rst_n),
        .i_cfg               (i_cfg),
        .i_stop              (mram_stop),
        .o_idle              (mram_idle),
        .i_rs_start          (i_rs_start),
        .i_rs_position       (i_rs_position),
        .i_rs_abandon        (i_rs_abandon),
        .o_rs_busy           (o_rs_busy),
        .o_rs_done           (o_rs_done),
        .o_rs_result         (o_rs_result),
        .o_rs_gen            (o_rs_gen),
        .o_rs_new_sb         (rs_new_sb),
        .o_rs_new_slot       (rs_new_slot),
        .o_rs_tail_words     (rs_tail_words),
        .o_rs_aw_valid       (o_rs_aw_valid),
        .i_rs_aw_ready       (i_rs_aw_ready),
        .o_rs_aw             (o_rs_aw),
        .o_rs_w_valid        (o_rs_w_valid),
        .i_rs_w_ready        (i_rs_w_ready),
        .o_rs_w              (o_rs_w),
        .i_rs_b_valid        (i_rs_b_valid),
        .i_rs_b              (i_dram_b),
        .o_rs_ev_valid       (o_rs_ev_valid),
        .o_rs_ev             (o_rs_ev),
        .i_fwd_aw_valid      (i_fwd_aw_valid),
        .o_fwd_aw_ready      (o_fwd_aw_ready),
        .i_fwd_aw            (i_fwd_aw),
        .i_fwd_w_valid       (i_fwd_w_valid),
        .o_fwd_w_ready       (o_fwd_w_ready),
        .i_fwd_w             (i_fwd_w),
        .o_fwd_b_valid       (o_fwd_b_valid),
        .i_fwd_ar_valid      (i_fwd_ar_valid),
        .o_fwd_ar_ready      (o_fwd_ar_ready),
        .i_fwd_ar            (i_fwd_ar),
        .o_fwd_r_valid       (o_fwd_r_valid),
        .i_copy_aw_valid     (copy_aw_valid),
        .o_copy_aw_ready     (copy_aw_ready),
        .i_copy_aw           (copy_aw),
        .i_copy_w_valid      (copy_w_valid),
        .o_copy_w_ready      (copy_w_ready),
        .i_copy_w            (copy_w),
        .o_copy_b_valid      (copy_b_valid),
        .i_copy_ar_valid     (copy_ar_valid),
        .o_copy_ar_ready     (copy_ar_ready),
        .i_copy_ar           (copy_ar),
        .o_copy_r_valid      (copy_r_valid),
        .i_commit_aw_valid   (commit_aw_valid),
        .o_commit_aw_ready   (commit_aw_ready),
        .i_commit_aw         (commit_aw),
        .i_commit_w_valid    (commit_w_valid),
        .o_commit_w_ready    (commit_w_ready),
        .i_commit_w          (commit_w),
        .o_commit_b_valid    (commit_b_valid),
        .i_commit_ar_valid   (commit_ar_valid),
        .o_commit_ar_ready   (commit_ar_ready),
        .i_commit_ar         (commit_ar),
        .o_commit_r_valid    (commit_r_valid),
        .i_base_aw_valid     (base_aw_valid),
        .o_base_aw_ready     (base_aw_ready),
        .i_base_aw           (base_aw),
        .i_base_w_valid      (base_w_valid),
        .o_base_w_ready      (base_w_ready),
        .i_base_w            (base_w),
        .o_base_b_valid      (base_b_valid),
        .i_base_ar_valid     (base_ar_valid),
        .o_base_ar_ready     (base_ar_ready),
        .i_base_ar           (base_ar),
        .o_base_r_valid      (base_r_valid),
        .o_mram_b            (o_mram_b),
        .o_mram_r            (o_mram_r),
        .o_guard_hit         (o_mram_guard_hit),
        .o_guard_client      (o_mram_guard_client),
        .o_guard_addr        (o_mram_guard_addr),
        .o_m_mram_axi_awvalid(o_m_mram_axi_awvalid),
        .i_m_mram_axi_awready(i_m_mram_axi_awready),
        .o_m_mram_axi_awid   (o_m_mram_axi_awid),
        .o_m_mram_axi_awaddr (o_m_mram_axi_awaddr),
        .o_m_mram_axi_awlen  (o_m_mram_axi_awlen),
        .o_m_mram_axi_awsize (o_m_mram_axi_awsize),
        .o_m_mram_axi_awburst(o_m_mram_axi_awburst),
        .o_m_mram_axi_wvalid (o_m_mram_axi_wvalid),
        .i_m_mram_axi_wready (i_m_mram_axi_wready),
        .o_m_mram_axi_wdata  (o_m_mram_axi_wdata),
        .o_m_mram_axi_wstrb  (o_m_mram_axi_wstrb),
        .o_m_mram_axi_wlast  (o_m_mram_axi_wlast),
        .i_m_mram_axi_bvalid (i_m_mram_axi_bvalid),
        .o_m_mram_axi_bready (o_m_mram_axi_bready),
        .i_m_mram_axi_bid    (i_m_mram_axi_bid),
        .i_m_mram_axi_bresp  (i_m_mram_axi_bresp),
        .o_m_mram_axi_arvalid(o_m_mram_axi_arvalid),
        .i_m_mram_axi_arready(i_m_mram_axi_arready),
        .o_m_mram_axi_arid   (o_m_mram_axi_arid),
        .o_m_mram_axi_araddr (o_m_mram_axi_araddr),
        .o_m_mram_axi_arlen  (o_m_mram_axi_arlen),
        .o_m_mram_axi_arsize (o_m_mram_axi_arsize),
        .o_m_mram_axi_arburst(o_m_mram_axi_arburst),
        .i_m_mram_axi_rvalid (i_m_mram_axi_rvalid),
        .o_m_mram_axi_rready (o_m_mram_axi_rready),
        .i_m_mram_axi_rid    (i_m_mram_axi_rid),
        .i_m_mram_axi_rdata  (i_m_mram_axi_rdata),
        .i_m_mram_axi_rresp  (i_m_mram_axi_rresp),
        .i_m_mram_axi_rlast  (i_m_mram_axi_rlast)
    );
  end else begin : g_no_redo
    // Undo-only part: no redo cluster and no MRAM traffic

    // Inputs that only the redo cluster reads
    logic unused_inputs;
    assign unused_inputs = ^{i_clk, i_rst_n, i_cfg, i_epoch_gen, i_redo_boundary, i_trie_lost,
                             i_icpt_idle, i_recov_r_valid, i_dram_b, i_dram_r};

    assign o_rs_busy = 1'b0;
    assign o_rs_done = 1'b0;
    assign o_rs_result = '0;
    assign o_rs_gen = '0;
    assign o_rs_ev_valid = 1'b0;
    assign o_rs_ev = '0;
    assign o_rs_aw_valid = 1'b0;
    assign o_rs_aw = '0;
    assign o_rs_w_valid = 1'b0;
    assign o_rs_w = '0;

    logic unused_trie_lost_level;
    assign unused_trie_lost_level = i_trie_lost_level;

    logic unused_restore_control;
    assign unused_restore_control = ^{i_rs_start, i_rs_position, i_rs_abandon, i_rs_aw_ready,
                                      i_rs_w_ready, i_rs_b_valid};
    assign o_redo_start_done = 1'b0;
    assign o_start_fail = 1'b0;
    assign o_redo_busy = 1'b0;
    assign o_redo_idle = 1'b1;
    assign o_redo_hold_commit = 1'b0;
    assign o_redo_hold_job = 1'b0;
    assign o_redo_force = 1'b0;
    assign o_fwd_done = 1'b1;
    assign o_prev_drop = 1'b0;
    assign o_alloc_valid = 1'b0;
    assign o_alloc_ptr = '0;
    assign o_alloc_exhausted = 1'b1;
    assign o_alloc_reset = 1'b0;
    assign o_pclaim_valid = 1'b0;
    assign o_pclaim_line = '0;
    assign o_pclaim_tag = '0;
    assign o_scan_valid = 1'b0;
    assign o_scan = '0;
    assign o_fold_valid = 1'b0;
    assign o_fold = '0;
    assign o_claim_valid = 1'b0;
    assign o_claim_tag = '0;
    assign o_claim_line = '0;
    assign o_claim_drop_valid = 1'b0;
    assign o_claim_drop_tag = '0;
    assign o_rb_cross_done = i_rb_cross;
    assign o_redo_status = '0;
    assign o_sb_seq = '0;
    assign o_redo_gen = '0;
    assign o_free_places = '0;
    assign o_redo_ev_valid = 1'b0;
    assign o_redo_ev = '0;
    assign o_redo_irq_commit = 1'b0;
    assign o_redo_irq_abort = 1'b0;
    assign o_redo_irq_point_lost = 1'b0;
    assign o_cnt_commit = 1'b0;
    assign o_cnt_redo_abort = 1'b0;
    assign o_cnt_ring_bad = 1'b0;
    assign o_cnt_copied = 1'b0;
    assign o_redo_ar_valid = 1'b0;
    assign o_redo_ar = '0;

    assign o_fwd_aw_ready = 1'b0;
    assign o_fwd_w_ready = 1'b0;
    assign o_fwd_b_valid = 1'b0;
    assign o_fwd_ar_ready = 1'b0;
    assign o_fwd_r_valid = 1'b0;
    assign o_mram_b = '0;
    assign o_mram_r = '0;
    assign o_mram_guard_hit = 1'b0;
    assign o_mram_guard_client = '0;
    assign o_mram_guard_addr = '0;

    assign o_m_mram_axi_awvalid = 1'b0;
    assign o_m_mram_axi_awid = '0;
    assign o_m_mram_axi_awaddr = '0;
    assign o_m_mram_axi_awlen = '0;
    assign o_m_mram_axi_awsize = '0;
    assign o_m_mram_axi_awburst = '0;
    assign o_m_mram_axi_wvalid = 1'b0;
    assign o_m_mram_axi_wdata = '0;
    assign o_m_mram_axi_wstrb = '0;
    assign o_m_mram_axi_wlast = 1'b0;
    assign o_m_mram_axi_bready = 1'b0;
    assign o_m_mram_axi_arvalid = 1'b0;
    assign o_m_mram_axi_arid = '0;
    assign o_m_mram_axi_araddr = '0;
    assign o_m_mram_axi_arlen = '0;
    assign o_m_mram_axi_arsize = '0;
    assign o_m_mram_axi_arburst = '0;
    assign o_m_mram_axi_rready = 1'b0;

    logic unused_mram;
    assign unused_mram = ^{i_m_mram_axi_awready, i_m_mram_axi_wready, i_m_mram_axi_bvalid,
                           i_m_mram_axi_bid, i_m_mram_axi_bresp, i_m_mram_axi_arready,
                           i_m_mram_axi_rvalid, i_m_mram_axi_rid, i_m_mram_axi_rdata,
                           i_m_mram_axi_rresp, i_m_mram_axi_rlast, i_fwd_aw_valid, i_fwd_aw,
                           i_fwd_w_valid, i_fwd_w, i_fwd_ar_valid, i_fwd_ar, i_redo_ar_ready,
                           i_pclaim_ready, i_pclaim_rsp_valid, i_pclaim_rsp, i_scan_ready,
                           i_fold_ready, i_alloc_take, i_prev_valid, i_prev_slot, i_prev_gen,
                           i_prev_int_count, i_prev_leaf_count, i_prev_synced, i_prev_flushed,
                           i_fwd_exhausted, i_claim_take, i_claim_granted, i_undo_fwd_idle,
                           i_undo_fwd_error, i_rb_folded, i_sched_mid, i_sched_overrun, i_redo_on,
                           i_redo_start, i_restore_active};
  end

endmodule
