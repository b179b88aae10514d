// =============================================================================
// fj_sched.sv : interval scheduler and quiesce handshake
// =============================================================================

module fj_sched
  import fj_cpr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input cfg_t i_cfg,
    input logic i_enable,
    input logic i_start,
    input logic i_start_done,

    output epoch_t o_epoch,
    output logic   o_advance,

    // Quiesce handshake
    output logic   o_quiesce_req,
    output qmode_e o_quiesce_mode,
    input  logic   i_quiesce_ack,

    // Requests
    input  logic i_sw_ckpt,
    input  logic i_force_ckpt,
    input  logic i_rb_req,
    output logic o_rb_quiesced,
    input  logic i_rb_done,
    input  logic i_freeze,
    input  logic i_mark_pend,

    // Redo boundary
    input  logic i_slot_ready,
    input  logic i_redo_hold,
    input  logic i_hold_commit,
    input  logic i_force_redo,
    input  logic i_force_lost,
    input  logic i_restart,
    input  gen_t i_restart_gen,
    output logic o_redo_boundary,
    output logic o_boundary_wait,
    output logic o_mid,
    output logic o_overrun,

    output logic o_timeout,
    output logic o_quiescing
);

  localparam stamp_t LAST_STAMP = stamp_t'(MAX_REDO_RATIO);

  typedef enum logic [2:0] {
    S_IDLE    = 3'd0,
    S_CK_WAIT = 3'd1,
    S_RB_WAIT = 3'd2,
    S_RB_HELD = 3'd3,
    S_FZ_WAIT = 3'd4,
    S_FZ_HELD = 3'd5,
    S_ADVANCE = 3'd6,
    S_DROP    = 3'd7
  } state_e;

  state_e        state_r;
  state_e        state_nxt;
  qmode_e        mode_r;
  qmode_e        mode_nxt;
  epoch_t        epoch_r;
  epoch_t        epoch_nxt;
  logic          advance_r;
  logic          boundary_r;
  logic          boundary_nxt;
  logic          rb_quiesced_r;
  logic          started_r;
  logic          pend_r;
  logic          force_redo_r;
  logic          lost_r;
  logic          restart_r;
  logic          boundary_wait_r;
  gen_t          restart_gen_r;
  gen_t          restart_base;
  logic          mid_r;
  logic          overrun_r;
  logic          overrun_sent_r;
  logic   [31:0] period_count_r;
  logic   [31:0] wait_count_r;
  logic          timeout_fired_r;
  logic          timeout_r;

  // ---------------------------------------------------------------------------
  // Interval conditions
  // ---------------------------------------------------------------------------
  logic          running;
  logic          period_due;
  logic          boundary_due;
  logic          boundary_ok;
  logic          stamp_full;
  logic          ckpt_want;
  logic          ckpt_allowed;
  logic          do_ckpt_adv;
  logic          do_rb_adv;

  assign running = i_enable && started_r;
  assign period_due = ({1'b0, period_count_r} + 33'd1) >= {1'b0, i_cfg.undo_period};
  assign boundary_due = (({1'b0, epoch_r.stamp} + 8'd1) >= {1'b0, i_cfg.redo_ratio}) ||
      force_redo_r || lost_r;
  assign boundary_ok = i_slot_ready && !i_redo_hold && !i_hold_commit;
  assign stamp_full = (epoch_r.stamp == LAST_STAMP);
  assign ckpt_want = running && (period_due || pend_r || lost_r);

  // At the last stamp the interval is lengthened until a new generation can
  // start, because the stamp must never wrap within a generation. The
  // checkpoint forced by a lost trie or a redo abort waits the same way,
  // because that advance must also be the boundary that ends the generation.
  assign ckpt_allowed = (!stamp_full && !lost_r && !force_redo_r) || boundary_ok;

  // ---------------------------------------------------------------------------
  // Handshake
  // ---------------------------------------------------------------------------
  always_comb begin
    state_nxt   = state_r;
    mode_nxt    = mode_r;
    do_ckpt_adv = 1'b0;
    do_rb_adv   = 1'b0;

    case (state_r)
      // No new quiesce starts while the interceptor still holds the mark of
      // the previous advance, because a second advance would change the
      // epoch under that mark and the filter would never see the first one.
      S_IDLE: begin
        if (i_mark_pend) begin
          state_nxt = S_IDLE;
        end else if (i_rb_req) begin
          state_nxt = S_RB_WAIT;
          mode_nxt  = QMODE_ROLLBACK;
        end else if (i_freeze) begin
          state_nxt = S_FZ_WAIT;
          mode_nxt  = QMODE_CHECKPOINT;
        end else if (ckpt_want && ckpt_allowed) begin
          state_nxt = S_CK_WAIT;
          mode_nxt  = QMODE_CHECKPOINT;
        end
      end

      S_CK_WAIT: begin
        if (i_quiesce_ack) begin
          if (i_freeze) begin
            state_nxt = S_FZ_HELD;
          end else if (ckpt_allowed) begin
            state_nxt   = S_ADVANCE;
            do_ckpt_adv = 1'b1;
          end else if (i_rb_req) begin
            state_nxt = S_DROP;
          end
        end else if (i_rb_req) begin
          state_nxt = S_RB_WAIT;
          mode_nxt  = QMODE_ROLLBACK;
        end else if (i_freeze) begin
          state_nxt = S_FZ_WAIT;
        end
      end

      S_FZ_WAIT: begin
        if (i_quiesce_ack && i_freeze) state_nxt = S_FZ_HELD;
        else if (i_quiesce_ack) state_nxt = S_DROP;
      end

      S_FZ_HELD: begin
        if (!i_freeze) state_nxt = S_DROP;
      end

      S_RB_WAIT: begin
        if (i_quiesce_ack) state_nxt = S_RB_HELD;
      end

      S_RB_HELD: begin
        if (i_rb_done) begin
          state_nxt = S_ADVANCE;
          do_rb_adv = 1'b1;
        end else if (!i_rb_req) begin
          state_nxt = S_DROP;
        end
      end

      S_ADVANCE: begin
        state_nxt = S_DROP;
      end

      S_DROP: begin
        if (!i_quiesce_ack) state_nxt = S_IDLE;
      end

      default: begin
        state_nxt = S_IDLE;
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Epoch
  // ---------------------------------------------------------------------------
  // The generation after a restore passes the restored point, which can lie
  // above GEN after a power loss
  assign restart_base = (restart_gen_r > epoch_r.gen) ? restart_gen_r : epoch_r.gen;

  always_comb begin
    epoch_nxt    = epoch_r;
    boundary_nxt = 1'b0;
    if (i_start) begin
      epoch_nxt.gin   = epoch_r.gin + 1'b1;
      epoch_nxt.stamp = '0;
      epoch_nxt.gen   = epoch_r.gen + 1'b1;
    end else if (do_ckpt_adv || do_rb_adv) begin
      epoch_nxt.gin = epoch_r.gin + 1'b1;
      boundary_nxt  = !restart_r && ((boundary_due && boundary_ok) || (do_rb_adv && stamp_full));
      if (restart_r) begin
        epoch_nxt.stamp = '0;
        epoch_nxt.gen   = restart_base + 1'b1;
      end else if (boundary_nxt) begin
        epoch_nxt.stamp = '0;
        epoch_nxt.gen   = epoch_r.gen + 1'b1;
      end else begin
        epoch_nxt.stamp = epoch_r.stamp + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  logic req_rise;
  logic waiting;
  logic restart_adv;

  assign restart_adv = restart_r && (do_ckpt_adv || do_rb_adv);
  assign req_rise = (state_r == S_IDLE) && (state_nxt != S_IDLE);
  assign waiting  = (state_r == S_CK_WAIT || state_r == S_RB_WAIT || state_r == S_FZ_WAIT) &&
      !i_quiesce_ack;

  // The status flag is registered, so the acknowledge of the top reaches it
  // one cycle late and no path runs through the unit.
  logic quiescing_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r         <= S_IDLE;
      mode_r          <= QMODE_CHECKPOINT;
      epoch_r         <= '0;
      advance_r       <= 1'b0;
      boundary_r      <= 1'b0;
      force_redo_r    <= 1'b0;
      lost_r          <= 1'b0;
      restart_r       <= 1'b0;
      boundary_wait_r <= 1'b0;
      restart_gen_r   <= '0;
      mid_r           <= 1'b0;
      overrun_r       <= 1'b0;
      overrun_sent_r  <= 1'b0;
      rb_quiesced_r   <= 1'b0;
      started_r       <= 1'b0;
      pend_r          <= 1'b0;
      period_count_r  <= '0;
      wait_count_r    <= '0;
      timeout_fired_r <= 1'b0;
      timeout_r       <= 1'b0;
      quiescing_r     <= 1'b0;
    end else begin
      state_r <= state_nxt;
      quiescing_r <= (state_nxt != S_IDLE && state_nxt != S_DROP) || i_quiesce_ack;
      mode_r <= mode_nxt;
      epoch_r <= epoch_nxt;
      advance_r <= do_ckpt_adv || do_rb_adv;
      boundary_r <= boundary_nxt;
      rb_quiesced_r <= (state_nxt == S_RB_HELD);
      mid_r <= (do_ckpt_adv || do_rb_adv) && (epoch_nxt.stamp == stamp_t'(i_cfg.redo_ratio >> 1));

      // Forced redo boundaries
      if (i_start || boundary_nxt || restart_adv) begin
        force_redo_r <= 1'b0;
        lost_r       <= 1'b0;
      end else begin
        if (i_force_redo) force_redo_r <= 1'b1;
        if (i_force_lost) lost_r <= 1'b1;
      end

      // Boundary waiting, from the first advance that postpones it, or the
      // first advance held back for it, until it is taken
      if (i_start || boundary_nxt || restart_adv || !running) begin
        boundary_wait_r <= 1'b0;
      end else if (((do_ckpt_adv || do_rb_adv) && boundary_due && !boundary_ok) ||
                   (ckpt_want && !ckpt_allowed)) begin
        boundary_wait_r <= 1'b1;
      end

      // A restore starts the units again, so its release advance opens the
      // new generation without a boundary for the committer.
      if (i_start) restart_r <= 1'b0;
      else if (i_restart) restart_r <= 1'b1;
      else if (restart_adv) restart_r <= 1'b0;

      if (i_restart) restart_gen_r <= i_restart_gen;

      // Overrun: an advance is wanted at the last stamp with the previous
      // checkpoint still open
      overrun_r <= 1'b0;
      if (i_start || boundary_nxt || restart_adv) begin
        overrun_sent_r <= 1'b0;
      end else if (ckpt_want && stamp_full && i_hold_commit && !overrun_sent_r) begin
        overrun_r      <= 1'b1;
        overrun_sent_r <= 1'b1;
      end

      // Start and pending requests
      if (i_start) started_r <= 1'b0;
      else if (i_start_done) started_r <= 1'b1;

      if (i_start) pend_r <= 1'b0;
      else if (i_sw_ckpt || i_force_ckpt) pend_r <= 1'b1;
      else if (do_ckpt_adv || do_rb_adv) pend_r <= 1'b0;

      // Period counter
      if (i_start || do_ckpt_adv || do_rb_adv) period_count_r <= '0;
      else if (running && period_count_r != '1) period_count_r <= period_count_r + 1'b1;

      // Acknowledge timeout
      timeout_r <= 1'b0;
      if (req_rise) begin
        wait_count_r    <= '0;
        timeout_fired_r <= 1'b0;
      end else if (waiting) begin
        if (wait_count_r != '1) wait_count_r <= wait_count_r + 1'b1;
        if (!timeout_fired_r && i_cfg.quiesce_timeout != '0 &&
            wait_count_r + 1'b1 == i_cfg.quiesce_timeout) begin
          timeout_r       <= 1'b1;
          timeout_fired_r <= 1'b1;
        end
      end
    end
  end

  assign o_epoch         = epoch_r;
  assign o_advance       = advance_r;
  assign o_redo_boundary = boundary_r;
  assign o_boundary_wait = boundary_wait_r;
  assign o_mid           = mid_r;
  assign o_overrun       = overrun_r;
  assign o_quiesce_req   = (state_r != S_IDLE) && (state_r != S_DROP);
  assign o_quiesce_mode  = mode_r;
  assign o_rb_quiesced   = rb_quiesced_r;
  assign o_timeout       = timeout_r;
  assign o_quiescing     = quiescing_r;

  // Configuration fields used by other units
  logic unused_cfg;

  assign unused_cfg = ^i_cfg;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FJ_ASSERT
  logic advanced_r;
  logic reset_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) advanced_r <= 1'b0;
    else if (!o_quiesce_req) advanced_r <= 1'b0;
    else if (o_advance) advanced_r <= 1'b1;
  end

  // Checks that look back one cycle skip the first cycle after reset, whose
  // past values come from before a reset that lasted one cycle
  always_ff @(posedge i_clk) reset_seen_r <= !i_rst_n;

  a_req_rise :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      o_quiesce_req
  ) |-> !$past(
      i_quiesce_ack
  ))
  else $error("fj_sched: request raised before the acknowledge fell");

  a_req_fall :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || reset_seen_r) $fell(
      o_quiesce_req
  ) |-> $past(
      i_quiesce_ack
  ))
  else $error("fj_sched: request dropped before the acknowledge");

  a_advance_acked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_advance |-> (o_quiesce_req && $past(
      i_quiesce_ack
  )))
  else $error("fj_sched: advance outside an acknowledged quiesce");

  a_one_advance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_advance && advanced_r))
  else $error("fj_sched: second advance in one quiesce");

  a_stamp_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_advance && $past(
      o_epoch.stamp
  ) == LAST_STAMP) |-> (o_epoch.stamp == '0))
  else $error("fj_sched: stamp advanced past the last value");

  a_boundary_with_advance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_redo_boundary |-> o_advance)
  else $error("fj_sched: redo boundary without an advance");

  a_restart_generation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_advance && $past(
      restart_r
  )) |-> ((o_epoch.stamp == '0) && !o_redo_boundary))
  else $error("fj_sched: release of a restore without a new generation");

  a_mode_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || reset_seen_r) $past(
      i_quiesce_ack
  ) |-> $stable(
      o_quiesce_mode
  ))
  else $error("fj_sched: mode changed while acknowledged");

  a_no_advance_on_mark :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_advance && i_mark_pend))
  else $error("fj_sched: advance while the previous mark is pending");

  a_epoch_change :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || reset_seen_r) (o_epoch != $past(
      o_epoch
  )) |-> (o_advance || $past(
      i_start
  )))
  else $error("fj_sched: epoch changed without an advance or start");
`endif

endmodule
