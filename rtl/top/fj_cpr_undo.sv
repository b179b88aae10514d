// =============================================================================
// fj_cpr_undo.sv : undo engine, control and DRAM master
// =============================================================================

module fj_cpr_undo
  import fj_cpr_pkg::*;
#(
    parameter bit          REDO_EN         = 1'b1,
    parameter bit          CONSOLIDATOR_EN = 1'b1,
    parameter int unsigned S_ID_W          = 6
) (
    input logic i_clk,
    input logic i_rst_n,

    // L2 slave
    input  logic              i_s_axi_awvalid,
    output logic              o_s_axi_awready,
    input  logic [S_ID_W-1:0] i_s_axi_awid,
    input  logic [  PA_W-1:0] i_s_axi_awaddr,
    input  logic [       7:0] i_s_axi_awlen,
    input  logic [       2:0] i_s_axi_awsize,
    input  logic [       1:0] i_s_axi_awburst,
    input  logic              i_s_axi_wvalid,
    output logic              o_s_axi_wready,
    input  logic [DATA_W-1:0] i_s_axi_wdata,
    input  logic [STRB_W-1:0] i_s_axi_wstrb,
    input  logic              i_s_axi_wlast,
    output logic              o_s_axi_bvalid,
    input  logic              i_s_axi_bready,
    output logic [S_ID_W-1:0] o_s_axi_bid,
    output logic [       1:0] o_s_axi_bresp,
    input  logic              i_s_axi_arvalid,
    output logic              o_s_axi_arready,
    input  logic [S_ID_W-1:0] i_s_axi_arid,
    input  logic [  PA_W-1:0] i_s_axi_araddr,
    input  logic [       7:0] i_s_axi_arlen,
    input  logic [       2:0] i_s_axi_arsize,
    input  logic [       1:0] i_s_axi_arburst,
    output logic              o_s_axi_rvalid,
    input  logic              i_s_axi_rready,
    output logic [S_ID_W-1:0] o_s_axi_rid,
    output logic [DATA_W-1:0] o_s_axi_rdata,
    output logic [       1:0] o_s_axi_rresp,
    output logic              o_s_axi_rlast,

    // DRAM master
    output logic              o_m_dram_axi_awvalid,
    input  logic              i_m_dram_axi_awready,
    output logic [M_ID_W-1:0] o_m_dram_axi_awid,
    output logic [  PA_W-1:0] o_m_dram_axi_awaddr,
    output logic [       7:0] o_m_dram_axi_awlen,
    output logic [       2:0] o_m_dram_axi_awsize,
    output logic [       1:0] o_m_dram_axi_awburst,
    output logic              o_m_dram_axi_wvalid,
    input  logic              i_m_dram_axi_wready,
    output logic [DATA_W-1:0] o_m_dram_axi_wdata,
    output logic [STRB_W-1:0] o_m_dram_axi_wstrb,
    output logic              o_m_dram_axi_wlast,
    input  logic              i_m_dram_axi_bvalid,
    output logic              o_m_dram_axi_bready,
    input  logic [M_ID_W-1:0] i_m_dram_axi_bid,
    input  logic [       1:0] i_m_dram_axi_bresp,
    output logic              o_m_dram_axi_arvalid,
    input  logic              i_m_dram_axi_arready,
    output logic [M_ID_W-1:0] o_m_dram_axi_arid,
    output logic [  PA_W-1:0] o_m_dram_axi_araddr,
    output logic [       7:0] o_m_dram_axi_arlen,
    output logic [       2:0] o_m_dram_axi_arsize,
    output logic [       1:0] o_m_dram_axi_arburst,
    input  logic              i_m_dram_axi_rvalid,
    output logic              o_m_dram_axi_rready,
    input  logic [M_ID_W-1:0] i_m_dram_axi_rid,
    input  logic [DATA_W-1:0] i_m_dram_axi_rdata,
    input  logic [       1:0] i_m_dram_axi_rresp,
    input  logic              i_m_dram_axi_rlast,

    // Ownership hint
    input  logic            i_hint_valid,
    output logic            o_hint_ready,
    input  logic [PA_W-1:0] i_hint_addr,

    // Quiesce
    output logic o_quiesce_req,
    output logic o_quiesce_mode,
    input  logic i_quiesce_ack,

    // Error intake
    input logic [  ERR_LINES-1:0] i_err_valid,
    input logic [2*ERR_LINES-1:0] i_err_class,

    // APB4
    input  logic        i_apb_psel,
    input  logic        i_apb_penable,
    input  logic        i_apb_pwrite,
    input  logic [11:0] i_apb_paddr,
    input  logic [31:0] i_apb_pwdata,
    input  logic [ 3:0] i_apb_pstrb,
    input  logic [ 2:0] i_apb_pprot,
    output logic        o_apb_pready,
    output logic [31:0] o_apb_prdata,
    output logic        o_apb_pslverr,
    output logic        o_irq,

    // Configuration and control
    output cfg_t o_cfg,

    // Scheduler
    output gen_t o_epoch_gen,
    output logic o_redo_boundary,

    // Trie
    input  logic       i_pclaim_valid,
    output logic       o_pclaim_ready,
    input  line_t      i_pclaim_line,
    input  claim_tag_t i_pclaim_tag,
    output logic       o_pclaim_rsp_valid,
    output claim_rsp_t o_pclaim_rsp,
    input  logic       i_scan_valid,
    output logic       o_scan_ready,
    input  scan_req_t  i_scan,
    input  logic       i_fwd_done,
    input  logic       i_fold_valid,
    output logic       o_fold_ready,
    input  fold_req_t  i_fold,
    input  logic       i_alloc_valid,
    input  mptr_t      i_alloc_ptr,
    input  logic       i_alloc_exhausted,
    output logic       o_alloc_take,
    input  logic       i_alloc_reset,
    output slot_t      o_prev_slot,
    output logic       o_prev_valid,
    output gen_t       o_prev_gen,
    output node_t      o_prev_int_count,
    output node_t      o_prev_leaf_count,
    output logic       o_prev_synced,
    output logic       o_prev_flushed,
    input  logic       i_prev_drop,
    output logic       o_fwd_exhausted,
    output logic       o_trie_lost,
    output logic       o_trie_lost_level,

    // Interceptor
    input  logic                           i_claim_valid,
    input  claim_tag_t                     i_claim_tag,
    input  line_t                          i_claim_line,
    input  logic                           i_claim_drop_valid,
    input  claim_tag_t                     i_claim_drop_tag,
    output logic       [CLAIM_ENTRIES-1:0] o_claim_granted,
    output logic                           o_icpt_idle,
    output logic                           o_claim_take,

    // Undo-log writer
    output logic o_undo_fwd_error,
    output logic o_undo_fwd_idle,

    // Restore from MRAM
    output logic             o_restore_active,
    input  rs_result_t       i_rs_result,
    input  gen_t             i_rs_gen,
    output logic             o_rs_start,
    output logic       [3:0] o_rs_position,
    output logic             o_rs_abandon,
    input  logic             i_rs_busy,
    input  logic             i_rs_done,
    input  logic             i_rs_aw_valid,
    output logic             o_rs_aw_ready,
    input  mem_a_t           i_rs_aw,
    input  logic             i_rs_w_valid,
    output logic             o_rs_w_ready,
    input  mem_w_t           i_rs_w,
    output logic             o_rs_b_valid,
    input  logic             i_rs_ev_valid,
    input  log_ent_t         i_rs_ev,

    // Redo cluster control and status
    input  logic            i_start_fail,
    input  logic            i_redo_start_done,
    input  logic            i_redo_hold_commit,
    input  logic            i_redo_hold_job,
    input  logic            i_redo_force,
    output logic            o_sched_mid,
    output logic            o_sched_overrun,
    input  logic            i_redo_ev_valid,
    input  log_ent_t        i_redo_ev,
    input  logic            i_redo_irq_commit,
    input  logic            i_redo_irq_abort,
    input  logic            i_redo_irq_point_lost,
    input  logic            i_cnt_commit,
    input  logic            i_cnt_redo_abort,
    input  logic            i_cnt_ring_bad,
    input  logic            i_cnt_copied,
    input  logic            i_redo_idle,
    input  logic            i_redo_busy,
    output logic            o_redo_start,
    input  logic     [15:0] i_redo_status,
    input  logic     [63:0] i_sb_seq,
    input  logic     [31:0] i_redo_gen,
    input  logic     [31:0] i_free_places,
    output logic            o_redo_on,

    // Rollback across a redo boundary
    output logic o_rb_cross,
    input  logic i_rb_cross_done,
    output logic o_rb_folded,

    // DRAM reads of the redo cluster
    output logic   o_recov_r_valid,
    input  logic   i_redo_ar_valid,
    output logic   o_redo_ar_ready,
    input  mem_a_t i_redo_ar,

    // DRAM responses
    output mem_b_t o_dram_b,
    output mem_r_t o_dram_r,

    // MRAM client of the forwards
    output logic   o_fwd_aw_valid,
    input  logic   i_fwd_aw_ready,
    output mem_a_t o_fwd_aw,
    output logic   o_fwd_w_valid,
    input  logic   i_fwd_w_ready,
    output mem_w_t o_fwd_w,
    input  logic   i_fwd_b_valid,
    output logic   o_fwd_ar_valid,
    input  logic   i_fwd_ar_ready,
    output mem_a_t o_fwd_ar,
    input  logic   i_fwd_r_valid,
    input  mem_b_t i_mram_b,
    input  mem_r_t i_mram_r,

    // MRAM guard
    input logic             i_mram_guard_hit,
    input logic [SRC_W-1:0] i_mram_guard_client,
    input pa_t              i_mram_guard_addr
);

  // ===========================================================================
  // Unit connections
  // ===========================================================================
  localparam int unsigned SEG_CNT_W = $clog2(RETAINED + 1);

  // Configuration and control
  logic enable;
  logic unit_start;
  logic scrub_tick;

  // Scheduler
  epoch_t epoch;
  logic advance;

  // Decision pipeline
  logic filter_busy;

  // Trie
  logic trie_start_done;
  logic slot_ready;
  logic boundary_wait;
  logic mark_pend;
  pa_t lost_addr;
  logic trie_idle;

  // Undo-log writer
  seg_t [RETAINED-1:0] seg_table;
  logic [SEG_CNT_W-1:0] seg_count;
  ring_pos_t wr_pos;
  seq_t next_seq;
  logic undo_abort;
  logic undo_discard_error;
  fj_undo_wr_pkg::undo_abort_e undo_abort_cause;
  pa_t undo_abort_addr;
  logic undo_aborted;
  logic undo_dropped;
  logic cnt_fwd;
  logic undo_idle;

  // Recovery
  logic truncate_valid;
  logic [3:0] truncate_depth;
  logic block;

  logic tracking_lost_r;
  logic recov_aw_valid;
  logic recov_aw_ready;
  mem_a_t recov_aw;
  logic recov_w_valid;
  logic recov_w_ready;
  mem_w_t recov_w;
  logic recov_b_valid;
  logic recov_ar_valid;
  logic recov_ar_ready;
  mem_a_t recov_ar;

  // ECC events
  logic icpt_ecc_corr;
  logic icpt_ecc_uncorr;
  logic flt_ecc_corr;
  logic flt_ecc_uncorr;
  logic trie_ecc_corr;
  logic trie_ecc_uncorr;

  // Counter pulses
  logic cnt_write;
  logic cnt_hint;
  logic cnt_hit;
  logic cnt_trie_hit;
  logic cnt_record;

  // DRAM clients: 0 L2, 1 undo writer, 2 trie walker, 3 recovery
  logic d_guard_hit;
  logic [SRC_W-1:0] d_guard_client;
  pa_t d_guard_addr;

  logic claim_hold;

  // ===========================================================================
  // Control cluster
  // ===========================================================================
  fj_cpr_ctl #(
      .REDO_EN        (REDO_EN),
      .CONSOLIDATOR_EN(CONSOLIDATOR_EN)
  ) u_control (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .o_quiesce_req        (o_quiesce_req),
      .o_quiesce_mode       (o_quiesce_mode),
      .i_quiesce_ack        (i_quiesce_ack),
      .i_err_valid          (i_err_valid),
      .i_err_class          (i_err_class),
      .i_apb_psel           (i_apb_psel),
      .i_apb_penable        (i_apb_penable),
      .i_apb_pwrite         (i_apb_pwrite),
      .i_apb_paddr          (i_apb_paddr),
      .i_apb_pwdata         (i_apb_pwdata),
      .i_apb_pstrb          (i_apb_pstrb),
      .i_apb_pprot          (i_apb_pprot),
      .o_apb_pready         (o_apb_pready),
      .o_apb_prdata         (o_apb_prdata),
      .o_apb_pslverr        (o_apb_pslverr),
      .o_irq                (o_irq),
      .o_cfg                (o_cfg),
      .o_enable             (enable),
      .o_unit_start         (unit_start),
      .o_scrub_tick         (scrub_tick),
      .o_epoch_gen          (o_epoch_gen),
      .o_redo_boundary      (o_redo_boundary),
      .o_boundary_wait      (boundary_wait),
      .o_epoch              (epoch),
      .o_advance            (advance),
      .i_trie_lost          (o_trie_lost),
      .i_trie_start_done    (trie_start_done),
      .i_slot_ready         (slot_ready),
      .i_mark_pend          (mark_pend),
      .i_lost_addr          (lost_addr),
      .i_trie_idle          (trie_idle),
      .i_icpt_idle          (o_icpt_idle),
      .o_claim_hold         (claim_hold),
      .o_restore_active     (o_restore_active),
      .i_rs_result          (i_rs_result),
      .i_rs_gen             (i_rs_gen),
      .o_rs_start           (o_rs_start),
      .o_rs_position        (o_rs_position),
      .o_rs_abandon         (o_rs_abandon),
      .i_rs_busy            (i_rs_busy),
      .i_rs_done            (i_rs_done),
      .i_rs_aw_valid        (i_rs_aw_valid),
      .o_rs_aw_ready        (o_rs_aw_ready),
      .i_rs_aw              (i_rs_aw),
      .i_rs_w_valid         (i_rs_w_valid),
      .o_rs_w_ready         (o_rs_w_ready),
      .i_rs_w               (i_rs_w),
      .o_rs_b_valid         (o_rs_b_valid),
      .i_rs_ev_valid        (i_rs_ev_valid),
      .i_rs_ev              (i_rs_ev),
      .i_start_fail         (i_start_fail),
      .i_redo_start_done    (i_redo_start_done),
      .i_redo_hold_commit   (i_redo_hold_commit),
      .i_redo_hold_job      (i_redo_hold_job),
      .i_redo_force         (i_redo_force),
      .o_sched_mid          (o_sched_mid),
      .o_sched_overrun      (o_sched_overrun),
      .i_redo_ev_valid      (i_redo_ev_valid),
      .i_redo_ev            (i_redo_ev),
      .i_redo_irq_commit    (i_redo_irq_commit),
      .i_redo_irq_abort     (i_redo_irq_abort),
      .i_redo_irq_point_lost(i_redo_irq_point_lost),
      .i_cnt_commit         (i_cnt_commit),
      .i_cnt_redo_abort     (i_cnt_redo_abort),
      .i_cnt_ring_bad       (i_cnt_ring_bad),
      .i_cnt_copied         (i_cnt_copied),
      .i_redo_idle          (i_redo_idle),
      .i_redo_busy          (i_redo_busy),
      .o_redo_start         (o_redo_start),
      .i_redo_status        (i_redo_status),
      .i_sb_seq             (i_sb_seq),
      .i_redo_gen           (i_redo_gen),
      .i_free_places        (i_free_places),
      .o_redo_on            (o_redo_on),
      .o_rb_cross           (o_rb_cross),
      .i_rb_cross_done      (i_rb_cross_done),
      .o_rb_folded          (o_rb_folded),
      .i_recov_r_valid      (o_recov_r_valid),
      .i_dram_b             (o_dram_b),
      .i_dram_r             (o_dram_r),
      .i_mram_guard_hit     (i_mram_guard_hit),
      .i_mram_guard_client  (i_mram_guard_client),
      .i_mram_guard_addr    (i_mram_guard_addr),
      .i_filter_busy        (filter_busy),
      .i_seg_table          (seg_table),
      .i_seg_count          (seg_count),
      .i_wr_pos             (wr_pos),
      .i_next_seq           (next_seq),
      .i_undo_abort         (undo_abort),
      .i_undo_discard_error (undo_discard_error),
      .i_undo_abort_cause   (undo_abort_cause),
      .i_undo_abort_addr    (undo_abort_addr),
      .i_undo_aborted       (undo_aborted),
      .i_undo_dropped       (undo_dropped),
      .i_cnt_fwd            (cnt_fwd),
      .i_undo_idle          (undo_idle),
      .o_truncate_valid     (truncate_valid),
      .o_truncate_depth     (truncate_depth),
      .o_block              (block),
      .o_tracking_lost      (tracking_lost_r),
      .o_recov_aw_valid     (recov_aw_valid),
      .i_recov_aw_ready     (recov_aw_ready),
      .o_recov_aw           (recov_aw),
      .o_recov_w_valid      (recov_w_valid),
      .i_recov_w_ready      (recov_w_ready),
      .o_recov_w            (recov_w),
      .i_recov_b_valid      (recov_b_valid),
      .o_recov_ar_valid     (recov_ar_valid),
      .i_recov_ar_ready     (recov_ar_ready),
      .o_recov_ar           (recov_ar),
      .i_icpt_ecc_corr      (icpt_ecc_corr),
      .i_icpt_ecc_uncorr    (icpt_ecc_uncorr),
      .i_flt_ecc_corr       (flt_ecc_corr),
      .i_flt_ecc_uncorr     (flt_ecc_uncorr),
      .i_trie_ecc_corr      (trie_ecc_corr),
      .i_trie_ecc_uncorr    (trie_ecc_uncorr),
      .i_cnt_write          (cnt_write),
      .i_cnt_hint           (cnt_hint),
      .i_cnt_hit            (cnt_hit),
      .i_cnt_trie_hit       (cnt_trie_hit),
      .i_cnt_record         (cnt_record),
      .i_dram_guard_hit     (d_guard_hit),
      .i_dram_guard_client  (d_guard_client),
      .i_dram_guard_addr    (d_guard_addr)
  );

  // ===========================================================================
  // Write-path cluster
  // ===========================================================================
  fj_cpr_write #(
      .REDO_EN(REDO_EN),
      .S_ID_W (S_ID_W)
  ) u_write (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_s_axi_awvalid     (i_s_axi_awvalid),
      .o_s_axi_awready     (o_s_axi_awready),
      .i_s_axi_awid        (i_s_axi_awid),
      .i_s_axi_awaddr      (i_s_axi_awaddr),
      .i_s_axi_awlen       (i_s_axi_awlen),
      .i_s_axi_awsize      (i_s_axi_awsize),
      .i_s_axi_awburst     (i_s_axi_awburst),
      .i_s_axi_wvalid      (i_s_axi_wvalid),
      .o_s_axi_wready      (o_s_axi_wready),
      .i_s_axi_wdata       (i_s_axi_wdata),
      .i_s_axi_wstrb       (i_s_axi_wstrb),
      .i_s_axi_wlast       (i_s_axi_wlast),
      .o_s_axi_bvalid      (o_s_axi_bvalid),
      .i_s_axi_bready      (i_s_axi_bready),
      .o_s_axi_bid         (o_s_axi_bid),
      .o_s_axi_bresp       (o_s_axi_bresp),
      .i_s_axi_arvalid     (i_s_axi_arvalid),
      .o_s_axi_arready     (o_s_axi_arready),
      .i_s_axi_arid        (i_s_axi_arid),
      .i_s_axi_araddr      (i_s_axi_araddr),
      .i_s_axi_arlen       (i_s_axi_arlen),
      .i_s_axi_arsize      (i_s_axi_arsize),
      .i_s_axi_arburst     (i_s_axi_arburst),
      .o_s_axi_rvalid      (o_s_axi_rvalid),
      .i_s_axi_rready      (i_s_axi_rready),
      .o_s_axi_rid         (o_s_axi_rid),
      .o_s_axi_rdata       (o_s_axi_rdata),
      .o_s_axi_rresp       (o_s_axi_rresp),
      .o_s_axi_rlast       (o_s_axi_rlast),
      .o_m_dram_axi_awvalid(o_m_dram_axi_awvalid),
      .i_m_dram_axi_awready(i_m_dram_axi_awready),
      .o_m_dram_axi_awid   (o_m_dram_axi_awid),
      .o_m_dram_axi_awaddr (o_m_dram_axi_awaddr),
      .o_m_dram_axi_awlen  (o_m_dram_axi_awlen),
      .o_m_dram_axi_awsize (o_m_dram_axi_awsize),
      .o_m_dram_axi_awburst(o_m_dram_axi_awburst),
      .o_m_dram_axi_wvalid (o_m_dram_axi_wvalid),
      .i_m_dram_axi_wready (i_m_dram_axi_wready),
      .o_m_dram_axi_wdata  (o_m_dram_axi_wdata),
      .o_m_dram_axi_wstrb  (o_m_dram_axi_wstrb),
      .o_m_dram_axi_wlast  (o_m_dram_axi_wlast),
      .i_m_dram_axi_bvalid (i_m_dram_axi_bvalid),
      .o_m_dram_axi_bready (o_m_dram_axi_bready),
      .i_m_dram_axi_bid    (i_m_dram_axi_bid),
      .i_m_dram_axi_bresp  (i_m_dram_axi_bresp),
      .o_m_dram_axi_arvalid(o_m_dram_axi_arvalid),
      .i_m_dram_axi_arready(i_m_dram_axi_arready),
      .o_m_dram_axi_arid   (o_m_dram_axi_arid),
      .o_m_dram_axi_araddr (o_m_dram_axi_araddr),
      .o_m_dram_axi_arlen  (o_m_dram_axi_arlen),
      .o_m_dram_axi_arsize (o_m_dram_axi_arsize),
      .o_m_dram_axi_arburst(o_m_dram_axi_arburst),
      .i_m_dram_axi_rvalid (i_m_dram_axi_rvalid),
      .o_m_dram_axi_rready (o_m_dram_axi_rready),
      .i_m_dram_axi_rid    (i_m_dram_axi_rid),
      .i_m_dram_axi_rdata  (i_m_dram_axi_rdata),
      .i_m_dram_axi_rresp  (i_m_dram_axi_rresp),
      .i_m_dram_axi_rlast  (i_m_dram_axi_rlast),
      .i_hint_valid        (i_hint_valid),
      .o_hint_ready        (o_hint_ready),
      .i_hint_addr         (i_hint_addr),
      .i_cfg               (o_cfg),
      .i_enable            (enable),
      .i_unit_start        (unit_start),
      .i_scrub_tick        (scrub_tick),
      .i_redo_boundary     (o_redo_boundary),
      .i_boundary_wait     (boundary_wait),
      .i_epoch             (epoch),
      .i_advance           (advance),
      .i_pclaim_valid      (i_pclaim_valid),
      .o_pclaim_ready      (o_pclaim_ready),
      .i_pclaim_line       (i_pclaim_line),
      .i_pclaim_tag        (i_pclaim_tag),
      .o_pclaim_rsp_valid  (o_pclaim_rsp_valid),
      .o_pclaim_rsp        (o_pclaim_rsp),
      .i_scan_valid        (i_scan_valid),
      .o_scan_ready        (o_scan_ready),
      .i_scan              (i_scan),
      .i_fwd_done          (i_fwd_done),
      .i_fold_valid        (i_fold_valid),
      .o_fold_ready        (o_fold_ready),
      .i_fold              (i_fold),
      .i_alloc_valid       (i_alloc_valid),
      .i_alloc_ptr         (i_alloc_ptr),
      .i_alloc_exhausted   (i_alloc_exhausted),
      .o_alloc_take        (o_alloc_take),
      .i_alloc_reset       (i_alloc_reset),
      .o_prev_slot         (o_prev_slot),
      .o_prev_valid        (o_prev_valid),
      .o_prev_gen          (o_prev_gen),
      .o_prev_int_count    (o_prev_int_count),
      .o_prev_leaf_count   (o_prev_leaf_count),
      .o_prev_synced       (o_prev_synced),
      .o_prev_flushed      (o_prev_flushed),
      .i_prev_drop         (i_prev_drop),
      .o_fwd_exhausted     (o_fwd_exhausted),
      .o_trie_lost         (o_trie_lost),
      .o_trie_lost_level   (o_trie_lost_level),
      .o_trie_start_done   (trie_start_done),
      .o_slot_ready        (slot_ready),
      .o_mark_pend         (mark_pend),
      .o_lost_addr         (lost_addr),
      .o_trie_idle         (trie_idle),
      .i_claim_valid       (i_claim_valid),
      .i_claim_tag         (i_claim_tag),
      .i_claim_line        (i_claim_line),
      .i_claim_drop_valid  (i_claim_drop_valid),
      .i_claim_drop_tag    (i_claim_drop_tag),
      .o_claim_granted     (o_claim_granted),
      .o_icpt_idle         (o_icpt_idle),
      .o_claim_take        (o_claim_take),
      .i_claim_hold        (claim_hold),
      .o_undo_fwd_error    (o_undo_fwd_error),
      .o_undo_fwd_idle     (o_undo_fwd_idle),
      .o_seg_table         (seg_table),
      .o_seg_count         (seg_count),
      .o_wr_pos            (wr_pos),
      .o_next_seq          (next_seq),
      .o_undo_abort        (undo_abort),
      .o_undo_discard_error(undo_discard_error),
      .o_undo_abort_cause  (undo_abort_cause),
      .o_undo_abort_addr   (undo_abort_addr),
      .o_undo_aborted      (undo_aborted),
      .o_undo_dropped      (undo_dropped),
      .o_cnt_fwd           (cnt_fwd),
      .o_undo_idle         (undo_idle),
      .o_recov_r_valid     (o_recov_r_valid),
      .i_redo_ar_valid     (i_redo_ar_valid),
      .o_redo_ar_ready     (o_redo_ar_ready),
      .i_redo_ar           (i_redo_ar),
      .o_dram_b            (o_dram_b),
      .o_dram_r            (o_dram_r),
      .o_fwd_aw_valid      (o_fwd_aw_valid),
      .i_fwd_aw_ready      (i_fwd_aw_ready),
      .o_fwd_aw            (o_fwd_aw),
      .o_fwd_w_valid       (o_fwd_w_valid),
      .i_fwd_w_ready       (i_fwd_w_ready),
      .o_fwd_w             (o_fwd_w),
      .i_fwd_b_valid       (i_fwd_b_valid),
      .o_fwd_ar_valid      (o_fwd_ar_valid),
      .i_fwd_ar_ready      (i_fwd_ar_ready),
      .o_fwd_ar            (o_fwd_ar),
      .i_fwd_r_valid       (i_fwd_r_valid),
      .i_mram_b            (i_mram_b),
      .i_mram_r            (i_mram_r),
      .o_filter_busy       (filter_busy),
      .i_truncate_valid    (truncate_valid),
      .i_truncate_depth    (truncate_depth),
      .i_block             (block),
      .i_tracking_lost     (tracking_lost_r),
      .i_recov_aw_valid    (recov_aw_valid),
      .o_recov_aw_ready    (recov_aw_ready),
      .i_recov_aw          (recov_aw),
      .i_recov_w_valid     (recov_w_valid),
      .o_recov_w_ready     (recov_w_ready),
      .i_recov_w           (recov_w),
      .o_recov_b_valid     (recov_b_valid),
      .i_recov_ar_valid    (recov_ar_valid),
      .o_recov_ar_ready    (recov_ar_ready),
      .i_recov_ar          (recov_ar),
      .o_icpt_ecc_corr     (icpt_ecc_corr),
      .o_icpt_ecc_uncorr   (icpt_ecc_uncorr),
      .o_flt_ecc_corr      (flt_ecc_corr),
      .o_flt_ecc_uncorr    (flt_ecc_uncorr),
      .o_trie_ecc_corr     (trie_ecc_corr),
      .o_trie_ecc_uncorr   (trie_ecc_uncorr),
      .o_cnt_write         (cnt_write),
      .o_cnt_hint          (cnt_hint),
      .o_cnt_hit           (cnt_hit),
      .o_cnt_trie_hit      (cnt_trie_hit),
      .o_cnt_record        (cnt_record),
      .o_dram_guard_hit    (d_guard_hit),
      .o_dram_guard_client (d_guard_client),
      .o_dram_guard_addr   (d_guard_addr)
  );

endmodule
