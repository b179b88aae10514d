// =============================================================================
// fj_cpr_top.sv : checkpoint and rollback engine top level
// =============================================================================

module fj_cpr_top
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

    output logic o_irq
);

  // ===========================================================================
  // Unit connections
  // ===========================================================================
  // Configuration and control
  cfg_t cfg;

  // Scheduler
  gen_t epoch_gen;
  logic redo_boundary;

  // Trie
  logic pclaim_valid;
  logic pclaim_ready;
  line_t pclaim_line;
  claim_tag_t pclaim_tag;
  logic pclaim_rsp_valid;
  claim_rsp_t pclaim_rsp;
  logic scan_valid;
  logic scan_ready;
  scan_req_t scan;
  logic fwd_done;
  logic fold_valid;
  logic fold_ready;
  fold_req_t fold;
  logic alloc_valid;
  mptr_t alloc_ptr;
  logic alloc_exhausted;
  logic alloc_take;
  logic alloc_reset;
  slot_t prev_slot;
  logic prev_valid;
  gen_t prev_gen;
  node_t prev_int_count;
  node_t prev_leaf_count;
  logic prev_synced;
  logic prev_flushed;
  logic prev_drop;
  logic fwd_exhausted_walk;
  logic trie_lost;
  logic trie_lost_level;

  // Interceptor
  logic claim_valid;
  claim_tag_t claim_tag;
  line_t claim_line;
  logic claim_drop_valid;
  claim_tag_t claim_drop_tag;
  logic [CLAIM_ENTRIES-1:0] claim_granted;
  logic icpt_idle;

  // Undo-log writer
  logic undo_fwd_error;
  logic undo_fwd_idle;

  // Restore from MRAM
  logic restore_active;
  rs_result_t rs_result;
  gen_t rs_gen;
  logic rs_start;
  logic [3:0] rs_position;
  logic rs_abandon;
  logic rs_busy;
  logic rs_done;
  logic rs_aw_valid;
  logic rs_aw_ready;
  mem_a_t rs_aw;
  logic rs_w_valid;
  logic rs_w_ready;
  mem_w_t rs_w;
  logic rs_b_valid;
  logic rs_ev_valid;
  log_ent_t rs_ev;

  // Events, counters and interrupts
  logic start_fail;
  logic redo_start_done;
  logic redo_hold_commit;
  logic redo_hold_job;
  logic redo_force;
  logic sched_mid;
  logic sched_overrun;
  logic redo_ev_valid;
  log_ent_t redo_ev;
  logic redo_irq_commit;
  logic redo_irq_abort;
  logic redo_irq_point_lost;
  logic cnt_commit;
  logic cnt_redo_abort;
  logic cnt_ring_bad;
  logic cnt_copied;
  logic redo_idle;
  logic redo_busy;
  logic redo_start;
  logic [15:0] redo_status;
  logic [63:0] sb_seq;
  logic [31:0] redo_gen;
  logic [31:0] free_places;

  logic rb_cross;
  logic rb_cross_done;
  logic rb_folded;
  logic recov_r_valid;
  logic redo_ar_valid;
  logic redo_ar_ready;
  mem_a_t redo_ar;

  // DRAM clients: 0 L2, 1 undo writer, 2 trie walker, 3 recovery
  mem_b_t d_b;
  mem_r_t d_r;

  // MRAM client of the forwards, on the redo cluster's master port
  logic fwd_aw_valid;
  logic fwd_aw_ready;
  mem_a_t fwd_aw;
  logic fwd_w_valid;
  logic fwd_w_ready;
  mem_w_t fwd_w;
  logic fwd_b_valid;
  logic fwd_ar_valid;
  logic fwd_ar_ready;
  mem_a_t fwd_ar;
  logic fwd_r_valid;
  mem_b_t m_b;
  mem_r_t m_r;
  logic m_guard_hit;
  logic [SRC_W-1:0] m_guard_client;
  pa_t m_guard_addr;

  logic claim_take;
  logic redo_on;

  // ===========================================================================
  // Undo engine
  // ===========================================================================
  fj_cpr_undo #(
      .REDO_EN        (REDO_EN),
      .CONSOLIDATOR_EN(CONSOLIDATOR_EN),
      .S_ID_W         (S_ID_W)
  ) u_undo (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_s_axi_awvalid      (i_s_axi_awvalid),
      .o_s_axi_awready      (o_s_axi_awready),
      .i_s_axi_awid         (i_s_axi_awid),
      .i_s_axi_awaddr       (i_s_axi_awaddr),
      .i_s_axi_awlen        (i_s_axi_awlen),
      .i_s_axi_awsize       (i_s_axi_awsize),
      .i_s_axi_awburst      (i_s_axi_awburst),
      .i_s_axi_wvalid       (i_s_axi_wvalid),
      .o_s_axi_wready       (o_s_axi_wready),
      .i_s_axi_wdata        (i_s_axi_wdata),
      .i_s_axi_wstrb        (i_s_axi_wstrb),
      .i_s_axi_wlast        (i_s_axi_wlast),
      .o_s_axi_bvalid       (o_s_axi_bvalid),
      .i_s_axi_bready       (i_s_axi_bready),
      .o_s_axi_bid          (o_s_axi_bid),
      .o_s_axi_bresp        (o_s_axi_bresp),
      .i_s_axi_arvalid      (i_s_axi_arvalid),
      .o_s_axi_arready      (o_s_axi_arready),
      .i_s_axi_arid         (i_s_axi_arid),
      .i_s_axi_araddr       (i_s_axi_araddr),
      .i_s_axi_arlen        (i_s_axi_arlen),
      .i_s_axi_arsize       (i_s_axi_arsize),
      .i_s_axi_arburst      (i_s_axi_arburst),
      .o_s_axi_rvalid       (o_s_axi_rvalid),
      .i_s_axi_rready       (i_s_axi_rready),
      .o_s_axi_rid          (o_s_axi_rid),
      .o_s_axi_rdata        (o_s_axi_rdata),
      .o_s_axi_rresp        (o_s_axi_rresp),
      .o_s_axi_rlast        (o_s_axi_rlast),
      .o_m_dram_axi_awvalid (o_m_dram_axi_awvalid),
      .i_m_dram_axi_awready (i_m_dram_axi_awready),
      .o_m_dram_axi_awid    (o_m_dram_axi_awid),
      .o_m_dram_axi_awaddr  (o_m_dram_axi_awaddr),
      .o_m_dram_axi_awlen   (o_m_dram_axi_awlen),
      .o_m_dram_axi_awsize  (o_m_dram_axi_awsize),
      .o_m_dram_axi_awburst (o_m_dram_axi_awburst),
      .o_m_dram_axi_wvalid  (o_m_dram_axi_wvalid),
      .i_m_dram_axi_wready  (i_m_dram_axi_wready),
      .o_m_dram_axi_wdata   (o_m_dram_axi_wdata),
      .o_m_dram_axi_wstrb   (o_m_dram_axi_wstrb),
      .o_m_dram_axi_wlast   (o_m_dram_axi_wlast),
      .i_m_dram_axi_bvalid  (i_m_dram_axi_bvalid),
      .o_m_dram_axi_bready  (o_m_dram_axi_bready),
      .i_m_dram_axi_bid     (i_m_dram_axi_bid),
      .i_m_dram_axi_bresp   (i_m_dram_axi_bresp),
      .o_m_dram_axi_arvalid (o_m_dram_axi_arvalid),
      .i_m_dram_axi_arready (i_m_dram_axi_arready),
      .o_m_dram_axi_arid    (o_m_dram_axi_arid),
      .o_m_dram_axi_araddr  (o_m_dram_axi_araddr),
      .o_m_dram_axi_arlen   (o_m_dram_axi_arlen),
      .o_m_dram_axi_arsize  (o_m_dram_axi_arsize),
      .o_m_dram_axi_arburst (o_m_dram_axi_arburst),
      .i_m_dram_axi_rvalid  (i_m_dram_axi_rvalid),
      .o_m_dram_axi_rready  (o_m_dram_axi_rready),
      .i_m_dram_axi_rid     (i_m_dram_axi_rid),
      .i_m_dram_axi_rdata   (i_m_dram_axi_rdata),
      .i_m_dram_axi_rresp   (i_m_dram_axi_rresp),
      .i_m_dram_axi_rlast   (i_m_dram_axi_rlast),
      .i_hint_valid         (i_hint_valid),
      .o_hint_ready         (o_hint_ready),
      .i_hint_addr          (i_hint_addr),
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
      .o_cfg                (cfg),
      .o_epoch_gen          (epoch_gen),
      .o_redo_boundary      (redo_boundary),
      .i_pclaim_valid       (pclaim_valid),
      .o_pclaim_ready       (pclaim_ready),
      .i_pclaim_line        (pclaim_line),
      .i_pclaim_tag         (pclaim_tag),
      .o_pclaim_rsp_valid   (pclaim_rsp_valid),
      .o_pclaim_rsp         (pclaim_rsp),
      .i_scan_valid         (scan_valid),
      .o_scan_ready         (scan_ready),
      .i_scan               (scan),
      .i_fwd_done           (fwd_done),
      .i_fold_valid         (fold_valid),
      .o_fold_ready         (fold_ready),
      .i_fold               (fold),
      .i_alloc_valid        (alloc_valid),
      .i_alloc_ptr          (alloc_ptr),
      .i_alloc_exhausted    (alloc_exhausted),
      .o_alloc_take         (alloc_take),
      .i_alloc_reset        (alloc_reset),
      .o_prev_slot          (prev_slot),
      .o_prev_valid         (prev_valid),
      .o_prev_gen           (prev_gen),
      .o_prev_int_count     (prev_int_count),
      .o_prev_leaf_count    (prev_leaf_count),
      .o_prev_synced        (prev_synced),
      .o_prev_flushed       (prev_flushed),
      .i_prev_drop          (prev_drop),
      .o_fwd_exhausted      (fwd_exhausted_walk),
      .o_trie_lost          (trie_lost),
      .o_trie_lost_level    (trie_lost_level),
      .i_claim_valid        (claim_valid),
      .i_claim_tag          (claim_tag),
      .i_claim_line         (claim_line),
      .i_claim_drop_valid   (claim_drop_valid),
      .i_claim_drop_tag     (claim_drop_tag),
      .o_claim_granted      (claim_granted),
      .o_icpt_idle          (icpt_idle),
      .o_claim_take         (claim_take),
      .o_undo_fwd_error     (undo_fwd_error),
      .o_undo_fwd_idle      (undo_fwd_idle),
      .o_restore_active     (restore_active),
      .i_rs_result          (rs_result),
      .i_rs_gen             (rs_gen),
      .o_rs_start           (rs_start),
      .o_rs_position        (rs_position),
      .o_rs_abandon         (rs_abandon),
      .i_rs_busy            (rs_busy),
      .i_rs_done            (rs_done),
      .i_rs_aw_valid        (rs_aw_valid),
      .o_rs_aw_ready        (rs_aw_ready),
      .i_rs_aw              (rs_aw),
      .i_rs_w_valid         (rs_w_valid),
      .o_rs_w_ready         (rs_w_ready),
      .i_rs_w               (rs_w),
      .o_rs_b_valid         (rs_b_valid),
      .i_rs_ev_valid        (rs_ev_valid),
      .i_rs_ev              (rs_ev),
      .i_start_fail         (start_fail),
      .i_redo_start_done    (redo_start_done),
      .i_redo_hold_commit   (redo_hold_commit),
      .i_redo_hold_job      (redo_hold_job),
      .i_redo_force         (redo_force),
      .o_sched_mid          (sched_mid),
      .o_sched_overrun      (sched_overrun),
      .i_redo_ev_valid      (redo_ev_valid),
      .i_redo_ev            (redo_ev),
      .i_redo_irq_commit    (redo_irq_commit),
      .i_redo_irq_abort     (redo_irq_abort),
      .i_redo_irq_point_lost(redo_irq_point_lost),
      .i_cnt_commit         (cnt_commit),
      .i_cnt_redo_abort     (cnt_redo_abort),
      .i_cnt_ring_bad       (cnt_ring_bad),
      .i_cnt_copied         (cnt_copied),
      .i_redo_idle          (redo_idle),
      .i_redo_busy          (redo_busy),
      .o_redo_start         (redo_start),
      .i_redo_status        (redo_status),
      .i_sb_seq             (sb_seq),
      .i_redo_gen           (redo_gen),
      .i_free_places        (free_places),
      .o_redo_on            (redo_on),
      .o_rb_cross           (rb_cross),
      .i_rb_cross_done      (rb_cross_done),
      .o_rb_folded          (rb_folded),
      .o_recov_r_valid      (recov_r_valid),
      .i_redo_ar_valid      (redo_ar_valid),
      .o_redo_ar_ready      (redo_ar_ready),
      .i_redo_ar            (redo_ar),
      .o_dram_b             (d_b),
      .o_dram_r             (d_r),
      .o_fwd_aw_valid       (fwd_aw_valid),
      .i_fwd_aw_ready       (fwd_aw_ready),
      .o_fwd_aw             (fwd_aw),
      .o_fwd_w_valid        (fwd_w_valid),
      .i_fwd_w_ready        (fwd_w_ready),
      .o_fwd_w              (fwd_w),
      .i_fwd_b_valid        (fwd_b_valid),
      .o_fwd_ar_valid       (fwd_ar_valid),
      .i_fwd_ar_ready       (fwd_ar_ready),
      .o_fwd_ar             (fwd_ar),
      .i_fwd_r_valid        (fwd_r_valid),
      .i_mram_b             (m_b),
      .i_mram_r             (m_r),
      .i_mram_guard_hit     (m_guard_hit),
      .i_mram_guard_client  (m_guard_client),
      .i_mram_guard_addr    (m_guard_addr)
  );

  // ===========================================================================
  // MRAM side
  // ===========================================================================
  fj_cpr_mram #(
      .REDO_EN        (REDO_EN),
      .CONSOLIDATOR_EN(CONSOLIDATOR_EN)
  ) u_mram (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .o_m_mram_axi_awvalid (o_m_mram_axi_awvalid),
      .i_m_mram_axi_awready (i_m_mram_axi_awready),
      .o_m_mram_axi_awid    (o_m_mram_axi_awid),
      .o_m_mram_axi_awaddr  (o_m_mram_axi_awaddr),
      .o_m_mram_axi_awlen   (o_m_mram_axi_awlen),
      .o_m_mram_axi_awsize  (o_m_mram_axi_awsize),
      .o_m_mram_axi_awburst (o_m_mram_axi_awburst),
      .o_m_mram_axi_wvalid  (o_m_mram_axi_wvalid),
      .i_m_mram_axi_wready  (i_m_mram_axi_wready),
      .o_m_mram_axi_wdata   (o_m_mram_axi_wdata),
      .o_m_mram_axi_wstrb   (o_m_mram_axi_wstrb),
      .o_m_mram_axi_wlast   (o_m_mram_axi_wlast),
      .i_m_mram_axi_bvalid  (i_m_mram_axi_bvalid),
      .o_m_mram_axi_bready  (o_m_mram_axi_bready),
      .i_m_mram_axi_bid     (i_m_mram_axi_bid),
      .i_m_mram_axi_bresp   (i_m_mram_axi_bresp),
      .o_m_mram_axi_arvalid (o_m_mram_axi_arvalid),
      .i_m_mram_axi_arready (i_m_mram_axi_arready),
      .o_m_mram_axi_arid    (o_m_mram_axi_arid),
      .o_m_mram_axi_araddr  (o_m_mram_axi_araddr),
      .o_m_mram_axi_arlen   (o_m_mram_axi_arlen),
      .o_m_mram_axi_arsize  (o_m_mram_axi_arsize),
      .o_m_mram_axi_arburst (o_m_mram_axi_arburst),
      .i_m_mram_axi_rvalid  (i_m_mram_axi_rvalid),
      .o_m_mram_axi_rready  (o_m_mram_axi_rready),
      .i_m_mram_axi_rid     (i_m_mram_axi_rid),
      .i_m_mram_axi_rdata   (i_m_mram_axi_rdata),
      .i_m_mram_axi_rresp   (i_m_mram_axi_rresp),
      .i_m_mram_axi_rlast   (i_m_mram_axi_rlast),
      .i_cfg                (cfg),
      .i_epoch_gen          (epoch_gen),
      .i_redo_boundary      (redo_boundary),
      .o_pclaim_valid       (pclaim_valid),
      .i_pclaim_ready       (pclaim_ready),
      .o_pclaim_line        (pclaim_line),
      .o_pclaim_tag         (pclaim_tag),
      .i_pclaim_rsp_valid   (pclaim_rsp_valid),
      .i_pclaim_rsp         (pclaim_rsp),
      .o_scan_valid         (scan_valid),
      .i_scan_ready         (scan_ready),
      .o_scan               (scan),
      .o_fwd_done           (fwd_done),
      .o_fold_valid         (fold_valid),
      .i_fold_ready         (fold_ready),
      .o_fold               (fold),
      .o_alloc_valid        (alloc_valid),
      .o_alloc_ptr          (alloc_ptr),
      .o_alloc_exhausted    (alloc_exhausted),
      .i_alloc_take         (alloc_take),
      .o_alloc_reset        (alloc_reset),
      .i_prev_slot          (prev_slot),
      .i_prev_valid         (prev_valid),
      .i_prev_gen           (prev_gen),
      .i_prev_int_count     (prev_int_count),
      .i_prev_leaf_count    (prev_leaf_count),
      .i_prev_synced        (prev_synced),
      .i_prev_flushed       (prev_flushed),
      .o_prev_drop          (prev_drop),
      .i_fwd_exhausted      (fwd_exhausted_walk),
      .i_trie_lost          (trie_lost),
      .i_trie_lost_level    (trie_lost_level),
      .o_claim_valid        (claim_valid),
      .o_claim_tag          (claim_tag),
      .o_claim_line         (claim_line),
      .o_claim_drop_valid   (claim_drop_valid),
      .o_claim_drop_tag     (claim_drop_tag),
      .i_claim_granted      (claim_granted),
      .i_icpt_idle          (icpt_idle),
      .i_claim_take         (claim_take),
      .i_undo_fwd_error     (undo_fwd_error),
      .i_undo_fwd_idle      (undo_fwd_idle),
      .i_restore_active     (restore_active),
      .o_rs_result          (rs_result),
      .o_rs_gen             (rs_gen),
      .i_rs_start           (rs_start),
      .i_rs_position        (rs_position),
      .i_rs_abandon         (rs_abandon),
      .o_rs_busy            (rs_busy),
      .o_rs_done            (rs_done),
      .o_rs_aw_valid        (rs_aw_valid),
      .i_rs_aw_ready        (rs_aw_ready),
      .o_rs_aw              (rs_aw),
      .o_rs_w_valid         (rs_w_valid),
      .i_rs_w_ready         (rs_w_ready),
      .o_rs_w               (rs_w),
      .i_rs_b_valid         (rs_b_valid),
      .o_rs_ev_valid        (rs_ev_valid),
      .o_rs_ev              (rs_ev),
      .o_start_fail         (start_fail),
      .o_redo_start_done    (redo_start_done),
      .o_redo_hold_commit   (redo_hold_commit),
      .o_redo_hold_job      (redo_hold_job),
      .o_redo_force         (redo_force),
      .i_sched_mid          (sched_mid),
      .i_sched_overrun      (sched_overrun),
      .o_redo_ev_valid      (redo_ev_valid),
      .o_redo_ev            (redo_ev),
      .o_redo_irq_commit    (redo_irq_commit),
      .o_redo_irq_abort     (redo_irq_abort),
      .o_redo_irq_point_lost(redo_irq_point_lost),
      .o_cnt_commit         (cnt_commit),
      .o_cnt_redo_abort     (cnt_redo_abort),
      .o_cnt_ring_bad       (cnt_ring_bad),
      .o_cnt_copied         (cnt_copied),
      .o_redo_idle          (redo_idle),
      .o_redo_busy          (redo_busy),
      .i_redo_start         (redo_start),
      .o_redo_status        (redo_status),
      .o_sb_seq             (sb_seq),
      .o_redo_gen           (redo_gen),
      .o_free_places        (free_places),
      .i_redo_on            (redo_on),
      .i_rb_cross           (rb_cross),
      .o_rb_cross_done      (rb_cross_done),
      .i_rb_folded          (rb_folded),
      .i_recov_r_valid      (recov_r_valid),
      .o_redo_ar_valid      (redo_ar_valid),
      .i_redo_ar_ready      (redo_ar_ready),
      .o_redo_ar            (redo_ar),
      .i_dram_b             (d_b),
      .i_dram_r             (d_r),
      .i_fwd_aw_valid       (fwd_aw_valid),
      .o_fwd_aw_ready       (fwd_aw_ready),
      .i_fwd_aw             (fwd_aw),
      .i_fwd_w_valid        (fwd_w_valid),
      .o_fwd_w_ready        (fwd_w_ready),
      .i_fwd_w              (fwd_w),
      .o_fwd_b_valid        (fwd_b_valid),
      .i_fwd_ar_valid       (fwd_ar_valid),
      .o_fwd_ar_ready       (fwd_ar_ready),
      .i_fwd_ar             (fwd_ar),
      .o_fwd_r_valid        (fwd_r_valid),
      .o_mram_b             (m_b),
      .o_mram_r             (m_r),
      .o_mram_guard_hit     (m_guard_hit),
      .o_mram_guard_client  (m_guard_client),
      .o_mram_guard_addr    (m_guard_addr)
  );

endmodule
