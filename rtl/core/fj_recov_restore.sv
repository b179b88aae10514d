// =============================================================================
// fj_recov_restore.sv : restore control and DRAM write merge
// =============================================================================

module fj_recov_restore
  import fj_cpr_pkg::*;
  import fj_recov_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Sequencer
    input  logic               i_go,
    input  logic [DEPTH_W-1:0] i_position,
    input  logic               i_deeper,
    input  logic [DEPTH_W-1:0] i_deeper_position,
    output logic               o_accepting,
    output logic [DEPTH_W-1:0] o_position,
    output logic               o_requeue,
    output logic               o_end,
    output logic               o_ok,

    // Restore engine
    input  logic               i_mram_idle,
    output logic               o_rs_start,
    output logic [DEPTH_W-1:0] o_rs_position,
    output logic               o_rs_abandon,
    input  logic               i_rs_busy,
    input  logic               i_rs_done,
    input  logic               i_rs_ok,
    output logic               o_rs_clear,
    input  logic               i_rs_clear_done,

    // Replay and restore DRAM writes
    input  logic   i_rp_aw_valid,
    output logic   o_rp_aw_ready,
    input  mem_a_t i_rp_aw,
    input  logic   i_rp_w_valid,
    output logic   o_rp_w_ready,
    input  mem_w_t i_rp_w,
    output logic   o_rp_b_valid,
    input  logic   i_rs_aw_valid,
    output logic   o_rs_aw_ready,
    input  mem_a_t i_rs_aw,
    input  logic   i_rs_w_valid,
    output logic   o_rs_w_ready,
    input  mem_w_t i_rs_w,
    output logic   o_rs_b_valid,
    output logic   o_rs_line,

    // DRAM client
    output logic o_dram_aw_valid,
    input logic i_dram_aw_ready,
    output mem_a_t o_dram_aw,
    output logic o_dram_w_valid,
    input logic i_dram_w_ready,
    output mem_w_t o_dram_w,
    input logic i_dram_b_valid,
    input logic [1:0] i_dram_b_resp
);

  typedef enum logic [2:0] {
    R_IDLE,
    R_WAIT,
    R_RUN,
    R_ABANDON,
    R_CLEAR,
    R_END
  } rs_state_e;

  rs_state_e               state_r;
  logic      [DEPTH_W-1:0] pos_r;
  logic                    restart_r;
  logic                    ok_r;
  logic                    start_r;
  logic                    abandon_r;
  logic                    clear_r;
  logic                    requeue_r;
  logic                    rs_end;

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  // A restart waits until the abandoned run has drained, because the engine
  // takes a start only while idle. A done ends the restore even with a
  // restart pending, because the engine has then written its superblocks
  // and the committer takes them. The larger position goes back to the
  // server and is served after the release.
  assign rs_end = i_rs_done && ((state_r == R_RUN) || (state_r == R_ABANDON));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r   <= R_IDLE;
      pos_r     <= '0;
      restart_r <= 1'b0;
      ok_r      <= 1'b0;
      start_r   <= 1'b0;
      abandon_r <= 1'b0;
      clear_r   <= 1'b0;
      requeue_r <= 1'b0;
    end else begin
      start_r   <= 1'b0;
      abandon_r <= 1'b0;
      clear_r   <= 1'b0;
      requeue_r <= rs_end && restart_r;

      if (rs_end) begin
        ok_r    <= i_rs_ok;
        clear_r <= i_rs_ok;
      end

      unique case (state_r)
        R_IDLE: begin
          restart_r <= 1'b0;
          if (i_go) begin
            pos_r   <= i_position;
            state_r <= R_WAIT;
          end
        end

        // Every MRAM write of the redo path has completed
        R_WAIT: begin
          restart_r <= 1'b0;
          if (i_mram_idle && !i_rs_busy && !start_r) begin
            start_r <= 1'b1;
            state_r <= R_RUN;
          end
        end

        R_RUN: begin
          if (i_rs_done && i_rs_ok) begin
            state_r <= R_CLEAR;
          end else if (i_rs_done) begin
            state_r <= R_END;
          end else if (restart_r && !start_r) begin
            abandon_r <= 1'b1;
            state_r   <= R_ABANDON;
          end
        end

        // The engine can finish before the abandon reaches it
        R_ABANDON: begin
          if (i_rs_done && i_rs_ok) state_r <= R_CLEAR;
          else if (i_rs_done) state_r <= R_END;
          else if (!i_rs_busy && !abandon_r) state_r <= R_WAIT;
        end

        R_CLEAR: if (i_rs_clear_done) state_r <= R_END;

        R_END: state_r <= R_IDLE;

        default: state_r <= R_IDLE;
      endcase

      if (i_deeper && o_accepting) begin
        pos_r <= i_deeper_position;
        if (state_r != R_WAIT) restart_r <= 1'b1;
      end
    end
  end

  // A larger position is not taken with the done of a run, so the server
  // keeps it for the release
  assign o_accepting   = (state_r == R_WAIT) ||
      (((state_r == R_RUN) || (state_r == R_ABANDON)) && !i_rs_done);
  assign o_position    = pos_r;
  assign o_requeue     = requeue_r;
  assign o_end         = (state_r == R_END);
  assign o_ok          = ok_r;
  assign o_rs_start    = start_r;
  assign o_rs_position = pos_r;
  assign o_rs_abandon  = abandon_r;
  assign o_rs_clear    = clear_r;

  // ---------------------------------------------------------------------------
  // DRAM write merge
  // ---------------------------------------------------------------------------
  // The replay has drained before a restore starts, and the engine has
  // drained before the restore ends, so the owner never changes with a
  // burst or a response open
  logic sel;

  assign sel             = (state_r != R_IDLE);

  assign o_dram_aw_valid = sel ? i_rs_aw_valid : i_rp_aw_valid;
  assign o_dram_aw       = sel ? i_rs_aw : i_rp_aw;
  assign o_dram_w_valid  = sel ? i_rs_w_valid : i_rp_w_valid;
  assign o_dram_w        = sel ? i_rs_w : i_rp_w;
  assign o_rp_aw_ready   = !sel && i_dram_aw_ready;
  assign o_rp_w_ready    = !sel && i_dram_w_ready;
  assign o_rs_aw_ready   = sel && i_dram_aw_ready;
  assign o_rs_w_ready    = sel && i_dram_w_ready;
  assign o_rp_b_valid    = !sel && i_dram_b_valid;
  assign o_rs_b_valid    = sel && i_dram_b_valid;
  assign o_rs_line       = o_rs_b_valid && (i_dram_b_resp == AXI_OKAY);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FJ_ASSERT
  a_rs_writes_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !((i_rs_aw_valid || i_rs_w_valid) && !sel))
  else $error("fj_recov_restore: restore write outside a restore");

  a_rp_writes_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !((i_rp_aw_valid || i_rp_w_valid) && sel))
  else $error("fj_recov_restore: replay write during a restore");

  a_deeper_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_deeper && o_accepting && (state_r != R_WAIT)) |=> restart_r)
  else $error("fj_recov_restore: larger position taken and not restarted");

  a_done_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rs_done |=> ((state_r == R_CLEAR) || (state_r == R_END)))
  else $error("fj_recov_restore: engine done not taken as the end of the restore");

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_rs_start && i_rs_busy))
  else $error("fj_recov_restore: engine started while busy");
`endif

endmodule
