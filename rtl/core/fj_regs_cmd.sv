// =============================================================================
// fj_regs_cmd.sv : enable state, commands and rejected writes
// =============================================================================

module fj_regs_cmd
  import fj_cpr_pkg::*;
  import fj_regs_pkg::*;
#(
    parameter bit REDO_EN = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Register writes
    input logic        i_write,
    input logic        i_rw_star,
    input logic        i_ctrl_sel,
    input logic        i_cmd_sel,
    input logic        i_prog_err_sel,
    // verilator lint_off UNUSEDSIGNAL
    // Only the CTRL and CMD fields are decoded here
    input logic [ 3:0] i_strb,
    input logic [31:0] i_wdata,
    // verilator lint_on UNUSEDSIGNAL
    input logic [ 6:0] i_redo_ratio,

    // Engine state
    input logic i_recov_busy,
    input logic i_frozen,
    input logic i_redo_busy,
    input logic i_start_done,
    input logic i_start_fail,

    // Programming checks
    output logic        o_check_start,
    input  logic        i_check_done,
    input  perr_e       i_check_code,
    output logic        o_check_fail,
    output perr_e       o_apb_perr,
    output logic        o_apb_perr_valid,
    output logic  [7:0] o_prog_err,

    // Enable state
    output logic o_locked,
    output logic o_starting,
    output logic o_start_wait,
    output logic o_enable,

    // Command pulses
    output logic       o_start,
    output logic       o_sw_ckpt,
    output logic       o_sw_rollback,
    output logic [3:0] o_sw_depth,
    output logic       o_sw_restore,
    output logic [3:0] o_sw_position,
    output logic       o_start_restore,
    output logic       o_unfreeze
);

  typedef enum logic [1:0] {
    EN_OFF,
    EN_CHECK,
    EN_STARTING,
    EN_ON
  } en_state_e;

  en_state_e       en_state_r;
  logic            locked;
  logic            check_start;
  logic            check_start_r;
  logic      [7:0] prog_err_r;

  // ===========================================================================
  // Commands and rejected writes
  // ===========================================================================
  logic            ctrl_on;
  logic            ctrl_off;
  logic            cmd_write;
  logic      [3:0] cmd_bits;
  logic      [3:0] cmd_depth;
  perr_e           apb_perr;
  logic            apb_perr_valid;
  logic            do_ckpt;
  logic            do_rollback;
  logic            do_unfreeze;
  logic            do_restore;
  logic            restore_check;
  logic            check_fail;
  logic            check_pass;
  logic            starting;
  logic            busy;
  logic            rollback_r;
  logic            restore_r;

  assign ctrl_on    = i_ctrl_sel && i_strb[0] && i_wdata[CTRL_ENABLE];
  assign ctrl_off   = i_ctrl_sel && i_strb[0] && !i_wdata[CTRL_ENABLE];
  assign cmd_write  = i_cmd_sel;
  assign cmd_bits   = i_wdata[3:0];
  assign cmd_depth  = i_wdata[CMD_DEPTH_LSB+:4];
  assign starting   = (en_state_r == EN_CHECK) || (en_state_r == EN_STARTING);

  // A rollback or restore counts from the cycle after its command, while the
  // request is still on its way to the sequencer
  assign busy       = i_recov_busy || rollback_r || restore_r;
  assign check_start = (ctrl_on || restore_check) && (en_state_r == EN_OFF) && !i_redo_busy;
  assign check_pass = i_check_done && (en_state_r == EN_CHECK) && (i_check_code == PERR_NONE);
  assign check_fail = i_check_done && (en_state_r == EN_CHECK) && (i_check_code != PERR_NONE);

  always_comb begin
    apb_perr      = PERR_NONE;
    do_ckpt       = 1'b0;
    do_rollback   = 1'b0;
    do_unfreeze   = 1'b0;
    do_restore    = 1'b0;
    restore_check = 1'b0;
    if (i_write && i_rw_star && locked) begin
      apb_perr = PERR_CHANGE_ENABLED;
    end else if (ctrl_off && locked && (busy || starting)) begin
      apb_perr = PERR_BUSY;
    end else if (ctrl_on && (en_state_r == EN_OFF) && i_redo_busy) begin
      apb_perr = PERR_BUSY;
    end else if (cmd_write && ($countones(cmd_bits) > 1)) begin
      apb_perr = PERR_BUSY;
    end else if (cmd_write && (cmd_bits[CMD_CHECKPOINT] || cmd_bits[CMD_ROLLBACK])) begin
      if (starting) apb_perr = PERR_BUSY;
      else if (en_state_r == EN_OFF) apb_perr = PERR_NOT_ENABLED;
      else if (busy) apb_perr = PERR_BUSY;
      else if (cmd_bits[CMD_CHECKPOINT]) do_ckpt = 1'b1;
      else if ((cmd_depth == '0) || (cmd_depth > 4'(RETAINED)) ||
               ({3'b0, cmd_depth} > i_redo_ratio))
        apb_perr = PERR_DEPTH_RANGE;
      else do_rollback = 1'b1;
    end else if (cmd_write && cmd_bits[CMD_RESTORE]) begin
      // Written while disabled, the checks and a start without the MRAM
      // format run first
      if (!REDO_EN) apb_perr = PERR_NOT_BUILT;
      else if (starting) apb_perr = PERR_BUSY;
      else if ((en_state_r == EN_OFF) && i_redo_busy) apb_perr = PERR_BUSY;
      else if (en_state_r == EN_OFF) restore_check = 1'b1;
      else if (busy) apb_perr = PERR_BUSY;
      else do_restore = 1'b1;
    end else if (cmd_write && cmd_bits[CMD_UNFREEZE]) begin
      // A rollback taken while frozen waits for this command, so it is never
      // refused then
      if (busy && !i_frozen) apb_perr = PERR_BUSY;
      else do_unfreeze = 1'b1;
    end
    apb_perr_valid = (apb_perr != PERR_NONE);
  end

  // ===========================================================================
  // Enable state and pulses
  // ===========================================================================
  logic start_r;
  logic ckpt_r;
  logic [3:0] depth_r;
  logic unfreeze_r;
  logic [3:0] position_r;
  logic restore_start_r;

  // A restore written while disabled follows the start it has asked for
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      en_state_r      <= EN_OFF;
      start_r         <= 1'b0;
      ckpt_r          <= 1'b0;
      rollback_r      <= 1'b0;
      depth_r         <= '0;
      unfreeze_r      <= 1'b0;
      restore_r       <= 1'b0;
      position_r      <= '0;
      restore_start_r <= 1'b0;
      check_start_r   <= 1'b0;
    end else begin
      check_start_r <= check_start;
      start_r <= check_pass;
      ckpt_r <= do_ckpt;
      rollback_r <= do_rollback;
      unfreeze_r <= do_unfreeze;
      restore_r <= do_restore || ((en_state_r == EN_STARTING) && restore_start_r && i_start_done);
      if (do_rollback) depth_r <= cmd_depth;
      if (do_restore || restore_check) position_r <= i_wdata[CMD_POS_LSB+:4];
      if (restore_check) restore_start_r <= 1'b1;
      else if ((en_state_r == EN_OFF) || (en_state_r == EN_ON)) restore_start_r <= 1'b0;

      unique case (en_state_r)
        EN_OFF:  if (check_start) en_state_r <= EN_CHECK;
        EN_CHECK: begin
          if (check_pass) en_state_r <= EN_STARTING;
          else if (check_fail) en_state_r <= EN_OFF;
        end
        EN_STARTING: begin
          if (i_start_fail) en_state_r <= EN_OFF;
          else if (i_start_done) en_state_r <= EN_ON;
        end
        EN_ON:   ;
        default: en_state_r <= EN_OFF;
      endcase
      // Logging stops in the cycle of the i_write
      if (ctrl_off && !(locked && (busy || starting))) en_state_r <= EN_OFF;
    end
  end

  assign o_enable        = (en_state_r == EN_ON);
  assign o_start         = start_r;
  assign o_sw_ckpt       = ckpt_r;
  assign o_sw_rollback   = rollback_r;
  assign o_sw_depth      = depth_r;
  assign o_unfreeze      = unfreeze_r;
  assign o_sw_restore    = restore_r;
  assign o_sw_position   = position_r;
  assign o_start_restore = restore_start_r;

  assign locked          = (en_state_r != EN_OFF);
  assign o_locked        = locked;
  assign o_starting      = starting;
  assign o_start_wait    = (en_state_r == EN_STARTING);
  assign o_check_start   = check_start_r;

  // ===========================================================================
  // Programming error
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prog_err_r <= '0;
    end else begin
      // A new rejection wins over the clearing write
      if (check_fail) prog_err_r <= i_check_code;
      else if (apb_perr_valid) prog_err_r <= apb_perr;
      else if (i_prog_err_sel) prog_err_r <= '0;
    end
  end

  assign o_check_fail     = check_fail;
  assign o_apb_perr       = apb_perr;
  assign o_apb_perr_valid = apb_perr_valid;
  assign o_prog_err       = prog_err_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifdef FJ_ASSERT
  a_enable_after_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_enable && (en_state_r != EN_ON)))
  else $error("fj_regs: enabled outside the on state");

  a_one_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {do_ckpt, do_rollback, do_unfreeze, do_restore, restore_check, apb_perr_valid}
  ))
  else $error("fj_regs: more than one command outcome");
`endif

endmodule
