// =============================================================================
// fj_recov.sv : recovery sequencer, error policy and rollback control
// =============================================================================

module fj_recov
  import fj_cpr_pkg::*;
  import fj_recov_pkg::*;
#(
    parameter  bit          REDO_EN   = 1'b1,
    localparam int unsigned SEG_CNT_W = $clog2(RETAINED + 1)
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // Only the ring, the regions and the ratio are used here.
    input  cfg_t                        i_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  logic      [  ERR_LINES-1:0] i_err_valid,
    input  logic      [2*ERR_LINES-1:0] i_err_class,
    input  logic      [  ERR_LINES-1:0] i_err_mask,
    input  policy_t   [ERR_CLASSES-1:0] i_policy,
    input  logic                        i_sw_rollback,
    input  logic      [    DEPTH_W-1:0] i_sw_depth,
    input  logic                        i_sw_restore,
    input  logic      [    DEPTH_W-1:0] i_sw_position,
    input  logic                        i_enable,
    output logic                        o_rb_req,
    input  logic                        i_rb_quiesced,
    output logic                        o_rb_done,
    input  gin_t                        i_gen_gin,
    input  gin_t                        i_prev_gin,
    output logic                        o_rb_cross,
    input  logic                        i_rb_cross_done,
    output logic                        o_rb_folded,
    input  logic                        i_icpt_idle,
    input  logic                        i_undo_idle,
    input  logic                        i_trie_idle,
    input  seg_t      [   RETAINED-1:0] i_seg,
    input  logic      [  SEG_CNT_W-1:0] i_seg_count,
    input  ring_pos_t                   i_wr_pos,
    input  seq_t                        i_next_seq,
    // verilator lint_off UNUSEDSIGNAL
    // Only the interval number goes into the log.
    input  epoch_t                      i_epoch,
    // verilator lint_on UNUSEDSIGNAL
    output logic                        o_truncate_valid,
    output logic      [    DEPTH_W-1:0] o_truncate_depth,
    output logic                        o_filter_clear,
    output logic                        o_block,
    output logic                        o_claim_hold,
    output logic                        o_dram_aw_valid,
    input  logic                        i_dram_aw_ready,
    output mem_a_t                      o_dram_aw,
    output logic                        o_dram_w_valid,
    input  logic                        i_dram_w_ready,
    output mem_w_t                      o_dram_w,
    input  logic                        i_dram_b_valid,
    input  mem_b_t                      i_dram_b,
    output logic                        o_dram_ar_valid,
    input  logic                        i_dram_ar_ready,
    output mem_a_t                      o_dram_ar,
    input  logic                        i_dram_r_valid,
    input  mem_r_t                      i_dram_r,
    output logic                        o_freeze,
    input  logic                        i_unfreeze,
    output logic                        o_active,
    output logic                        o_busy,
    output logic      [  SEG_CNT_W-1:0] o_retained,
    output logic                        o_ev_valid,
    output log_ent_t                    o_ev,
    output logic                        o_cnt_rollback,
    output logic                        o_cnt_restored,
    output logic                        o_cnt_err_event,
    output logic      [      IRQ_W-1:0] o_irq_event,
    output logic                        o_restore,
    input  logic                        i_mram_idle,
    output logic                        o_rs_start,
    output logic      [    DEPTH_W-1:0] o_rs_position,
    output logic                        o_rs_abandon,
    input  logic                        i_rs_busy,
    input  logic                        i_rs_done,
    input  logic                        i_rs_ok,
    output logic                        o_rs_clear,
    input  logic                        i_rs_clear_done,
    input  logic                        i_rs_dram_aw_valid,
    output logic                        o_rs_dram_aw_ready,
    input  mem_a_t                      i_rs_dram_aw,
    input  logic                        i_rs_dram_w_valid,
    output logic                        o_rs_dram_w_ready,
    input  mem_w_t                      i_rs_dram_w,
    output logic                        o_rs_dram_b_valid
);

  localparam int unsigned RBAD_W = RBAD_AXI + 1;

  typedef enum logic [3:0] {
    SQ_IDLE,
    SQ_QUIESCE,
    SQ_DRAIN,
    SQ_SETUP,
    SQ_CROSS,
    SQ_LAUNCH,
    SQ_RUN,
    SQ_STOP,
    SQ_EV1,
    SQ_EV2,
    SQ_RESTORE,
    SQ_RELEASE
  } sq_state_e;

  // ---------------------------------------------------------------------------
  // Available rollback depths
  // ---------------------------------------------------------------------------
  logic [RETAINED-1:0] depth_ok_r;

  fj_recov_avail #(
      .REDO_EN(REDO_EN)
  ) u_avail (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_redo_ratio(i_cfg.redo_ratio),
      .i_seg       (i_seg),
      .i_seg_count (i_seg_count),
      .i_gin       (i_epoch.gin),
      .i_prev_gin  (i_prev_gin),
      .o_depth_ok  (depth_ok_r),
      .o_retained  (o_retained)
  );

  // ---------------------------------------------------------------------------
  // Shared declarations
  // ---------------------------------------------------------------------------
  sq_state_e               sq_state_r;
  logic      [DEPTH_W-1:0] run_depth_r;
  logic                    deeper_pend_r;
  logic      [DEPTH_W-1:0] deeper_depth_r;
  logic                    sq_accepting;
  logic                    sq_start;
  logic                    sq_deeper;
  logic      [DEPTH_W-1:0] req_depth;
  logic                    rs_pend_r;
  logic      [DEPTH_W-1:0] rs_pos_r;
  logic                    rs_mode;
  logic                    rs_go;
  logic                    rs_accepting;
  logic      [DEPTH_W-1:0] rs_pos;
  logic                    rs_deeper;
  logic                    rs_switch;
  logic                    rs_raise;
  logic                    sq_start_rs;
  logic                    rs_end;
  logic                    rs_requeue;
  logic                    rs_ok;

  logic                    seq_ev_req;
  ev_t                     seq_ev;
  logic                    srv_ev_req;
  ev_t                     srv_ev;
  logic                    frz_ev_req;
  logic                    seq_grant;
  logic                    srv_grant;
  logic                    frz_grant;

  logic      [  IRQ_W-1:0] irq_nxt;

  // ---------------------------------------------------------------------------
  // Event output, one entry a cycle
  // ---------------------------------------------------------------------------
  logic                    ev_valid_r;
  log_ent_t                ev_r;
  ev_t                     ev_pick;

  assign seq_grant = seq_ev_req;
  assign srv_grant = srv_ev_req && !seq_ev_req;
  assign frz_grant = frz_ev_req && !seq_ev_req && !srv_ev_req;

  always_comb begin
    if (seq_ev_req) ev_pick = seq_ev;
    else if (srv_ev_req) ev_pick = srv_ev;
    else ev_pick = make_ev(EV_FREEZE, '0);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ev_valid_r <= 1'b0;
      ev_r       <= '0;
    end else begin
      ev_valid_r <= seq_ev_req || srv_ev_req || frz_ev_req;
      if (seq_ev_req || srv_ev_req || frz_ev_req) begin
        ev_r.code      <= ev_pick.code;
        ev_r.source    <= ev_pick.source;
        ev_r.err_class <= ev_pick.err_class;
        ev_r.detail    <= ev_pick.detail;
        ev_r.gin       <= i_epoch.gin;
        ev_r.addr      <= ev_pick.addr;
      end
    end
  end

  assign o_ev_valid = ev_valid_r;
  assign o_ev       = ev_r;

  // ---------------------------------------------------------------------------
  // Intake and policy server
  // ---------------------------------------------------------------------------
  logic srv_irq_err_event;
  logic srv_irq_refused;
  logic srv_cnt_err_event;
  logic srv_busy;

  fj_recov_server #(
      .REDO_EN(REDO_EN)
  ) u_server (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_err_valid    (i_err_valid),
      .i_err_class    (i_err_class),
      .i_err_mask     (i_err_mask),
      .i_policy       (i_policy),
      .i_sw_rollback  (i_sw_rollback),
      .i_sw_depth     (i_sw_depth),
      .i_sw_restore   (i_sw_restore),
      .i_sw_position  (i_sw_position),
      .i_enable       (i_enable),
      .i_depth_ok     (depth_ok_r),
      .i_sq_idle      (sq_state_r == SQ_IDLE),
      .i_sq_accepting (sq_accepting),
      .i_deepest      (deeper_pend_r ? deeper_depth_r : run_depth_r),
      .i_rs_mode      (rs_mode),
      .i_rs_pend      (rs_pend_r),
      .i_rs_pend_pos  (rs_pos_r),
      .i_rs_accepting (rs_accepting),
      .i_rs_pos       (rs_pos),
      .i_rs_requeue   (rs_requeue),
      .o_start        (sq_start),
      .o_deeper       (sq_deeper),
      .o_start_rs     (sq_start_rs),
      .o_rs_deeper    (rs_deeper),
      .o_rs_raise     (rs_raise),
      .o_rs_switch    (rs_switch),
      .o_req_depth    (req_depth),
      .i_unfreeze     (i_unfreeze),
      .o_freeze       (o_freeze),
      .o_frz_req      (frz_ev_req),
      .i_frz_grant    (frz_grant),
      .o_ev_req       (srv_ev_req),
      .o_ev           (srv_ev),
      .i_ev_grant     (srv_grant),
      .o_irq_err_event(srv_irq_err_event),
      .o_irq_refused  (srv_irq_refused),
      .o_cnt_err_event(srv_cnt_err_event),
      .o_busy         (srv_busy)
  );

  assign rs_mode = rs_pend_r || (sq_state_r == SQ_RESTORE);


  // ---------------------------------------------------------------------------
  // Replay engine
  // ---------------------------------------------------------------------------
  logic                       rp_start;
  logic                       rp_write_r;
  logic                       rp_stop;
  seq_t                       rp_count_r;
  ring_pos_t                  rp_first_pos_r;
  seq_t                       rp_first_seq_r;
  seq_t        [RETAINED-1:0] rp_seg_off_r;
  gin_t        [RETAINED-1:0] rp_seg_gin_r;
  logic                       rp_busy;
  logic                       rp_done;
  replay_res_e                rp_result;
  logic        [  RBAD_W-1:0] rp_bad_flags;
  pa_t                        rp_bad_addr;
  logic                       rp_line;
  logic                       rp_aw_valid;
  logic                       rp_aw_ready;
  mem_a_t                     rp_aw;
  logic                       rp_w_valid;
  logic                       rp_w_ready;
  mem_w_t                     rp_w;
  logic                       rp_b_valid;

  fj_recov_replay u_replay (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_ring_base    (i_cfg.ring_base),
      .i_ring_pages   (i_cfg.ring_pages),
      .i_region       (i_cfg.region),
      .i_start        (rp_start),
      .i_write        (rp_write_r),
      .i_stop         (rp_stop),
      .i_count        (rp_count_r),
      .i_first_pos    (rp_first_pos_r),
      .i_first_seq    (rp_first_seq_r),
      .i_seg_off      (rp_seg_off_r),
      .i_seg_gin      (rp_seg_gin_r),
      .o_busy         (rp_busy),
      .o_done         (rp_done),
      .o_result       (rp_result),
      .o_bad_flags    (rp_bad_flags),
      .o_bad_addr     (rp_bad_addr),
      .o_cnt_restored (rp_line),
      .o_dram_aw_valid(rp_aw_valid),
      .i_dram_aw_ready(rp_aw_ready),
      .o_dram_aw      (rp_aw),
      .o_dram_w_valid (rp_w_valid),
      .i_dram_w_ready (rp_w_ready),
      .o_dram_w       (rp_w),
      .i_dram_b_valid (rp_b_valid),
      .i_dram_b       (i_dram_b),
      .o_dram_ar_valid(o_dram_ar_valid),
      .i_dram_ar_ready(i_dram_ar_ready),
      .o_dram_ar      (o_dram_ar),
      .i_dram_r_valid (i_dram_r_valid),
      .i_dram_r       (i_dram_r)
  );

  // ---------------------------------------------------------------------------
  // Restore control
  // ---------------------------------------------------------------------------
  logic rs_line;

  fj_recov_restore u_restore (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_go             (rs_go),
      .i_position       (rs_pos_r),
      .i_deeper         (rs_deeper),
      .i_deeper_position(req_depth),
      .o_accepting      (rs_accepting),
      .o_position       (rs_pos),
      .o_requeue        (rs_requeue),
      .o_end            (rs_end),
      .o_ok             (rs_ok),
      .i_mram_idle      (i_mram_idle),
      .o_rs_start       (o_rs_start),
      .o_rs_position    (o_rs_position),
      .o_rs_abandon     (o_rs_abandon),
      .i_rs_busy        (i_rs_busy),
      .i_rs_done        (i_rs_done),
      .i_rs_ok          (i_rs_ok),
      .o_rs_clear       (o_rs_clear),
      .i_rs_clear_done  (i_rs_clear_done),
      .i_rp_aw_valid    (rp_aw_valid),
      .o_rp_aw_ready    (rp_aw_ready),
      .i_rp_aw          (rp_aw),
      .i_rp_w_valid     (rp_w_valid),
      .o_rp_w_ready     (rp_w_ready),
      .i_rp_w           (rp_w),
      .o_rp_b_valid     (rp_b_valid),
      .i_rs_aw_valid    (i_rs_dram_aw_valid),
      .o_rs_aw_ready    (o_rs_dram_aw_ready),
      .i_rs_aw          (i_rs_dram_aw),
      .i_rs_w_valid     (i_rs_dram_w_valid),
      .o_rs_w_ready     (o_rs_dram_w_ready),
      .i_rs_w           (i_rs_dram_w),
      .o_rs_b_valid     (o_rs_dram_b_valid),
      .o_rs_line        (rs_line),
      .o_dram_aw_valid  (o_dram_aw_valid),
      .i_dram_aw_ready  (i_dram_aw_ready),
      .o_dram_aw        (o_dram_aw),
      .o_dram_w_valid   (o_dram_w_valid),
      .i_dram_w_ready   (i_dram_w_ready),
      .o_dram_w         (o_dram_w),
      .i_dram_b_valid   (i_dram_b_valid),
      .i_dram_b_resp    (i_dram_b.resp)
  );

  assign o_cnt_restored = rp_line || rs_line;

  // ---------------------------------------------------------------------------
  // Rollback sequencer
  // ---------------------------------------------------------------------------
  ev_t                  ev1_r;
  ev_t                  ev2_r;
  logic                 ev2_valid_r;
  logic                 after_setup_r;
  logic                 rel_truncate_r;
  logic                 rel_clear_r;
  logic                 rel_done_ok_r;
  logic                 rel_rb_irq_r;
  logic                 rel_rs_r;
  logic                 rel_rs_ok_r;
  logic                 esc_r;
  logic                 undo_run_r;
  logic                 setup_abandon;
  logic                 setup_cross;
  logic                 run_valid;
  logic [SEG_IDX_W-1:0] target;

  logic                 rb_done_r;
  logic                 crossed_r;
  logic                 cross_r;
  logic                 folded_r;
  logic                 truncate_r;
  logic                 adv_hold_r;
  logic                 filter_clear_r;
  logic                 cnt_rollback_r;
  logic [    IRQ_W-1:0] irq_r;

  // No request is taken in a setup cycle that refuses the rollback, so the
  // server judges it after the release
  assign sq_accepting = (sq_state_r == SQ_QUIESCE) || (sq_state_r == SQ_DRAIN) ||
      ((sq_state_r == SQ_SETUP) && (rs_pend_r || run_valid)) || (sq_state_r == SQ_CROSS) ||
      (sq_state_r == SQ_LAUNCH) || (sq_state_r == SQ_RUN) || (sq_state_r == SQ_STOP) ||
      ((sq_state_r == SQ_EV1) && after_setup_r);
  assign run_valid = (run_depth_r != '0) && (run_depth_r <= DEPTH_W'(RETAINED)) &&
      depth_ok_r[SEG_IDX_W'(run_depth_r-1'b1)];
  assign target = SEG_IDX_W'(run_depth_r - 1'b1);

  seq_t [RETAINED-1:0] seg_seq;
  gin_t [RETAINED-1:0] seg_gin;

  for (genvar k = 0; k < RETAINED; k++) begin : g_seg
    assign seg_seq[k] = i_seg[k].seq;
    assign seg_gin[k] = i_seg[k].gin;
  end
  assign rp_start = (sq_state_r == SQ_LAUNCH);
  assign rp_stop = (sq_state_r == SQ_RUN) && (deeper_pend_r || rs_pend_r) && !rp_done;
  // Setup decisions. A restore request ends an undo rollback that is still
  // held, whether or not its replay has begun. A larger position taken in
  // the setup cycle holds the restore back by one cycle, so the engine starts
  // with it.
  assign setup_abandon = (sq_state_r == SQ_SETUP) && undo_run_r && (rs_pend_r || rs_switch);
  assign setup_cross = (sq_state_r == SQ_SETUP) && !setup_abandon && !rs_pend_r && run_valid &&
      REDO_EN && !crossed_r && (seg_gin[target] < i_gen_gin);
  assign rs_go = (sq_state_r == SQ_SETUP) && rs_pend_r && !undo_run_r && !rs_raise;
  assign seq_ev_req = (sq_state_r == SQ_EV1) || (sq_state_r == SQ_EV2);
  assign seq_ev = (sq_state_r == SQ_EV2) ? ev2_r : ev1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sq_state_r     <= SQ_IDLE;
      run_depth_r    <= '0;
      deeper_pend_r  <= 1'b0;
      deeper_depth_r <= '0;
      rp_write_r     <= 1'b0;
      rp_count_r     <= '0;
      rp_first_pos_r <= '0;
      rp_first_seq_r <= '0;
      rp_seg_off_r   <= '0;
      rp_seg_gin_r   <= '0;
      ev1_r          <= '0;
      ev2_r          <= '0;
      ev2_valid_r    <= 1'b0;
      after_setup_r  <= 1'b0;
      rel_truncate_r <= 1'b0;
      rel_clear_r    <= 1'b0;
      rel_done_ok_r  <= 1'b0;
      rel_rb_irq_r   <= 1'b0;
      rel_rs_r       <= 1'b0;
      rel_rs_ok_r    <= 1'b0;
      esc_r          <= 1'b0;
      undo_run_r     <= 1'b0;
      rs_pend_r      <= 1'b0;
      rs_pos_r       <= '0;
      crossed_r      <= 1'b0;
    end else begin
      unique case (sq_state_r)
        SQ_IDLE: begin
          crossed_r <= 1'b0;
          esc_r     <= 1'b0;
          rel_rs_r  <= 1'b0;
          if (sq_start || sq_start_rs) begin
            run_depth_r    <= req_depth;
            deeper_pend_r  <= 1'b0;
            rp_write_r     <= REDO_EN;
            rel_truncate_r <= 1'b0;
            rel_clear_r    <= 1'b0;
            rel_done_ok_r  <= 1'b0;
            rel_rb_irq_r   <= sq_start;
            undo_run_r     <= sq_start;
            rs_pend_r      <= sq_start_rs;
            rs_pos_r       <= req_depth;
            sq_state_r     <= SQ_QUIESCE;
          end
        end

        SQ_QUIESCE: begin
          if (i_rb_quiesced) sq_state_r <= SQ_DRAIN;
        end

        SQ_DRAIN: begin
          if (i_icpt_idle && i_undo_idle && i_trie_idle) sq_state_r <= SQ_SETUP;
        end

        SQ_SETUP: begin
          rp_count_r     <= i_next_seq - seg_seq[target];
          rp_first_pos_r <= ring_prev(i_wr_pos, i_cfg.ring_pages);
          rp_first_seq_r <= i_next_seq - 32'd1;
          for (int k = 0; k < RETAINED; k++) begin
            rp_seg_off_r[k] <= i_next_seq - seg_seq[k];
            rp_seg_gin_r[k] <= seg_gin[k];
          end
          if (setup_abandon) begin
            ev1_r         <= make_ev(EV_ROLLBACK_ABANDON, 16'(run_depth_r));
            ev2_valid_r   <= 1'b0;
            after_setup_r <= 1'b1;
            undo_run_r    <= 1'b0;
            sq_state_r    <= SQ_EV1;
          end else if (rs_go) begin
            rs_pend_r    <= 1'b0;
            rel_rb_irq_r <= esc_r;
            sq_state_r   <= SQ_RESTORE;
          end else if (rs_pend_r) begin
            sq_state_r <= SQ_SETUP;
          end else if (setup_cross) begin
            // A target before the current redo boundary first settles the
            // previous trie's checkpoint, whose lines the replay changes
            sq_state_r <= SQ_CROSS;
          end else if (run_valid) begin
            sq_state_r <= SQ_LAUNCH;
          end else begin
            ev1_r          <= make_ev(EV_ROLLBACK_REFUSED, REFUSE_DEPTH);
            ev2_valid_r    <= 1'b0;
            after_setup_r  <= 1'b0;
            rel_truncate_r <= 1'b0;
            rel_clear_r    <= 1'b0;
            rel_done_ok_r  <= 1'b0;
            sq_state_r     <= SQ_EV1;
          end
        end

        // Back through setup, because a deeper request taken during the wait
        // has changed the depth and the record count
        SQ_CROSS: begin
          if (i_rb_cross_done) begin
            crossed_r  <= 1'b1;
            sq_state_r <= SQ_SETUP;
          end
        end

        SQ_LAUNCH: sq_state_r <= SQ_RUN;

        SQ_RUN: begin
          // A deeper or restore request taken with the last response still
          // abandons the rollback, which has no truncation or release of its
          // own yet
          if (deeper_pend_r || rs_pend_r) begin
            sq_state_r <= SQ_STOP;
          end else if (rp_done && (sq_deeper || (rs_switch && (rp_result == RES_OK)))) begin
            sq_state_r <= SQ_STOP;
          end else if (rp_done) begin
            after_setup_r <= 1'b0;
            if (rp_result == RES_OK && !rp_write_r) begin
              rp_write_r <= 1'b1;
              sq_state_r <= SQ_SETUP;
            end else if (rp_result == RES_OK) begin
              ev1_r          <= make_ev(EV_ROLLBACK_DONE, 16'(run_depth_r));
              ev2_valid_r    <= 1'b0;
              rel_truncate_r <= 1'b1;
              rel_clear_r    <= 1'b1;
              rel_done_ok_r  <= 1'b1;
              sq_state_r     <= SQ_EV1;
            end else begin
              ev1_r          <= make_ev(EV_RECORD_BAD, 16'(rp_bad_flags));
              ev1_r.addr     <= rp_bad_addr;
              ev2_valid_r    <= 1'b1;
              rel_truncate_r <= 1'b0;
              rel_done_ok_r  <= 1'b0;
              // The full build escalates to a restore of the newest recovery point
              if (rp_write_r) begin
                ev2_r       <= make_ev(EV_ROLLBACK_ESCALATE, 16'(run_depth_r));
                rel_clear_r <= 1'b1;
                rs_pend_r   <= 1'b1;
                rs_pos_r    <= '0;
                esc_r       <= 1'b1;
                undo_run_r  <= 1'b0;
              end else begin
                ev2_r       <= make_ev(EV_ROLLBACK_REFUSED, REFUSE_BAD_REC);
                rel_clear_r <= 1'b0;
              end
              sq_state_r <= SQ_EV1;
            end
          end
        end

        SQ_STOP: begin
          if (!rp_busy) begin
            ev1_r         <= make_ev(EV_ROLLBACK_ABANDON, 16'(run_depth_r));
            ev2_valid_r   <= 1'b0;
            after_setup_r <= 1'b1;
            run_depth_r   <= deeper_depth_r;
            rp_write_r    <= REDO_EN;
            if (rs_pend_r || rs_switch) undo_run_r <= 1'b0;
            sq_state_r <= SQ_EV1;
          end
        end

        SQ_EV1: begin
          if (seq_grant) begin
            if (ev2_valid_r) sq_state_r <= SQ_EV2;
            else if (after_setup_r) sq_state_r <= SQ_SETUP;
            else sq_state_r <= SQ_RELEASE;
          end
        end

        SQ_EV2: begin
          if (seq_grant && rs_pend_r) sq_state_r <= SQ_SETUP;
          else if (seq_grant) sq_state_r <= SQ_RELEASE;
        end

        SQ_RESTORE: begin
          if (rs_end) begin
            rel_rs_r    <= 1'b1;
            rel_rs_ok_r <= rs_ok;
            if (rs_ok) rel_clear_r <= 1'b1;
            sq_state_r <= SQ_RELEASE;
          end
        end

        SQ_RELEASE: sq_state_r <= SQ_IDLE;

        default: sq_state_r <= SQ_IDLE;
      endcase

      // Deeper requests fold into the depth until the replay has begun
      if ((sq_state_r == SQ_QUIESCE) || (sq_state_r == SQ_DRAIN)) begin
        if (deeper_pend_r) run_depth_r <= deeper_depth_r;
        deeper_pend_r <= 1'b0;
      end
      if ((sq_state_r == SQ_CROSS) && deeper_pend_r) begin
        run_depth_r   <= deeper_depth_r;
        deeper_pend_r <= 1'b0;
      end
      if ((sq_state_r == SQ_STOP) && !rp_busy) deeper_pend_r <= 1'b0;
      if (sq_deeper) begin
        deeper_pend_r  <= 1'b1;
        deeper_depth_r <= req_depth;
      end
      if (rs_switch || rs_raise) begin
        rs_pend_r <= 1'b1;
        rs_pos_r  <= req_depth;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pulses and interrupts
  // ---------------------------------------------------------------------------
  always_comb begin
    irq_nxt                      = '0;
    irq_nxt[IRQ_ERR_EVENT]       = srv_irq_err_event;
    irq_nxt[IRQ_ROLLBACK_FAILED] = srv_irq_refused;
    if (frz_grant) irq_nxt[IRQ_FROZEN] = 1'b1;
    if ((sq_state_r == SQ_RELEASE) && rel_rb_irq_r) begin
      if (rel_done_ok_r) irq_nxt[IRQ_ROLLBACK_DONE] = 1'b1;
      else irq_nxt[IRQ_ROLLBACK_FAILED] = 1'b1;
    end
    if ((sq_state_r == SQ_RELEASE) && rel_rs_r) begin
      if (rel_rs_ok_r) irq_nxt[IRQ_RESTORE_DONE] = 1'b1;
      else irq_nxt[IRQ_RESTORE_FAILED] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rb_done_r       <= 1'b0;
      cross_r         <= 1'b0;
      folded_r        <= 1'b0;
      truncate_r      <= 1'b0;
      adv_hold_r      <= 1'b0;
      filter_clear_r  <= 1'b0;
      cnt_rollback_r  <= 1'b0;
      irq_r           <= '0;
      o_cnt_err_event <= 1'b0;
    end else begin
      rb_done_r <= (sq_state_r == SQ_RELEASE);
      cross_r         <= setup_cross;
      folded_r <= (sq_state_r == SQ_RELEASE) && crossed_r;
      truncate_r <= (sq_state_r == SQ_RELEASE) && rel_truncate_r;
      adv_hold_r <= rb_done_r;
      filter_clear_r <= (sq_state_r == SQ_RELEASE) && rel_clear_r;
      cnt_rollback_r <= (sq_state_r == SQ_RELEASE) && rel_done_ok_r;
      irq_r <= irq_nxt;
      o_cnt_err_event <= srv_cnt_err_event;
    end
  end

  assign o_rb_req         = (sq_state_r != SQ_IDLE) || rb_done_r;
  assign o_active         = (sq_state_r != SQ_IDLE);
  assign o_busy           = (sq_state_r != SQ_IDLE) || srv_busy;
  assign o_restore        = rs_mode;
  // The block is held through the done cycle and the advance cycle after
  // it. A write or hint taken there would carry the epoch of an interval
  // that was just truncated, and its record would land in an older segment.
  assign o_block          = ((sq_state_r != SQ_IDLE) && (sq_state_r != SQ_QUIESCE)) ||
      rb_done_r || adv_hold_r;
  assign o_claim_hold     = (sq_state_r == SQ_DRAIN);
  assign o_rb_done        = rb_done_r;
  assign o_rb_cross       = cross_r;
  assign o_rb_folded      = folded_r;
  assign o_truncate_valid = truncate_r;
  assign o_truncate_depth = run_depth_r;
  assign o_filter_clear   = filter_clear_r;
  assign o_cnt_rollback   = cnt_rollback_r;
  assign o_irq_event      = irq_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FJ_ASSERT
  a_one_replay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(rp_start && rp_busy))
  else $error("fj_recov: replay started while one runs");

  a_replay_in_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !rp_busy || (sq_state_r == SQ_RUN) || (sq_state_r == SQ_STOP))
  else $error("fj_recov: replay outside the run states");

  a_writes_blocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(o_dram_aw_valid || o_dram_w_valid) || (o_block && (rp_write_r || (sq_state_r == SQ_RESTORE))))
  else $error("fj_recov: DRAM write outside a replay");

  a_depth_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (sq_state_r != SQ_LAUNCH) || ((run_depth_r != '0) && (run_depth_r <= DEPTH_W'(RETAINED))))
  else $error("fj_recov: replay depth out of range");

  a_done_in_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !rp_done || (sq_state_r == SQ_RUN) || (sq_state_r == SQ_STOP))
  else $error("fj_recov: replay finished with no replay waited for");

  a_restore_not_left :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (sq_state_r == SQ_IDLE) |-> !rs_pend_r)
  else $error("fj_recov: restore request left behind by the sequencer");

  a_deeper_not_left :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((sq_state_r == SQ_RELEASE) && !rel_rs_r) |-> !deeper_pend_r)
  else $error("fj_recov: deeper request left behind by the sequencer");

  a_rb_done_when_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (sq_state_r == SQ_RELEASE) |=> (o_rb_done && o_block))
  else $error("fj_recov: release without done");
`endif

endmodule
