// =============================================================================
// fj_cpr_ctl.sv : registers, scheduler, recovery and start control
// =============================================================================

module fj_cpr_ctl
  import fj_cpr_pkg::*;
#(
    parameter  bit          REDO_EN         = 1'b1,
    parameter  bit          CONSOLIDATOR_EN = 1'b1,
    localparam int unsigned N_EV            = 10,
    localparam int unsigned SEG_CNT_W       = $clog2(RETAINED + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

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
    output logic o_enable,
    output logic o_unit_start,
    output logic o_scrub_tick,

    // Scheduler
    output gen_t   o_epoch_gen,
    output logic   o_redo_boundary,
    output logic   o_boundary_wait,
    output epoch_t o_epoch,
    output logic   o_advance,

    // Trie
    input logic i_trie_lost,
    input logic i_trie_start_done,
    input logic i_slot_ready,
    input logic i_mark_pend,
    input pa_t  i_lost_addr,
    input logic i_trie_idle,

    // Interceptor
    input  logic i_icpt_idle,
    output logic o_claim_hold,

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
    input logic i_recov_r_valid,

    // DRAM responses
    input mem_b_t i_dram_b,
    input mem_r_t i_dram_r,

    // MRAM guard
    input logic             i_mram_guard_hit,
    input logic [SRC_W-1:0] i_mram_guard_client,
    input pa_t              i_mram_guard_addr,

    // Decision pipeline
    input logic i_filter_busy,

    // Undo-log writer
    input seg_t                        [ RETAINED-1:0] i_seg_table,
    input logic                        [SEG_CNT_W-1:0] i_seg_count,
    input ring_pos_t                                   i_wr_pos,
    input seq_t                                        i_next_seq,
    input logic                                        i_undo_abort,
    input logic                                        i_undo_discard_error,
    input fj_undo_wr_pkg::undo_abort_e                 i_undo_abort_cause,
    input pa_t                                         i_undo_abort_addr,
    input logic                                        i_undo_aborted,
    input logic                                        i_undo_dropped,
    input logic                                        i_cnt_fwd,
    input logic                                        i_undo_idle,

    // Recovery
    output logic       o_truncate_valid,
    output logic [3:0] o_truncate_depth,
    output logic       o_block,

    // Tracking state
    output logic o_tracking_lost,

    // Recovery DRAM client
    output logic   o_recov_aw_valid,
    input  logic   i_recov_aw_ready,
    output mem_a_t o_recov_aw,
    output logic   o_recov_w_valid,
    input  logic   i_recov_w_ready,
    output mem_w_t o_recov_w,
    input  logic   i_recov_b_valid,
    output logic   o_recov_ar_valid,
    input  logic   i_recov_ar_ready,
    output mem_a_t o_recov_ar,

    // ECC events
    input logic i_icpt_ecc_corr,
    input logic i_icpt_ecc_uncorr,
    input logic i_flt_ecc_corr,
    input logic i_flt_ecc_uncorr,
    input logic i_trie_ecc_corr,
    input logic i_trie_ecc_uncorr,

    // Counter pulses
    input logic i_cnt_write,
    input logic i_cnt_hint,
    input logic i_cnt_hit,
    input logic i_cnt_trie_hit,
    input logic i_cnt_record,

    // DRAM guard
    input logic             i_dram_guard_hit,
    input logic [SRC_W-1:0] i_dram_guard_client,
    input pa_t              i_dram_guard_addr
);

  // ===========================================================================
  // Unit connections
  // ===========================================================================
  // Configuration and control
  logic start;
  logic start_done;
  logic start_done_sw;
  logic sw_ckpt;
  logic sw_rollback;
  logic [3:0] sw_depth;
  logic unfreeze;
  policy_t [ERR_CLASSES-1:0] policy;
  logic [ERR_LINES-1:0] err_mask;

  // Scheduler
  logic quiesce_req;
  qmode_e quiesce_mode;
  logic rb_quiesced;
  logic sched_timeout;
  logic quiescing;

  // Recovery
  logic rb_req;
  logic rb_done;
  logic filter_clear;
  logic freeze;
  logic recov_active;
  logic recov_busy;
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
  logic rs_clear;
  logic rs_clear_q_r;
  logic rs_clear_pend_r;
  logic rs_clear_go;
  logic rs_clear_done;

  // Events, counters and interrupts
  logic [N_EV-1:0] ev_valid;
  log_ent_t [N_EV-1:0] ev;
  logic [NUM_COUNTERS-1:0] cnt;

  logic [IRQ_W-1:0] irq_set;

  // Tracking state
  gin_t gen_gin_r;
  gin_t prev_gin_r;
  gin_t prev_gin;
  logic tracking_lost_r;

  // ECC events
  logic ecc_uncorr;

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
      .o_cfg          (o_cfg),
      .o_enable       (o_enable),
      .o_start        (start),
      .i_start_done   (start_done_sw),
      .i_start_fail   (i_start_fail),
      .o_sw_ckpt      (sw_ckpt),
      .o_sw_rollback  (sw_rollback),
      .o_sw_depth     (sw_depth),
      .o_unfreeze     (unfreeze),
      .o_policy       (policy),
      .o_err_mask     (err_mask),
      .o_scrub_tick   (o_scrub_tick),
      .i_quiescing    (quiescing),
      .i_quiesce_req  (quiesce_req),
      .i_quiesce_ack  (i_quiesce_ack),
      .i_rollback     (recov_active),
      .i_recov_busy   (recov_busy),
      .i_frozen       (freeze),
      .i_tracking_lost(tracking_lost_r),
      .i_aborted      (i_undo_aborted || tracking_lost_r),
      .i_retained     (retained),
      .i_epoch        (o_epoch),
      .i_ev_valid     (ev_valid),
      .i_ev           (ev),
      .i_cnt          (cnt),
      .i_irq_set      (irq_set),
      .i_redo_status  (i_redo_status),
      .i_sb_seq       (i_sb_seq),
      .i_redo_gen     (i_redo_gen),
      .i_free_places  (i_free_places),
      .i_redo_busy    (i_redo_busy),
      .o_sw_restore   (sw_restore),
      .o_sw_position  (sw_position),
      .o_start_restore(start_restore),
      .i_restore      (o_restore_active),
      .i_rs_result    (i_rs_result)
  );

  // ===========================================================================
  // Interval scheduler
  // ===========================================================================
  // A restore that cleared the build slots restarts the scheduler, so its
  // release advance takes stamp 0 of a new generation past the restored point.
  fj_sched u_sched (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (o_cfg),
      .i_enable       (o_enable),
      .i_start        (start),
      .i_start_done   (start_done_sw),
      .o_epoch        (o_epoch),
      .o_advance      (o_advance),
      .o_quiesce_req  (quiesce_req),
      .o_quiesce_mode (quiesce_mode),
      .i_quiesce_ack  (i_quiesce_ack),
      .i_sw_ckpt      (sw_ckpt),
      .i_force_ckpt   (i_undo_abort),
      .i_rb_req       (rb_req),
      .o_rb_quiesced  (rb_quiesced),
      .i_rb_done      (rb_done),
      .i_freeze       (freeze),
      .i_mark_pend    (i_mark_pend),
      .i_slot_ready   (i_slot_ready),
      .i_redo_hold    (i_redo_hold_job),
      .i_hold_commit  (i_redo_hold_commit),
      .i_force_redo   (i_redo_force),
      .i_force_lost   (i_trie_lost),
      .i_restart      (rs_clear_go),
      .i_restart_gen  (i_rs_gen),
      .o_redo_boundary(o_redo_boundary),
      .o_boundary_wait(o_boundary_wait),
      .o_mid          (o_sched_mid),
      .o_overrun      (o_sched_overrun),
      .o_timeout      (sched_timeout),
      .o_quiescing    (quiescing)
  );

  assign o_quiesce_req = quiesce_req;
  assign o_quiesce_mode = quiesce_mode;
  assign o_epoch_gen = o_epoch.gen;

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
      .i_cfg             (o_cfg),
      .i_err_valid       (i_err_valid),
      .i_err_class       (i_err_class),
      .i_err_mask        (err_mask),
      .i_policy          (policy),
      .i_sw_rollback     (sw_rollback),
      .i_sw_depth        (sw_depth),
      .i_sw_restore      (sw_restore),
      .i_sw_position     (sw_position),
      .i_enable          (o_enable),
      .o_rb_req          (rb_req),
      .i_rb_quiesced     (rb_quiesced),
      .o_rb_done         (rb_done),
      .i_gen_gin         (gen_gin_r),
      .i_prev_gin        (prev_gin),
      .o_rb_cross        (o_rb_cross),
      .i_rb_cross_done   (i_rb_cross_done),
      .o_rb_folded       (o_rb_folded),
      .i_icpt_idle       (i_icpt_idle),
      .i_undo_idle       (i_undo_idle),
      .i_trie_idle       (i_trie_idle),
      .i_seg             (i_seg_table),
      .i_seg_count       ((tracking_lost_r || !o_enable) ? '0 : i_seg_count),
      .i_wr_pos          (i_wr_pos),
      .i_next_seq        (i_next_seq),
      .i_epoch           (o_epoch),
      .o_truncate_valid  (o_truncate_valid),
      .o_truncate_depth  (o_truncate_depth),
      .o_filter_clear    (filter_clear),
      .o_block           (o_block),
      .o_claim_hold      (o_claim_hold),
      .o_dram_aw_valid   (o_recov_aw_valid),
      .i_dram_aw_ready   (i_recov_aw_ready),
      .o_dram_aw         (o_recov_aw),
      .o_dram_w_valid    (o_recov_w_valid),
      .i_dram_w_ready    (i_recov_w_ready),
      .o_dram_w          (o_recov_w),
      .i_dram_b_valid    (i_recov_b_valid),
      .i_dram_b          (i_dram_b),
      .o_dram_ar_valid   (o_recov_ar_valid),
      .i_dram_ar_ready   (i_recov_ar_ready),
      .o_dram_ar         (o_recov_ar),
      .i_dram_r_valid    (i_recov_r_valid && !i_dram_r.id[IID_W-1]),
      .i_dram_r          (i_dram_r),
      .o_freeze          (freeze),
      .i_unfreeze        (unfreeze),
      .o_active          (recov_active),
      .o_busy            (recov_busy),
      .o_retained        (retained),
      .o_ev_valid        (recov_ev_valid),
      .o_ev              (recov_ev),
      .o_cnt_rollback    (cnt_rollback),
      .o_cnt_restored    (cnt_restored),
      .o_cnt_err_event   (cnt_err_event),
      .o_irq_event       (recov_irq),
      .o_restore         (o_restore_active),
      .i_mram_idle       (i_redo_idle),
      .o_rs_start        (o_rs_start),
      .o_rs_position     (o_rs_position),
      .o_rs_abandon      (o_rs_abandon),
      .i_rs_busy         (i_rs_busy),
      .i_rs_done         (i_rs_done),
      .i_rs_ok           (i_rs_result.ok),
      .o_rs_clear        (rs_clear),
      .i_rs_clear_done   (rs_clear_done),
      .i_rs_dram_aw_valid(i_rs_aw_valid),
      .o_rs_dram_aw_ready(o_rs_aw_ready),
      .i_rs_dram_aw      (i_rs_aw),
      .i_rs_dram_w_valid (i_rs_w_valid),
      .o_rs_dram_w_ready (o_rs_w_ready),
      .i_rs_dram_w       (i_rs_w),
      .o_rs_dram_b_valid (o_rs_b_valid)
  );

  // Restore clear
  // After a restore has written DRAM, the build slots are formatted and the
  // filter and the undo ring are cleared by the start sequence of those units,
  // which software does not see as a start.
  assign rs_clear_go  = rs_clear && !rs_clear_q_r && !rs_clear_pend_r;
  assign o_unit_start = start || rs_clear_go;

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
  assign o_redo_start  = REDO_EN && start && !start_restore;

  logic trie_start_pend_r;
  logic redo_start_pend_r;
  logic flt_start_pend_r;
  logic start_q;
  logic flt_start_done;

  assign flt_start_done = flt_start_pend_r && !start_q && !i_filter_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trie_start_pend_r <= 1'b0;
      redo_start_pend_r <= 1'b0;
      flt_start_pend_r  <= 1'b0;
      start_q           <= 1'b0;
    end else begin
      start_q <= o_unit_start;
      if (o_unit_start) begin
        trie_start_pend_r <= 1'b1;
        redo_start_pend_r <= o_redo_start;
        flt_start_pend_r  <= 1'b1;
      end else if (i_start_fail) begin
        trie_start_pend_r <= 1'b0;
        redo_start_pend_r <= 1'b0;
        flt_start_pend_r  <= 1'b0;
      end else begin
        if (i_trie_start_done) trie_start_pend_r <= 1'b0;
        if (i_redo_start_done) redo_start_pend_r <= 1'b0;
        if (flt_start_done) flt_start_pend_r <= 1'b0;
      end
    end
  end

  assign start_done = (trie_start_pend_r || redo_start_pend_r || flt_start_pend_r) &&
      !i_start_fail && (!trie_start_pend_r || i_trie_start_done) &&
      (!redo_start_pend_r || i_redo_start_done) && (!flt_start_pend_r || flt_start_done);

  // The redo cluster runs from the start pulse, through the start, for as
  // long as the engine stays enabled.
  assign o_redo_on = o_enable || start || trie_start_pend_r || redo_start_pend_r ||
      flt_start_pend_r;

  // The filter is not cleared after a rollback: the next interval takes a
  // new number, so no older entry can hit, and a blocking clear would stall
  // the L2 for a whole walk after every rollback.
  logic unused;
  assign unused = filter_clear;

  // ===========================================================================
  // Tracking state
  // ===========================================================================
  // Interval numbers at which the current and the previous generation began.
  // A start or the clear of a restore leaves no older interval in the ring, so
  // both take the current number there.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gen_gin_r  <= '0;
      prev_gin_r <= '0;
    end else if (start_done) begin
      gen_gin_r  <= o_epoch.gin;
      prev_gin_r <= o_epoch.gin;
    end else if (o_redo_boundary) begin
      gen_gin_r  <= o_epoch.gin;
      prev_gin_r <= gen_gin_r;
    end
  end

  // Taken from the boundary cycle on, so the available depths do not lag it
  assign prev_gin = o_redo_boundary ? gen_gin_r : prev_gin_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tracking_lost_r <= 1'b0;
    end else if (o_unit_start) begin
      tracking_lost_r <= 1'b0;
    end else if (i_trie_lost) begin
      tracking_lost_r <= 1'b1;
    end else if (o_redo_boundary) begin
      tracking_lost_r <= 1'b0;
    end
  end

  assign o_tracking_lost = tracking_lost_r;

  // ===========================================================================
  // Events, counters and interrupts
  // ===========================================================================
  assign ecc_uncorr = i_icpt_ecc_uncorr || i_flt_ecc_uncorr || i_trie_ecc_uncorr;

  always_comb begin
    ev_valid    = '0;
    ev          = '0;

    ev_valid[0] = recov_ev_valid;
    ev[0]       = recov_ev;

    ev_valid[1] = i_undo_abort || i_undo_discard_error;
    if (i_undo_abort_cause == fj_undo_wr_pkg::UABORT_OVERFLOW) ev[1].code = EV_RING_OVERFLOW;
    else ev[1].code = EV_UNDO_AXI_ERR;
    ev[1].detail = {15'd0, i_undo_abort_cause == fj_undo_wr_pkg::UABORT_WRITE};
    if (i_undo_discard_error) ev[1].detail = 16'd2;
    ev[1].gin    = o_epoch.gin;
    ev[1].addr   = i_undo_abort_addr;

    ev_valid[2]  = i_undo_dropped;
    ev[2].code   = EV_CKPT_DROPPED;
    ev[2].gin    = o_epoch.gin;

    ev_valid[3]  = sched_timeout;
    ev[3].code   = EV_QUIESCE_TIMEOUT;
    ev[3].gin    = o_epoch.gin;

    ev_valid[4]  = i_trie_lost;
    ev[4].code   = EV_TRIE_LOST;
    ev[4].gin    = o_epoch.gin;
    ev[4].addr   = i_lost_addr;

    ev_valid[5]  = i_dram_guard_hit;
    ev[5].code   = EV_GUARD_BLOCK;
    ev[5].source = {2'b00, i_dram_guard_client};
    ev[5].gin    = o_epoch.gin;
    ev[5].addr   = i_dram_guard_addr;

    ev_valid[6]  = ecc_uncorr;
    ev[6].code   = EV_ECC_UNCORR;
    ev[6].detail = {13'd0, i_trie_ecc_uncorr, i_flt_ecc_uncorr, i_icpt_ecc_uncorr};
    ev[6].gin    = o_epoch.gin;

    ev_valid[7]  = i_mram_guard_hit;
    ev[7].code   = EV_GUARD_BLOCK;
    ev[7].source = {2'b01, i_mram_guard_client};
    ev[7].gin    = o_epoch.gin;
    ev[7].addr   = i_mram_guard_addr;

    ev_valid[8]  = i_redo_ev_valid;
    ev[8]        = i_redo_ev;
    ev[8].gin    = o_epoch.gin;

    ev_valid[9]  = i_rs_ev_valid;
    ev[9]        = i_rs_ev;
    ev[9].gin    = o_epoch.gin;
  end

  always_comb begin
    cnt                  = '0;
    cnt[CNT_WRITES]      = i_cnt_write;
    cnt[CNT_FAST]        = i_cnt_hit;
    cnt[CNT_RECORDS]     = i_cnt_record;
    cnt[CNT_TRIE_HITS]   = i_cnt_trie_hit;
    cnt[CNT_HINTS]       = i_cnt_hint;
    cnt[CNT_ROLLBACKS]   = cnt_rollback;
    cnt[CNT_RESTORED]    = cnt_restored;
    cnt[CNT_ECC_CORR]    = i_icpt_ecc_corr || i_flt_ecc_corr || i_trie_ecc_corr;
    cnt[CNT_ECC_UNCORR]  = ecc_uncorr;
    cnt[CNT_DROPPED]     = i_undo_dropped;
    cnt[CNT_ERR_EVENTS]  = cnt_err_event;
    cnt[CNT_FORWARDED]   = i_cnt_fwd;
    cnt[CNT_COPIED]      = i_cnt_copied;
    cnt[CNT_COMMITS]     = i_cnt_commit;
    cnt[CNT_REDO_ABORTS] = i_cnt_redo_abort;
    cnt[CNT_RING_BAD]    = i_cnt_ring_bad;
  end

  always_comb begin
    irq_set                       = recov_irq;
    irq_set[IRQ_INTERVAL_ABORTED] = recov_irq[IRQ_INTERVAL_ABORTED] || i_undo_abort || i_trie_lost;
    irq_set[IRQ_CKPT_DROPPED]     = recov_irq[IRQ_CKPT_DROPPED] || i_undo_dropped;
    irq_set[IRQ_QUIESCE_TIMEOUT]  = recov_irq[IRQ_QUIESCE_TIMEOUT] || sched_timeout;
    irq_set[IRQ_ECC_UNCORR]       = recov_irq[IRQ_ECC_UNCORR] || ecc_uncorr;
    irq_set[IRQ_GUARD]            = recov_irq[IRQ_GUARD] || i_dram_guard_hit || i_mram_guard_hit;
    irq_set[IRQ_TRACKING_LOST]    = recov_irq[IRQ_TRACKING_LOST] || i_trie_lost;
    irq_set[IRQ_REDO_COMMIT]      = recov_irq[IRQ_REDO_COMMIT] || i_redo_irq_commit;
    irq_set[IRQ_REDO_ABORT]       = recov_irq[IRQ_REDO_ABORT] || i_redo_irq_abort;
    irq_set[IRQ_POINT_LOST]       = recov_irq[IRQ_POINT_LOST] || i_redo_irq_point_lost;
  end

endmodule
