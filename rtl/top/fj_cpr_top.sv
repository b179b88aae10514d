// =============================================================================
// fj_cpr_top.sv : checkpoint and rollback engine top level
// =============================================================================

module fj_cpr_top
  import fj_cpr_pkg::*;
#(
    parameter  bit          REDO_EN         = 1'b1,
    parameter  bit          CONSOLIDATOR_EN = 1'b1,
    parameter  int unsigned S_ID_W          = 6,
    localparam int unsigned N_EV            = 10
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
  localparam int unsigned SEG_CNT_W = $clog2(RETAINED + 1);
  localparam int unsigned N_DCLI = 4;

  // Configuration and control
  cfg_t cfg;
  logic enable;
  logic start;
  logic start_done;
  logic start_done_sw;
  logic unit_start;
  logic sw_ckpt;
  logic sw_rollback;
  logic [3:0] sw_depth;
  logic unfreeze;
  policy_t [ERR_CLASSES-1:0] policy;
  logic [ERR_LINES-1:0] err_mask;
  logic scrub_tick;

  // Scheduler
  epoch_t epoch;
  logic advance;
  logic quiesce_req;
  qmode_e quiesce_mode;
  logic rb_quiesced;
  logic sched_timeout;
  logic quiescing;
  logic redo_boundary;

  // Decision pipeline
  logic dec_valid;
  logic dec_ready;
  dec_req_t dec;
  logic rel_flt_valid;
  ent_t rel_flt_ent;
  logic miss_valid;
  logic miss_ready;
  dec_req_t miss;
  logic fill_valid;
  flt_fill_t fill;
  logic filter_busy;
  logic rel_trie_valid;
  ent_t rel_trie_ent;
  logic log_valid;
  logic log_ready;
  log_req_t log_req;
  logic rel_undo_valid;
  ent_t rel_undo_ent;

  // Trie
  logic trie_start_done;
  slot_t cur_slot;
  logic slot_ready;
  logic pclaim_valid;
  logic pclaim_ready;
  line_t pclaim_line;
  claim_tag_t pclaim_tag;
  logic pclaim_rsp_valid;
  claim_rsp_t pclaim_rsp;
  logic scan_valid;
  logic scan_ready;
  scan_req_t scan;
  logic fwd_dec_valid;
  ent_t fwd_dec_ent;
  logic fwd_dec;
  mptr_t fwd_dec_ptr;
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
  logic mark_pend;
  logic prev_drop;
  logic fwd_exhausted_walk;
  logic trie_lost;
  logic trie_lost_level;
  pa_t lost_addr;
  logic trie_idle;

  // Interceptor
  logic claim_valid;
  claim_tag_t claim_tag;
  line_t claim_line;
  logic claim_drop_valid;
  claim_tag_t claim_drop_tag;
  logic claim_ready;
  logic [CLAIM_ENTRIES-1:0] claim_granted;
  logic icpt_idle;
  logic [WR_ENTRIES+HINT_ENTRIES-1:0] line_free;
  logic log_free;
  logic log_valid_free;

  // Undo-log writer
  seg_t seg_list[RETAINED];
  seg_t [RETAINED-1:0] seg_table;
  logic [SEG_CNT_W-1:0] seg_count;
  ring_pos_t wr_pos;
  seq_t next_seq;
  logic undo_abort;
  logic undo_discard_error;
  logic [WR_ENTRIES+HINT_ENTRIES-1:0] undo_read_open;
  fj_undo_wr_pkg::undo_abort_e undo_abort_cause;
  pa_t undo_abort_addr;
  logic undo_aborted;
  logic undo_dropped;
  logic undo_fwd_error;
  logic undo_fwd_idle;
  logic cnt_fwd;
  logic undo_idle;
  epoch_t start_epoch;

  // Recovery
  logic rb_req;
  logic rb_done;
  logic truncate_valid;
  logic [3:0] truncate_depth;
  logic filter_clear;
  logic block;
  logic freeze;
  logic recov_active;
  logic [SEG_CNT_W-1:0] retained;
  logic recov_ev_valid;
  log_ent_t recov_ev;
  logic cnt_rollback;
  logic cnt_restored;
  logic cnt_err_event;
  logic [IRQ_W-1:0] recov_irq;

  // Restore from MRAM
  logic sw_restore;
  logic [3:0] sw_position;
  logic start_restore;
  logic restore_active;
  rs_result_t rs_result;
  gen_t rs_gen;
  logic rs_start;
  logic [3:0] rs_position;
  logic rs_abandon;
  logic rs_busy;
  logic rs_done;
  logic rs_clear;
  logic rs_clear_q_r;
  logic rs_clear_pend_r;
  logic rs_clear_go;
  logic rs_clear_done;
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
  logic [N_EV-1:0] ev_valid;
  log_ent_t [N_EV-1:0] ev;
  logic [NUM_COUNTERS-1:0] cnt;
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

  logic [IRQ_W-1:0] irq_set;
  logic tracking_lost_r;
  gin_t gen_gin_r;
  logic rb_cross;
  logic rb_cross_done;
  logic rb_folded;
  logic recov_ar_valid;
  logic recov_ar_ready;
  mem_a_t recov_ar;
  logic redo_ar_valid;
  logic redo_ar_ready;
  mem_a_t redo_ar;

  // ECC events
  logic icpt_ecc_corr;
  logic icpt_ecc_uncorr;
  logic flt_ecc_corr;
  logic flt_ecc_uncorr;
  logic trie_ecc_corr;
  logic trie_ecc_uncorr;
  logic ecc_uncorr;

  // Counter pulses
  logic cnt_write;
  logic cnt_hint;
  logic cnt_hit;
  logic cnt_trie_hit;
  logic cnt_record;

  // DRAM clients: 0 L2, 1 undo writer, 2 trie walker, 3 recovery
  logic [N_DCLI-1:0] d_aw_valid;
  logic [N_DCLI-1:0] d_aw_ready;
  mem_a_t [N_DCLI-1:0] d_aw;
  logic [N_DCLI-1:0] d_w_valid;
  logic [N_DCLI-1:0] d_w_ready;
  mem_w_t [N_DCLI-1:0] d_w;
  logic [N_DCLI-1:0] d_b_valid;
  mem_b_t d_b;
  logic [N_DCLI-1:0] d_ar_valid;
  logic [N_DCLI-1:0] d_ar_ready;
  mem_a_t [N_DCLI-1:0] d_ar;
  logic [N_DCLI-1:0] d_r_valid;
  mem_r_t d_r;
  logic [N_DCLI-1:0] d_guard_en;
  region_t [N_DCLI-1:0][NUM_REGIONS-1:0] d_guard_win;
  logic d_guard_hit;
  logic [SRC_W-1:0] d_guard_client;
  pa_t d_guard_addr;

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

  // ===========================================================================
  // Registers
  // ===========================================================================
  fj_regs #(
      .REDO_EN        (REDO_EN),
      .CONSOLIDATOR_EN(CONSOLIDATOR_EN),
      .N_EV           (N_EV)
  ) u_regs (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_apb_psel     (i_apb_psel),
      .i_apb_penable  (i_apb_penable),
      .i_apb_pwrite   (i_apb_pwrite),
      .i_apb_paddr    (i_apb_paddr),
      .i_apb_pwdata   (i_apb_pwdata),
      .i_apb_pstrb    (i_apb_pstrb),
      .i_apb_pprot    (i_apb_pprot),
      .o_apb_pready   (o_apb_pready),
      .o_apb_prdata   (o_apb_prdata),
      .o_apb_pslverr  (o_apb_pslverr),
      .o_irq          (o_irq),
      .o_cfg          (cfg),
      .o_enable       (enable),
      .o_start        (start),
      .i_start_done   (start_done_sw),
      .i_start_fail   (start_fail),
      .o_sw_ckpt      (sw_ckpt),
      .o_sw_rollback  (sw_rollback),
      .o_sw_depth     (sw_depth),
      .o_unfreeze     (unfreeze),
      .o_policy       (policy),
      .o_err_mask     (err_mask),
      .o_scrub_tick   (scrub_tick),
      .i_quiescing    (quiescing),
      .i_quiesce_req  (quiesce_req),
      .i_quiesce_ack  (i_quiesce_ack),
      .i_rollback     (recov_active),
      .i_frozen       (freeze),
      .i_tracking_lost(tracking_lost_r),
      .i_aborted      (undo_aborted || tracking_lost_r),
      .i_retained     (retained),
      .i_epoch        (epoch),
      .i_ev_valid     (ev_valid),
      .i_ev           (ev),
      .i_cnt          (cnt),
      .i_irq_set      (irq_set),
      .i_redo_status  (redo_status),
      .i_sb_seq       (sb_seq),
      .i_redo_gen     (redo_gen),
      .i_free_places  (free_places),
      .i_redo_busy    (redo_busy),
      .o_sw_restore   (sw_restore),
      .o_sw_position  (sw_position),
      .o_start_restore(start_restore),
      .i_restore      (restore_active),
      .i_rs_result    (rs_result)
  );

  // ===========================================================================
  // Interval scheduler
  // ===========================================================================
  // A restore that cleared the build slots restarts the scheduler, so its
  // release advance takes stamp 0 of a new generation past the restored point.
  fj_sched u_sched (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (cfg),
      .i_enable       (enable),
      .i_start        (start),
      .i_start_done   (start_done_sw),
      .o_epoch        (epoch),
      .o_advance      (advance),
      .o_quiesce_req  (quiesce_req),
      .o_quiesce_mode (quiesce_mode),
      .i_quiesce_ack  (i_quiesce_ack),
      .i_sw_ckpt      (sw_ckpt),
      .i_force_ckpt   (undo_abort),
      .i_rb_req       (rb_req),
      .o_rb_quiesced  (rb_quiesced),
      .i_rb_done      (rb_done),
      .i_freeze       (freeze),
      .i_mark_pend    (mark_pend),
      .i_slot_ready   (slot_ready),
      .i_redo_hold    (redo_hold_job),
      .i_hold_commit  (redo_hold_commit),
      .i_force_redo   (redo_force),
      .i_force_lost   (trie_lost),
      .i_restart      (rs_clear_go),
      .i_restart_gen  (rs_gen),
      .o_redo_boundary(redo_boundary),
      .o_mid          (sched_mid),
      .o_overrun      (sched_overrun),
      .o_timeout      (sched_timeout),
      .o_quiescing    (quiescing)
  );

  // The scheduler shows the new epoch in its advance cycle, while a write
  // accepted in that cycle still belongs to the old interval.
  epoch_t epoch_q;
  epoch_t icpt_epoch;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) epoch_q <= '0;
    else epoch_q <= epoch;
  end

  assign icpt_epoch = advance ? epoch_q : epoch;

  assign o_quiesce_req = quiesce_req;
  assign o_quiesce_mode = quiesce_mode;

  // ===========================================================================
  // Write interceptor
  // ===========================================================================
  // Copier claims pause while a rollback drains. The drain waits for an idle
  // interceptor, which a running copy would otherwise hold busy with new
  // claims until it ends.
  logic claim_hold;
  logic claim_offer;
  logic claim_take;

  assign claim_offer = claim_valid && !claim_hold;
  assign claim_take  = claim_ready && !claim_hold;

  fj_icpt #(
      .S_ID_W(S_ID_W)
  ) u_icpt (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_s_axi_awvalid   (i_s_axi_awvalid),
      .o_s_axi_awready   (o_s_axi_awready),
      .i_s_axi_awid      (i_s_axi_awid),
      .i_s_axi_awaddr    (i_s_axi_awaddr),
      .i_s_axi_awlen     (i_s_axi_awlen),
      .i_s_axi_awsize    (i_s_axi_awsize),
      .i_s_axi_awburst   (i_s_axi_awburst),
      .i_s_axi_wvalid    (i_s_axi_wvalid),
      .o_s_axi_wready    (o_s_axi_wready),
      .i_s_axi_wdata     (i_s_axi_wdata),
      .i_s_axi_wstrb     (i_s_axi_wstrb),
      .i_s_axi_wlast     (i_s_axi_wlast),
      .o_s_axi_bvalid    (o_s_axi_bvalid),
      .i_s_axi_bready    (i_s_axi_bready),
      .o_s_axi_bid       (o_s_axi_bid),
      .o_s_axi_bresp     (o_s_axi_bresp),
      .i_s_axi_arvalid   (i_s_axi_arvalid),
      .o_s_axi_arready   (o_s_axi_arready),
      .i_s_axi_arid      (i_s_axi_arid),
      .i_s_axi_araddr    (i_s_axi_araddr),
      .i_s_axi_arlen     (i_s_axi_arlen),
      .i_s_axi_arsize    (i_s_axi_arsize),
      .i_s_axi_arburst   (i_s_axi_arburst),
      .o_s_axi_rvalid    (o_s_axi_rvalid),
      .i_s_axi_rready    (i_s_axi_rready),
      .o_s_axi_rid       (o_s_axi_rid),
      .o_s_axi_rdata     (o_s_axi_rdata),
      .o_s_axi_rresp     (o_s_axi_rresp),
      .o_s_axi_rlast     (o_s_axi_rlast),
      .i_hint_valid      (i_hint_valid),
      .o_hint_ready      (o_hint_ready),
      .i_hint_addr       (i_hint_addr),
      .i_claim_valid     (claim_offer),
      .o_claim_ready     (claim_ready),
      .i_claim_tag       (claim_tag),
      .i_claim_line      (claim_line),
      .o_claim_granted   (claim_granted),
      .i_claim_drop_valid(claim_drop_valid),
      .i_claim_drop_tag  (claim_drop_tag),
      .i_cfg             (cfg),
      .i_enable          (enable),
      .i_block           (block),
      .i_epoch           (icpt_epoch),
      .i_advance         (advance),
      .o_dec_valid       (dec_valid),
      .i_dec_ready       (dec_ready),
      .o_dec             (dec),
      .o_mark_pend       (mark_pend),
      .i_rel_flt_valid   (rel_flt_valid),
      .i_rel_flt_ent     (rel_flt_ent),
      .i_rel_trie_valid  (rel_trie_valid),
      .i_rel_trie_ent    (rel_trie_ent),
      .i_rel_undo_valid  (rel_undo_valid),
      .i_rel_undo_ent    (rel_undo_ent),
      .i_read_open       (undo_read_open),
      .o_dram_aw_valid   (d_aw_valid[DSRC_L2]),
      .i_dram_aw_ready   (d_aw_ready[DSRC_L2]),
      .o_dram_aw         (d_aw[DSRC_L2]),
      .o_dram_w_valid    (d_w_valid[DSRC_L2]),
      .i_dram_w_ready    (d_w_ready[DSRC_L2]),
      .o_dram_w          (d_w[DSRC_L2]),
      .i_dram_b_valid    (d_b_valid[DSRC_L2]),
      .i_dram_b          (d_b),
      .o_dram_ar_valid   (d_ar_valid[DSRC_L2]),
      .i_dram_ar_ready   (d_ar_ready[DSRC_L2]),
      .o_dram_ar         (d_ar[DSRC_L2]),
      .i_dram_r_valid    (d_r_valid[DSRC_L2]),
      .i_dram_r          (d_r),
      .o_idle            (icpt_idle),
      .o_line_free       (line_free),
      .o_cnt_write       (cnt_write),
      .o_cnt_hint        (cnt_hint),
      .i_scrub_tick      (scrub_tick),
      .o_ecc_corr        (icpt_ecc_corr),
      .o_ecc_uncorr      (icpt_ecc_uncorr)
  );

  // ===========================================================================
  // First-write filter
  // ===========================================================================
  fj_filter u_filter (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_dec_valid (dec_valid),
      .o_dec_ready (dec_ready),
      .i_dec       (dec),
      .o_rel_valid (rel_flt_valid),
      .o_rel_ent   (rel_flt_ent),
      .o_miss_valid(miss_valid),
      .i_miss_ready(miss_ready),
      .o_miss      (miss),
      .i_fill_valid(fill_valid),
      .i_fill      (fill),
      .i_clear     (unit_start || (redo_boundary && tracking_lost_r)),
      .o_busy      (filter_busy),
      .o_cnt_hit   (cnt_hit),
      .i_scrub_tick(scrub_tick),
      .o_ecc_corr  (flt_ecc_corr),
      .o_ecc_uncorr(flt_ecc_uncorr)
  );

  // ===========================================================================
  // Trie walker
  // ===========================================================================
  // Traffic classes at the DRAM port
  logic              trie_aw_bg;
  logic              d_bg_hold;
  logic [N_DCLI-1:0] d_aw_bg;
  logic [N_DCLI-1:0] d_ar_bg;

  assign d_bg_hold = i_s_axi_awvalid || d_aw_valid[DSRC_L2] || d_w_valid[DSRC_L2];

  always_comb begin
    d_aw_bg            = '0;
    d_aw_bg[DSRC_TRIE] = trie_aw_bg;
  end

  fj_trie #(
      .REDO_EN(REDO_EN)
  ) u_trie (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (cfg),
      .i_enable          (enable),
      .i_start           (unit_start),
      .o_start_done      (trie_start_done),
      .o_slot_ready      (slot_ready),
      .i_op_valid        (miss_valid),
      .o_op_ready        (miss_ready),
      .i_op              (miss),
      .o_rel_valid       (rel_trie_valid),
      .o_rel_ent         (rel_trie_ent),
      .o_fill_valid      (fill_valid),
      .o_fill            (fill),
      .o_log_valid       (log_valid),
      .i_log_ready       (log_ready && log_free),
      .o_log             (log_req),
      .i_abort           (alloc_reset),
      .o_fwd_valid       (fwd_dec_valid),
      .o_fwd_ent         (fwd_dec_ent),
      .o_fwd             (fwd_dec),
      .o_fwd_ptr         (fwd_dec_ptr),
      .o_fwd_exhausted   (fwd_exhausted_walk),
      .i_pclaim_valid    (pclaim_valid),
      .o_pclaim_ready    (pclaim_ready),
      .i_pclaim_line     (pclaim_line),
      .i_pclaim_tag      (pclaim_tag),
      .o_pclaim_rsp_valid(pclaim_rsp_valid),
      .o_pclaim_rsp      (pclaim_rsp),
      .i_scan_valid      (scan_valid),
      .o_scan_ready      (scan_ready),
      .i_scan            (scan),
      .i_fwd_done        (fwd_done),
      .i_fold_valid      (fold_valid),
      .o_fold_ready      (fold_ready),
      .i_fold            (fold),
      .i_alloc_valid     (alloc_valid),
      .i_alloc_ptr       (alloc_ptr),
      .i_alloc_exhausted (alloc_exhausted),
      .o_alloc_take      (alloc_take),
      .o_cur_slot        (cur_slot),
      .o_prev_slot       (prev_slot),
      .o_prev_valid      (prev_valid),
      .o_prev_gen        (prev_gen),
      .o_prev_int_count  (prev_int_count),
      .o_prev_leaf_count (prev_leaf_count),
      .o_prev_synced     (prev_synced),
      .o_prev_flushed    (prev_flushed),
      .i_prev_drop       (prev_drop),
      .o_dram_aw_valid   (d_aw_valid[DSRC_TRIE]),
      .i_dram_aw_ready   (d_aw_ready[DSRC_TRIE]),
      .o_dram_aw         (d_aw[DSRC_TRIE]),
      .o_dram_aw_bg      (trie_aw_bg),
      .i_dram_bg_hold    (d_bg_hold),
      .o_dram_w_valid    (d_w_valid[DSRC_TRIE]),
      .i_dram_w_ready    (d_w_ready[DSRC_TRIE]),
      .o_dram_w          (d_w[DSRC_TRIE]),
      .i_dram_b_valid    (d_b_valid[DSRC_TRIE]),
      .i_dram_b          (d_b),
      .o_dram_ar_valid   (d_ar_valid[DSRC_TRIE]),
      .i_dram_ar_ready   (d_ar_ready[DSRC_TRIE]),
      .o_dram_ar         (d_ar[DSRC_TRIE]),
      .i_dram_r_valid    (d_r_valid[DSRC_TRIE]),
      .i_dram_r          (d_r),
      .o_trie_lost       (trie_lost),
      .o_lost            (trie_lost_level),
      .o_lost_addr       (lost_addr),
      .o_idle            (trie_idle),
      .o_cnt_trie_hit    (cnt_trie_hit),
      .i_scrub_tick      (scrub_tick),
      .o_ecc_corr        (trie_ecc_corr),
      .o_ecc_uncorr      (trie_ecc_uncorr)
  );

  // ===========================================================================
  // Undo-log writer
  // ===========================================================================
  // The writer sees every miss the trie takes and reads the old line once
  // every older write on the line has its DRAM B response. A log request
  // waits for the same condition, because records leave in ring order and a
  // buffer taken ahead of an older write on its line would wait for that
  // write's record. Older entries never wait for younger ones, so holding the
  // stream here cannot deadlock.
  assign log_free       = (log_req.kind == DEC_MARK) || line_free[log_req.ent];
  assign log_valid_free = log_valid && log_free;

  // The writer opens its first segment with the epoch the scheduler takes at
  // the same start pulse.
  always_comb begin
    start_epoch       = epoch;
    start_epoch.gin   = epoch.gin + 1'b1;
    start_epoch.stamp = '0;
    start_epoch.gen   = epoch.gen + 1'b1;
  end

  fj_undo_wr u_undo_wr (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (cfg),
      .i_enable        (enable),
      .i_start         (unit_start),
      .i_start_epoch   (start_epoch),
      .i_miss_valid    (miss_valid && miss_ready),
      .i_miss          (miss),
      .i_line_free     (line_free),
      .i_drop_valid    (rel_trie_valid),
      .i_drop_ent      (rel_trie_ent),
      .o_read_open     (undo_read_open),
      .i_log_valid     (log_valid_free),
      .o_log_ready     (log_ready),
      .i_log           (log_req),
      .o_rel_valid     (rel_undo_valid),
      .o_rel_ent       (rel_undo_ent),
      .o_dram_aw_valid (d_aw_valid[DSRC_UNDO]),
      .i_dram_aw_ready (d_aw_ready[DSRC_UNDO]),
      .o_dram_aw       (d_aw[DSRC_UNDO]),
      .o_dram_w_valid  (d_w_valid[DSRC_UNDO]),
      .i_dram_w_ready  (d_w_ready[DSRC_UNDO]),
      .o_dram_w        (d_w[DSRC_UNDO]),
      .i_dram_b_valid  (d_b_valid[DSRC_UNDO]),
      .i_dram_b        (d_b),
      .o_dram_ar_valid (d_ar_valid[DSRC_UNDO]),
      .i_dram_ar_ready (d_ar_ready[DSRC_UNDO]),
      .o_dram_ar       (d_ar[DSRC_UNDO]),
      .i_dram_r_valid  (d_r_valid[DSRC_UNDO]),
      .i_dram_r        (d_r),
      .o_mram_aw_valid (fwd_aw_valid),
      .i_mram_aw_ready (fwd_aw_ready),
      .o_mram_aw       (fwd_aw),
      .o_mram_w_valid  (fwd_w_valid),
      .i_mram_w_ready  (fwd_w_ready),
      .o_mram_w        (fwd_w),
      .i_mram_b_valid  (fwd_b_valid),
      .i_mram_b        (m_b),
      .o_mram_ar_valid (fwd_ar_valid),
      .i_mram_ar_ready (fwd_ar_ready),
      .o_mram_ar       (fwd_ar),
      .i_mram_r_valid  (fwd_r_valid),
      .i_mram_r        (m_r),
      .i_fwd_valid     (fwd_dec_valid),
      .i_fwd_ent       (fwd_dec_ent),
      .i_fwd           (fwd_dec),
      .i_fwd_ptr       (fwd_dec_ptr),
      .o_seg           (seg_list),
      .o_seg_count     (seg_count),
      .o_wr_pos        (wr_pos),
      .o_next_seq      (next_seq),
      .i_truncate_valid(truncate_valid),
      .i_truncate_depth(truncate_depth),
      .i_seg_abort     (trie_lost),
      .o_abort         (undo_abort),
      .o_discard_error (undo_discard_error),
      .o_abort_cause   (undo_abort_cause),
      .o_abort_addr    (undo_abort_addr),
      .o_aborted       (undo_aborted),
      .o_dropped       (undo_dropped),
      .o_fwd_error     (undo_fwd_error),
      .o_fwd_idle      (undo_fwd_idle),
      .o_idle          (undo_idle),
      .o_cnt_record    (cnt_record),
      .o_cnt_fwd       (cnt_fwd)
  );

  for (genvar s = 0; s < RETAINED; s++) begin : g_seg
    assign seg_table[s] = seg_list[s];
  end

  // ===========================================================================
  // Recovery sequencer
  // ===========================================================================
  // A lost trie or a stop leaves no interval that can be rolled back until a
  // new start.
  fj_recov #(
      .REDO_EN(REDO_EN)
  ) u_recov (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (cfg),
      .i_err_valid       (i_err_valid),
      .i_err_class       (i_err_class),
      .i_err_mask        (err_mask),
      .i_policy          (policy),
      .i_sw_rollback     (sw_rollback),
      .i_sw_depth        (sw_depth),
      .i_sw_restore      (sw_restore),
      .i_sw_position     (sw_position),
      .i_enable          (enable),
      .o_rb_req          (rb_req),
      .i_rb_quiesced     (rb_quiesced),
      .o_rb_done         (rb_done),
      .i_gen_gin         (gen_gin_r),
      .o_rb_cross        (rb_cross),
      .i_rb_cross_done   (rb_cross_done),
      .o_rb_folded       (rb_folded),
      .i_icpt_idle       (icpt_idle),
      .i_undo_idle       (undo_idle),
      .i_trie_idle       (trie_idle),
      .i_seg             (seg_table),
      .i_seg_count       ((tracking_lost_r || !enable) ? '0 : seg_count),
      .i_wr_pos          (wr_pos),
      .i_next_seq        (next_seq),
      .i_epoch           (epoch),
      .o_truncate_valid  (truncate_valid),
      .o_truncate_depth  (truncate_depth),
      .o_filter_clear    (filter_clear),
      .o_block           (block),
      .o_claim_hold      (claim_hold),
      .o_dram_aw_valid   (d_aw_valid[DSRC_RECOV]),
      .i_dram_aw_ready   (d_aw_ready[DSRC_RECOV]),
      .o_dram_aw         (d_aw[DSRC_RECOV]),
      .o_dram_w_valid    (d_w_valid[DSRC_RECOV]),
      .i_dram_w_ready    (d_w_ready[DSRC_RECOV]),
      .o_dram_w          (d_w[DSRC_RECOV]),
      .i_dram_b_valid    (d_b_valid[DSRC_RECOV]),
      .i_dram_b          (d_b),
      .o_dram_ar_valid   (recov_ar_valid),
      .i_dram_ar_ready   (recov_ar_ready),
      .o_dram_ar         (recov_ar),
      .i_dram_r_valid    (d_r_valid[DSRC_RECOV] && !d_r.id[IID_W-1]),
      .i_dram_r          (d_r),
      .o_freeze          (freeze),
      .i_unfreeze        (unfreeze),
      .o_active          (recov_active),
      .o_retained        (retained),
      .o_ev_valid        (recov_ev_valid),
      .o_ev              (recov_ev),
      .o_cnt_rollback    (cnt_rollback),
      .o_cnt_restored    (cnt_restored),
      .o_cnt_err_event   (cnt_err_event),
      .o_irq_event       (recov_irq),
      .o_restore         (restore_active),
      .i_mram_idle       (redo_idle),
      .o_rs_start        (rs_start),
      .o_rs_position     (rs_position),
      .o_rs_abandon      (rs_abandon),
      .i_rs_busy         (rs_busy),
      .i_rs_done         (rs_done),
      .i_rs_ok           (rs_result.ok),
      .o_rs_clear        (rs_clear),
      .i_rs_clear_done   (rs_clear_done),
      .i_rs_dram_aw_valid(rs_aw_valid),
      .o_rs_dram_aw_ready(rs_aw_ready),
      .i_rs_dram_aw      (rs_aw),
      .i_rs_dram_w_valid (rs_w_valid),
      .o_rs_dram_w_ready (rs_w_ready),
      .i_rs_dram_w       (rs_w),
      .o_rs_dram_b_valid (rs_b_valid)
  );

  // ===========================================================================
  // DRAM master
  // ===========================================================================
  // Guard windows: the ring for the writer, the three build slots for the
  // trie walker and the protected regions for recovery.
  always_comb begin
    d_guard_en                      = '0;
    d_guard_win                     = '0;
    d_guard_en[DSRC_UNDO]           = 1'b1;
    d_guard_win[DSRC_UNDO][0].base  = cfg.ring_base;
    d_guard_win[DSRC_UNDO][0].pages = cfg.ring_pages;
    d_guard_en[DSRC_TRIE]           = 1'b1;
    d_guard_win[DSRC_TRIE][0].base  = cfg.meta_base;
    d_guard_win[DSRC_TRIE][0].pages = cfg.meta_slot_pages + (cfg.meta_slot_pages << 1);
    d_guard_en[DSRC_RECOV]          = 1'b1;
    d_guard_win[DSRC_RECOV]         = cfg.region;
  end

  fj_mem_port #(
      .N_CLIENTS(N_DCLI),
      .ADDR_W   (PA_W)
  ) u_dram_port (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_c_aw_valid  (d_aw_valid),
      .o_c_aw_ready  (d_aw_ready),
      .i_c_aw        (d_aw),
      .i_c_aw_bg     (d_aw_bg),
      .i_c_w_valid   (d_w_valid),
      .o_c_w_ready   (d_w_ready),
      .i_c_w         (d_w),
      .o_c_b_valid   (d_b_valid),
      .o_c_b         (d_b),
      .i_c_ar_valid  (d_ar_valid),
      .o_c_ar_ready  (d_ar_ready),
      .i_c_ar        (d_ar),
      .i_c_ar_bg     (d_ar_bg),
      .o_c_r_valid   (d_r_valid),
      .o_c_r         (d_r),
      .i_bg_aw_hold  (d_bg_hold),
      .o_m_awvalid   (o_m_dram_axi_awvalid),
      .i_m_awready   (i_m_dram_axi_awready),
      .o_m_awid      (o_m_dram_axi_awid),
      .o_m_awaddr    (o_m_dram_axi_awaddr),
      .o_m_awlen     (o_m_dram_axi_awlen),
      .o_m_awsize    (o_m_dram_axi_awsize),
      .o_m_awburst   (o_m_dram_axi_awburst),
      .o_m_wvalid    (o_m_dram_axi_wvalid),
      .i_m_wready    (i_m_dram_axi_wready),
      .o_m_wdata     (o_m_dram_axi_wdata),
      .o_m_wstrb     (o_m_dram_axi_wstrb),
      .o_m_wlast     (o_m_dram_axi_wlast),
      .i_m_bvalid    (i_m_dram_axi_bvalid),
      .o_m_bready    (o_m_dram_axi_bready),
      .i_m_bid       (i_m_dram_axi_bid),
      .i_m_bresp     (i_m_dram_axi_bresp),
      .o_m_arvalid   (o_m_dram_axi_arvalid),
      .i_m_arready   (i_m_dram_axi_arready),
      .o_m_arid      (o_m_dram_axi_arid),
      .o_m_araddr    (o_m_dram_axi_araddr),
      .o_m_arlen     (o_m_dram_axi_arlen),
      .o_m_arsize    (o_m_dram_axi_arsize),
      .o_m_arburst   (o_m_dram_axi_arburst),
      .i_m_rvalid    (i_m_dram_axi_rvalid),
      .o_m_rready    (o_m_dram_axi_rready),
      .i_m_rid       (i_m_dram_axi_rid),
      .i_m_rdata     (i_m_dram_axi_rdata),
      .i_m_rresp     (i_m_dram_axi_rresp),
      .i_m_rlast     (i_m_dram_axi_rlast),
      .i_guard_en    (d_guard_en),
      .i_guard_win   (d_guard_win),
      .o_guard_hit   (d_guard_hit),
      .o_guard_client(d_guard_client),
      .o_guard_addr  (d_guard_addr)
  );

  // ===========================================================================
  // Redo checkpoint cluster
  // ===========================================================================
  // The recovery source on the DRAM port is shared: recovery reads and writes
  // with IID[5] clear, and the copier and committer only read, with IID[5]
  // set.
  logic grant_redo_r;
  logic grant_redo;
  logic ar_wait_r;

  always_comb begin
    if (ar_wait_r) grant_redo = grant_redo_r;
    else if (recov_ar_valid && redo_ar_valid) grant_redo = !grant_redo_r;
    else grant_redo = redo_ar_valid;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grant_redo_r <= 1'b0;
      ar_wait_r    <= 1'b0;
    end else begin
      if (d_ar_valid[DSRC_RECOV]) grant_redo_r <= grant_redo;
      ar_wait_r <= d_ar_valid[DSRC_RECOV] && !d_ar_ready[DSRC_RECOV];
    end
  end

  assign d_ar_valid[DSRC_RECOV] = grant_redo ? redo_ar_valid : recov_ar_valid;
  assign d_ar[DSRC_RECOV]       = grant_redo ? redo_ar : recov_ar;
  assign recov_ar_ready         = d_ar_ready[DSRC_RECOV] && !grant_redo;
  assign redo_ar_ready          = d_ar_ready[DSRC_RECOV] && grant_redo;

  // Redo reads are background
  always_comb begin
    d_ar_bg             = '0;
    d_ar_bg[DSRC_RECOV] = grant_redo;
  end

  // Restore clear
  // After a restore has written DRAM, the build slots are formatted and the
  // filter and the undo ring are cleared by the start sequence of those units,
  // which software does not see as a start.
  assign rs_clear_go = rs_clear && !rs_clear_q_r && !rs_clear_pend_r;
  assign unit_start  = start || rs_clear_go;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rs_clear_q_r    <= 1'b0;
      rs_clear_pend_r <= 1'b0;
    end else begin
      rs_clear_q_r <= rs_clear;
      if (rs_clear_go) rs_clear_pend_r <= 1'b1;
      else if (start_done) rs_clear_pend_r <= 1'b0;
    end
  end

  assign start_done_sw = start_done && !rs_clear_pend_r;
  assign rs_clear_done = start_done && rs_clear_pend_r;

  // Start finishes when the build slots are formatted, the filter is
  // cleared and, in redo builds, the superblocks and the free-list ring are
  // written, so that the first decisions after it are not held by the
  // filter's clear. A start asked for by a restore leaves MRAM as it is, so
  // the committer is not started.
  assign redo_start = REDO_EN && start && !start_restore;

  logic trie_start_pend_r;
  logic redo_start_pend_r;
  logic flt_start_pend_r;
  logic start_q;
  logic flt_start_done;

  assign flt_start_done = flt_start_pend_r && !start_q && !filter_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trie_start_pend_r <= 1'b0;
      redo_start_pend_r <= 1'b0;
      flt_start_pend_r  <= 1'b0;
      start_q           <= 1'b0;
    end else begin
      start_q <= unit_start;
      if (unit_start) begin
        trie_start_pend_r <= 1'b1;
        redo_start_pend_r <= redo_start;
        flt_start_pend_r  <= 1'b1;
      end else if (start_fail) begin
        trie_start_pend_r <= 1'b0;
        redo_start_pend_r <= 1'b0;
        flt_start_pend_r  <= 1'b0;
      end else begin
        if (trie_start_done) trie_start_pend_r <= 1'b0;
        if (redo_start_done) redo_start_pend_r <= 1'b0;
        if (flt_start_done) flt_start_pend_r <= 1'b0;
      end
    end
  end

  assign start_done = (trie_start_pend_r || redo_start_pend_r || flt_start_pend_r) &&
      !start_fail && (!trie_start_pend_r || trie_start_done) &&
      (!redo_start_pend_r || redo_start_done) && (!flt_start_pend_r || flt_start_done);

  // The redo cluster runs from the start pulse, through the start, for as
  // long as the engine stays enabled.
  logic redo_on;

  assign redo_on = enable || start || trie_start_pend_r || redo_start_pend_r || flt_start_pend_r;

  if (REDO_EN) begin : g_redo
    fj_cpr_redo #(
        .CONSOLIDATOR_EN(CONSOLIDATOR_EN)
    ) u_redo (
        .i_clk               (i_clk),
        .i_rst_n             (i_rst_n),
        .i_cfg               (cfg),
        .i_enable            (redo_on),
        .i_start             (redo_start),
        .o_start_done        (redo_start_done),
        .o_start_fail        (start_fail),
        .i_restore           (restore_active),
        .o_busy              (redo_busy),
        .o_mram_idle         (redo_idle),
        .i_redo_boundary     (redo_boundary),
        .i_gen               (epoch.gen),
        .i_mid               (sched_mid),
        .i_overrun           (sched_overrun),
        .o_hold_commit       (redo_hold_commit),
        .o_hold_job          (redo_hold_job),
        .o_force_redo        (redo_force),
        .i_prev_valid        (prev_valid),
        .i_prev_slot         (prev_slot),
        .i_prev_gen          (prev_gen),
        .i_prev_int_count    (prev_int_count),
        .i_prev_leaf_count   (prev_leaf_count),
        .i_prev_synced       (prev_synced),
        .i_prev_flushed      (prev_flushed),
        .o_fwd_done          (fwd_done),
        .o_prev_drop         (prev_drop),
        .i_trie_lost         (trie_lost),
        .i_trie_lost_level   (trie_lost_level),
        .o_alloc_valid       (alloc_valid),
        .o_alloc_ptr         (alloc_ptr),
        .o_alloc_exhausted   (alloc_exhausted),
        .i_alloc_take        (alloc_take),
        .o_alloc_reset       (alloc_reset),
        .o_pclaim_valid      (pclaim_valid),
        .i_pclaim_ready      (pclaim_ready),
        .o_pclaim_line       (pclaim_line),
        .o_pclaim_tag        (pclaim_tag),
        .i_pclaim_rsp_valid  (pclaim_rsp_valid),
        .i_pclaim_rsp        (pclaim_rsp),
        .o_scan_valid        (scan_valid),
        .i_scan_ready        (scan_ready),
        .o_scan              (scan),
        .o_fold_valid        (fold_valid),
        .i_fold_ready        (fold_ready),
        .o_fold              (fold),
        .i_write_busy        (!icpt_idle),
        .o_claim_valid       (claim_valid),
        .i_claim_ready       (claim_take),
        .o_claim_tag         (claim_tag),
        .o_claim_line        (claim_line),
        .i_claim_granted     (claim_granted),
        .o_claim_drop_valid  (claim_drop_valid),
        .o_claim_drop_tag    (claim_drop_tag),
        .i_fwd_idle          (undo_fwd_idle),
        .i_fwd_err           (undo_fwd_error),
        .i_fwd_exhausted     (fwd_exhausted_walk),
        .i_fwd_aw_valid      (fwd_aw_valid),
        .o_fwd_aw_ready      (fwd_aw_ready),
        .i_fwd_aw            (fwd_aw),
        .i_fwd_w_valid       (fwd_w_valid),
        .o_fwd_w_ready       (fwd_w_ready),
        .i_fwd_w             (fwd_w),
        .o_fwd_b_valid       (fwd_b_valid),
        .i_fwd_ar_valid      (fwd_ar_valid),
        .o_fwd_ar_ready      (fwd_ar_ready),
        .i_fwd_ar            (fwd_ar),
        .o_fwd_r_valid       (fwd_r_valid),
        .o_mram_b            (m_b),
        .o_mram_r            (m_r),
        .i_rb_cross          (rb_cross),
        .o_rb_cross_done     (rb_cross_done),
        .i_rb_folded         (rb_folded),
        .i_rs_start          (rs_start),
        .i_rs_position       (rs_position),
        .i_rs_abandon        (rs_abandon),
        .o_rs_busy           (rs_busy),
        .o_rs_done           (rs_done),
        .o_rs_result         (rs_result),
        .o_rs_gen            (rs_gen),
        .o_rs_aw_valid       (rs_aw_valid),
        .i_rs_aw_ready       (rs_aw_ready),
        .o_rs_aw             (rs_aw),
        .o_rs_w_valid        (rs_w_valid),
        .i_rs_w_ready        (rs_w_ready),
        .o_rs_w              (rs_w),
        .i_rs_b_valid        (rs_b_valid),
        .i_rs_b              (d_b),
        .o_redo_status       (redo_status),
        .o_sb_seq            (sb_seq),
        .o_redo_gen          (redo_gen),
        .o_free_places       (free_places),
        .o_ev_valid          (redo_ev_valid),
        .o_ev                (redo_ev),
        .o_rs_ev_valid       (rs_ev_valid),
        .o_rs_ev             (rs_ev),
        .o_irq_commit        (redo_irq_commit),
        .o_irq_abort         (redo_irq_abort),
        .o_irq_point_lost    (redo_irq_point_lost),
        .o_cnt_commit        (cnt_commit),
        .o_cnt_abort         (cnt_redo_abort),
        .o_cnt_ring_bad      (cnt_ring_bad),
        .o_cnt_copied        (cnt_copied),
        .o_guard_hit         (m_guard_hit),
        .o_guard_client      (m_guard_client),
        .o_guard_addr        (m_guard_addr),
        .o_dram_ar_valid     (redo_ar_valid),
        .i_dram_ar_ready     (redo_ar_ready),
        .o_dram_ar           (redo_ar),
        .i_dram_r_valid      (d_r_valid[DSRC_RECOV] && d_r.id[IID_W-1]),
        .i_dram_r            (d_r),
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
    assign rs_busy     = 1'b0;
    assign rs_done     = 1'b0;
    assign rs_result   = '0;
    assign rs_gen      = '0;
    assign rs_ev_valid = 1'b0;
    assign rs_ev       = '0;
    assign rs_aw_valid = 1'b0;
    assign rs_aw       = '0;
    assign rs_w_valid  = 1'b0;
    assign rs_w        = '0;

    logic unused_trie_lost_level;
    assign unused_trie_lost_level = trie_lost_level;

    logic unused_restore_control;
    assign unused_restore_control = ^{rs_start, rs_position, rs_abandon, rs_aw_ready, rs_w_ready,
                                      rs_b_valid};
    assign redo_start_done = 1'b0;
    assign start_fail = 1'b0;
    assign redo_busy = 1'b0;
    assign redo_idle = 1'b1;
    assign redo_hold_commit = 1'b0;
    assign redo_hold_job = 1'b0;
    assign redo_force = 1'b0;
    assign fwd_done = 1'b1;
    assign prev_drop = 1'b0;
    assign alloc_valid = 1'b0;
    assign alloc_ptr = '0;
    assign alloc_exhausted = 1'b1;
    assign alloc_reset = 1'b0;
    assign pclaim_valid = 1'b0;
    assign pclaim_line = '0;
    assign pclaim_tag = '0;
    assign scan_valid = 1'b0;
    assign scan = '0;
    assign fold_valid = 1'b0;
    assign fold = '0;
    assign claim_valid = 1'b0;
    assign claim_tag = '0;
    assign claim_line = '0;
    assign claim_drop_valid = 1'b0;
    assign claim_drop_tag = '0;
    assign rb_cross_done = rb_cross;
    assign redo_status = '0;
    assign sb_seq = '0;
    assign redo_gen = '0;
    assign free_places = '0;
    assign redo_ev_valid = 1'b0;
    assign redo_ev = '0;
    assign redo_irq_commit = 1'b0;
    assign redo_irq_abort = 1'b0;
    assign redo_irq_point_lost = 1'b0;
    assign cnt_commit = 1'b0;
    assign cnt_redo_abort = 1'b0;
    assign cnt_ring_bad = 1'b0;
    assign cnt_copied = 1'b0;
    assign redo_ar_valid = 1'b0;
    assign redo_ar = '0;

    assign fwd_aw_ready = 1'b0;
    assign fwd_w_ready = 1'b0;
    assign fwd_b_valid = 1'b0;
    assign fwd_ar_ready = 1'b0;
    assign fwd_r_valid = 1'b0;
    assign m_b = '0;
    assign m_r = '0;
    assign m_guard_hit = 1'b0;
    assign m_guard_client = '0;
    assign m_guard_addr = '0;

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
                           i_m_mram_axi_rresp, i_m_mram_axi_rlast, fwd_aw_valid, fwd_aw,
                           fwd_w_valid, fwd_w, fwd_ar_valid, fwd_ar, redo_ar_ready, pclaim_ready, scan_ready,
                           pclaim_rsp_valid, pclaim_rsp, fold_ready, alloc_take, prev_valid,
                           prev_slot, prev_gen, prev_int_count, prev_leaf_count, prev_synced,
                           prev_flushed, fwd_exhausted_walk, claim_take, claim_granted,
                           undo_fwd_idle, undo_fwd_error, rb_folded, sched_mid, sched_overrun,
                           redo_on, redo_start, restore_active};
  end

  // The filter is not cleared after a rollback: the next interval takes a
  // new number, so no older entry can hit, and a blocking clear would stall
  // the L2 for a whole walk after every rollback.
  logic unused;
  assign unused = ^{filter_clear, cur_slot};

  // ===========================================================================
  // Tracking state
  // ===========================================================================
  // Interval number at which the current generation began
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gen_gin_r <= '0;
    end else if (redo_boundary || start_done) begin
      gen_gin_r <= epoch.gin;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tracking_lost_r <= 1'b0;
    end else if (unit_start) begin
      tracking_lost_r <= 1'b0;
    end else if (trie_lost) begin
      tracking_lost_r <= 1'b1;
    end else if (redo_boundary) begin
      tracking_lost_r <= 1'b0;
    end
  end

  // ===========================================================================
  // Events, counters and interrupts
  // ===========================================================================
  assign ecc_uncorr = icpt_ecc_uncorr || flt_ecc_uncorr || trie_ecc_uncorr;

  always_comb begin
    ev_valid    = '0;
    ev          = '0;

    ev_valid[0] = recov_ev_valid;
    ev[0]       = recov_ev;

    ev_valid[1] = undo_abort || undo_discard_error;
    if (undo_abort_cause == fj_undo_wr_pkg::UABORT_OVERFLOW) ev[1].code = EV_RING_OVERFLOW;
    else ev[1].code = EV_UNDO_AXI_ERR;
    ev[1].detail = {15'd0, undo_abort_cause == fj_undo_wr_pkg::UABORT_WRITE};
    if (undo_discard_error) ev[1].detail = 16'd2;
    ev[1].gin    = epoch.gin;
    ev[1].addr   = undo_abort_addr;

    ev_valid[2]  = undo_dropped;
    ev[2].code   = EV_CKPT_DROPPED;
    ev[2].gin    = epoch.gin;

    ev_valid[3]  = sched_timeout;
    ev[3].code   = EV_QUIESCE_TIMEOUT;
    ev[3].gin    = epoch.gin;

    ev_valid[4]  = trie_lost;
    ev[4].code   = EV_TRIE_LOST;
    ev[4].gin    = epoch.gin;
    ev[4].addr   = lost_addr;

    ev_valid[5]  = d_guard_hit;
    ev[5].code   = EV_GUARD_BLOCK;
    ev[5].source = {2'b00, d_guard_client};
    ev[5].gin    = epoch.gin;
    ev[5].addr   = d_guard_addr;

    ev_valid[6]  = ecc_uncorr;
    ev[6].code   = EV_ECC_UNCORR;
    ev[6].detail = {13'd0, trie_ecc_uncorr, flt_ecc_uncorr, icpt_ecc_uncorr};
    ev[6].gin    = epoch.gin;

    ev_valid[7]  = m_guard_hit;
    ev[7].code   = EV_GUARD_BLOCK;
    ev[7].source = {2'b01, m_guard_client};
    ev[7].gin    = epoch.gin;
    ev[7].addr   = m_guard_addr;

    ev_valid[8]  = redo_ev_valid;
    ev[8]        = redo_ev;
    ev[8].gin    = epoch.gin;

    ev_valid[9]  = rs_ev_valid;
    ev[9]        = rs_ev;
    ev[9].gin    = epoch.gin;
  end

  always_comb begin
    cnt                  = '0;
    cnt[CNT_WRITES]      = cnt_write;
    cnt[CNT_FAST]        = cnt_hit;
    cnt[CNT_RECORDS]     = cnt_record;
    cnt[CNT_TRIE_HITS]   = cnt_trie_hit;
    cnt[CNT_HINTS]       = cnt_hint;
    cnt[CNT_ROLLBACKS]   = cnt_rollback;
    cnt[CNT_RESTORED]    = cnt_restored;
    cnt[CNT_ECC_CORR]    = icpt_ecc_corr || flt_ecc_corr || trie_ecc_corr;
    cnt[CNT_ECC_UNCORR]  = ecc_uncorr;
    cnt[CNT_DROPPED]     = undo_dropped;
    cnt[CNT_ERR_EVENTS]  = cnt_err_event;
    cnt[CNT_FORWARDED]   = cnt_fwd;
    cnt[CNT_COPIED]      = cnt_copied;
    cnt[CNT_COMMITS]     = cnt_commit;
    cnt[CNT_REDO_ABORTS] = cnt_redo_abort;
    cnt[CNT_RING_BAD]    = cnt_ring_bad;
  end

  always_comb begin
    irq_set                       = recov_irq;
    irq_set[IRQ_INTERVAL_ABORTED] = recov_irq[IRQ_INTERVAL_ABORTED] || undo_abort || trie_lost;
    irq_set[IRQ_CKPT_DROPPED]     = recov_irq[IRQ_CKPT_DROPPED] || undo_dropped;
    irq_set[IRQ_QUIESCE_TIMEOUT]  = recov_irq[IRQ_QUIESCE_TIMEOUT] || sched_timeout;
    irq_set[IRQ_ECC_UNCORR]       = recov_irq[IRQ_ECC_UNCORR] || ecc_uncorr;
    irq_set[IRQ_GUARD]            = recov_irq[IRQ_GUARD] || d_guard_hit || m_guard_hit;
    irq_set[IRQ_TRACKING_LOST]    = recov_irq[IRQ_TRACKING_LOST] || trie_lost;
    irq_set[IRQ_REDO_COMMIT]      = recov_irq[IRQ_REDO_COMMIT] || redo_irq_commit;
    irq_set[IRQ_REDO_ABORT]       = recov_irq[IRQ_REDO_ABORT] || redo_irq_abort;
    irq_set[IRQ_POINT_LOST]       = recov_irq[IRQ_POINT_LOST] || redo_irq_point_lost;
  end

endmodule
