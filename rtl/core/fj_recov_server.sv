// =============================================================================
// fj_recov_server.sv : error intake and policy server
// =============================================================================

module fj_recov_server
  import fj_cpr_pkg::*;
  import fj_recov_pkg::*;
#(
    parameter bit REDO_EN = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Requests
    input logic    [  ERR_LINES-1:0] i_err_valid,
    input logic    [2*ERR_LINES-1:0] i_err_class,
    input logic    [  ERR_LINES-1:0] i_err_mask,
    input policy_t [ERR_CLASSES-1:0] i_policy,
    input logic                      i_sw_rollback,
    input logic    [    DEPTH_W-1:0] i_sw_depth,
    input logic                      i_sw_restore,
    input logic    [    DEPTH_W-1:0] i_sw_position,
    input logic                      i_enable,
    input logic    [   RETAINED-1:0] i_depth_ok,

    // Sequencer state
    input logic               i_sq_idle,
    input logic               i_sq_accepting,
    input logic [DEPTH_W-1:0] i_deepest,
    input logic               i_rs_mode,
    input logic               i_rs_pend,
    input logic [DEPTH_W-1:0] i_rs_pend_pos,
    input logic               i_rs_accepting,
    input logic [DEPTH_W-1:0] i_rs_pos,
    input logic               i_rs_requeue,

    // Actions
    output logic               o_start,
    output logic               o_deeper,
    output logic               o_start_rs,
    output logic               o_rs_deeper,
    output logic               o_rs_raise,
    output logic               o_rs_switch,
    output logic [DEPTH_W-1:0] o_req_depth,

    // Freeze, raised while the sequencer is idle
    input  logic i_unfreeze,
    output logic o_freeze,
    output logic o_frz_req,
    input  logic i_frz_grant,

    // Events, interrupts and counters
    output logic o_ev_req,
    output ev_t  o_ev,
    input  logic i_ev_grant,
    output logic o_irq_err_event,
    output logic o_irq_refused,
    output logic o_cnt_err_event,

    // Rollback or restore request held for the sequencer
    output logic o_busy
);

  localparam int unsigned LINE_IDX_W = $clog2(ERR_LINES);

  typedef enum logic [1:0] {
    SV_IDLE,
    SV_LOG,
    SV_ACT,
    SV_EMIT
  } sv_state_e;

  // ---------------------------------------------------------------------------
  // Error intake
  // ---------------------------------------------------------------------------
  logic                        in_valid;
  logic                        in_take;
  logic       [LINE_IDX_W-1:0] in_line;
  err_class_e                  in_class;

  fj_recov_intake u_intake (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_err_valid(i_err_valid),
      .i_err_class(i_err_class),
      .i_err_mask (i_err_mask),
      .o_valid    (in_valid),
      .i_take     (in_take),
      .o_line     (in_line),
      .o_class    (in_class)
  );

  // ---------------------------------------------------------------------------
  // Policy server
  // ---------------------------------------------------------------------------
  sv_state_e                   sv_state_r;
  logic       [LINE_IDX_W-1:0] sv_line_r;
  err_class_e                  sv_class_r;
  policy_t                     sv_policy_r;
  ev_t                         sv_ev_r;
  logic                        sw_pend_r;
  logic       [   DEPTH_W-1:0] sw_depth_r;
  logic                        sw_rs_pend_r;
  logic       [   DEPTH_W-1:0] sw_position_r;
  logic                        wait_valid_r;
  policy_t                     wait_policy_r;
  logic                        wait_serve;
  logic                        wait_put;
  logic       [   DEPTH_W-1:0] req_depth;

  logic                        req_valid;

  assign req_depth = sv_policy_r.depth;
  assign req_valid  = (req_depth != '0) && (req_depth <= DEPTH_W'(RETAINED)) &&
      i_depth_ok[SEG_IDX_W'(req_depth-1'b1)];
  assign wait_serve = wait_valid_r && i_sq_idle;
  assign in_take = (sv_state_r == SV_IDLE) && !wait_serve && !sw_pend_r && !sw_rs_pend_r &&
      in_valid;

  always_comb begin
    o_start  = 1'b0;
    o_deeper = 1'b0;
    o_ev_req = 1'b0;
    o_ev     = sv_ev_r;
    if (sv_state_r == SV_LOG) begin
      o_ev_req = 1'b1;
      o_ev = make_ev(EV_ERR_INTAKE, {4'b0, sv_policy_r.depth, 5'b0, sv_policy_r.action});
      o_ev.source = 4'(sv_line_r);
      o_ev.err_class = sv_class_r;
    end
    if (sv_state_r == SV_EMIT) o_ev_req = 1'b1;
    if ((sv_state_r == SV_ACT) && (sv_policy_r.action == ACT_UNDO) && req_valid && !i_rs_mode) begin
      o_start  = i_sq_idle;
      o_deeper = i_sq_accepting && (req_depth > i_deepest);
    end
  end

  // A larger position restarts a running restore, and a restore request
  // replaces an undo rollback. Anything else waits for the sequencer.
  logic redo_act;

  assign redo_act    = (sv_state_r == SV_ACT) && (sv_policy_r.action == ACT_REDO) && REDO_EN &&
      i_enable;
  assign o_start_rs = redo_act && i_sq_idle;
  assign o_rs_deeper = redo_act && i_rs_accepting && (req_depth > i_rs_pos);
  assign o_rs_raise = redo_act && i_rs_pend && (req_depth > i_rs_pend_pos);
  assign o_rs_switch = redo_act && !i_rs_mode && i_sq_accepting;
  assign wait_put    = (sv_state_r == SV_ACT) && REDO_EN &&
      (((sv_policy_r.action == ACT_UNDO) && i_rs_mode) ||
       (redo_act && !o_start_rs && !o_rs_deeper && !o_rs_raise && !o_rs_switch));

  function automatic logic stronger(policy_t a, policy_t b);
    if ((a.action == ACT_REDO) != (b.action == ACT_REDO)) return a.action == ACT_REDO;
    return a.depth > b.depth;
  endfunction

  // A larger position that the restore took too late to restart comes back
  // to wait with the others
  policy_t requeue_policy;
  policy_t put_policy;
  logic    put_valid;

  always_comb begin
    requeue_policy.action = ACT_REDO;
    requeue_policy.depth  = i_rs_pos;
    put_valid  = wait_put;
    put_policy = sv_policy_r;
    if (i_rs_requeue && (!wait_put || stronger(requeue_policy, sv_policy_r))) begin
      put_valid  = 1'b1;
      put_policy = requeue_policy;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sv_state_r    <= SV_IDLE;
      sv_line_r     <= '0;
      sv_class_r    <= CLASS_LOCKSTEP;
      sv_policy_r   <= '0;
      sv_ev_r       <= '0;
      sw_pend_r     <= 1'b0;
      sw_depth_r    <= '0;
      sw_rs_pend_r  <= 1'b0;
      sw_position_r <= '0;
      wait_valid_r  <= 1'b0;
      wait_policy_r <= '0;
    end else begin
      if (i_sw_rollback) begin
        sw_pend_r  <= 1'b1;
        sw_depth_r <= i_sw_depth;
      end
      if (i_sw_restore) begin
        sw_rs_pend_r  <= 1'b1;
        sw_position_r <= i_sw_position;
      end

      // One waiting request, the stronger one is kept
      if (put_valid && (!wait_valid_r || stronger(put_policy, wait_policy_r))) begin
        wait_valid_r  <= 1'b1;
        wait_policy_r <= put_policy;
      end

      unique case (sv_state_r)
        SV_IDLE: begin
          // An UNDO request waits only for a restore, and the restore has
          // emptied the ring, so it is refused without a look at the ring
          // that the release has begun again
          if (wait_serve && (wait_policy_r.action == ACT_UNDO)) begin
            wait_valid_r <= 1'b0;
            sv_policy_r  <= wait_policy_r;
            sv_ev_r      <= make_ev(EV_ROLLBACK_REFUSED, REFUSE_DEPTH);
            sv_state_r   <= SV_EMIT;
          end else if (wait_serve) begin
            wait_valid_r <= 1'b0;
            sv_policy_r  <= wait_policy_r;
            sv_state_r   <= SV_ACT;
          end else if (sw_pend_r) begin
            if (!i_sw_rollback) sw_pend_r <= 1'b0;
            sv_policy_r.action <= ACT_UNDO;
            sv_policy_r.depth  <= sw_depth_r;
            sv_state_r         <= SV_ACT;
          end else if (sw_rs_pend_r) begin
            if (!i_sw_restore) sw_rs_pend_r <= 1'b0;
            sv_policy_r.action <= ACT_REDO;
            sv_policy_r.depth  <= sw_position_r;
            sv_state_r         <= SV_ACT;
          end else if (in_valid) begin
            sv_line_r   <= in_line;
            sv_class_r  <= in_class;
            sv_policy_r <= i_policy[in_class];
            sv_state_r  <= SV_LOG;
          end
        end

        SV_LOG: begin
          if (i_ev_grant) sv_state_r <= SV_ACT;
        end

        SV_ACT: begin
          sv_state_r <= SV_IDLE;
          unique case (sv_policy_r.action)
            ACT_UNDO: begin
              if (i_rs_mode) begin
                sv_state_r <= SV_IDLE;
              end else if (!req_valid) begin
                if (i_sq_idle || i_sq_accepting) begin
                  sv_ev_r    <= make_ev(EV_ROLLBACK_REFUSED, REFUSE_DEPTH);
                  sv_state_r <= SV_EMIT;
                end else begin
                  sv_state_r <= SV_ACT;
                end
              end else if (!(i_sq_idle || i_sq_accepting)) begin
                // The sequencer is ending a rollback; judge again when it is idle
                sv_state_r <= SV_ACT;
              end
            end
            ACT_REDO: begin
              if (!REDO_EN || !i_enable) begin
                sv_ev_r <= make_ev(EV_ROLLBACK_REFUSED, REDO_EN ? REFUSE_DEPTH : REFUSE_NOT_BUILT);
                sv_state_r <= SV_EMIT;
              end
            end
            default: ;
          endcase
        end

        SV_EMIT: begin
          if (i_ev_grant) sv_state_r <= SV_IDLE;
        end

        default: sv_state_r <= SV_IDLE;
      endcase
    end
  end

  assign o_req_depth = req_depth;
  assign o_irq_err_event = i_ev_grant && (sv_state_r == SV_LOG) &&
      ((sv_policy_r.action == ACT_IRQ) || (sv_policy_r.action == ACT_UNDO));
  assign o_irq_refused = i_ev_grant && (sv_state_r == SV_EMIT);
  assign o_cnt_err_event = i_ev_grant && (sv_state_r == SV_LOG);

  assign o_busy = sw_pend_r || sw_rs_pend_r || wait_valid_r ||
      (((sv_state_r == SV_LOG) || (sv_state_r == SV_ACT)) &&
       ((sv_policy_r.action == ACT_UNDO) || ((sv_policy_r.action == ACT_REDO) && REDO_EN && i_enable)));

  // ---------------------------------------------------------------------------
  // Freeze
  // ---------------------------------------------------------------------------
  logic freeze_r;
  logic freeze_pend_r;
  logic freeze_set;

  assign freeze_set = (sv_state_r == SV_ACT) && (sv_policy_r.action == ACT_FREEZE);
  assign o_frz_req  = freeze_pend_r && !freeze_r && i_sq_idle && !i_unfreeze;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      freeze_r      <= 1'b0;
      freeze_pend_r <= 1'b0;
    end else begin
      if (i_unfreeze) begin
        freeze_r      <= 1'b0;
        freeze_pend_r <= 1'b0;
      end else if (i_frz_grant) begin
        freeze_r      <= 1'b1;
        freeze_pend_r <= 1'b0;
      end else if (freeze_pend_r && freeze_r) begin
        freeze_pend_r <= 1'b0;
      end
      if (freeze_set) freeze_pend_r <= 1'b1;
    end
  end

  assign o_freeze = freeze_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FJ_ASSERT
  a_server_one_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(in_take && (sw_pend_r || sw_rs_pend_r)))
  else $error("fj_recov_server: two requests served at once");

  a_wait_only_redo :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(put_valid && !REDO_EN))
  else $error("fj_recov_server: request parked in the undo-only build");
`endif

endmodule
