// =============================================================================
// fj_commit_step.sv : ring flush and superblock write step
// =============================================================================

module fj_commit_step
  import fj_cpr_pkg::*;
  import fj_commit_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic i_enable,
    input logic i_stop,
    input logic i_clear,

    // Controller
    input  logic    i_go,
    input  sb_use_e i_use,
    input  logic    i_halted,
    input  logic    i_ring_fail,
    input  logic    i_unstop,
    input  logic    i_resume,
    output logic    o_none,
    output logic    o_taken,
    output logic    o_mark_ok,
    output logic    o_img_load,
    output logic    o_sb_stop,

    // Free list
    input logic i_fl_ret_idle,

    // Superblock writer
    output logic o_sb_write,
    output logic o_sb_both,
    output logic o_sb_retry,
    input  logic i_sb_write_done,
    input  logic i_sb_good,
    input  logic i_sb_ready
);

  typedef enum logic [1:0] {
    P_IDLE,
    P_FLUSH_WAIT,
    P_SB,
    P_SB_WAIT
  } phase_e;

  phase_e       phase_r;
  logic   [1:0] settle_r;
  logic         stop_r;
  logic         skip_r;
  logic         run;
  logic         no_sb;
  logic         sb_go;

  assign run   = !i_stop;
  assign no_sb = (i_use == SB_NONE) || i_halted || i_ring_fail;
  assign sb_go = (phase_r == P_FLUSH_WAIT) && (settle_r == '0) && i_fl_ret_idle;

  // ---------------------------------------------------------------------------
  // Step sequence
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_enable || i_clear) begin
      phase_r  <= P_IDLE;
      settle_r <= '0;
      stop_r   <= 1'b0;
      skip_r   <= 1'b0;
    end else if (run) begin
      if (i_unstop) stop_r <= 1'b0;

      case (phase_r)
        // A partly filled tail ring line is written before every superblock
        P_IDLE: begin
          if (i_go) begin
            settle_r <= 2'd2;
            phase_r  <= P_FLUSH_WAIT;
          end
        end

        P_FLUSH_WAIT: begin
          if (settle_r != '0) begin
            settle_r <= settle_r - 1'b1;
          end else if (i_fl_ret_idle && no_sb) begin
            phase_r <= P_IDLE;
          end else if (i_fl_ret_idle && i_sb_ready) begin
            if (i_use == SB_COMMIT) stop_r <= 1'b0;

            // Stopped after three errors: the chain change takes effect unwritten
            if (stop_r && (i_use != SB_COMMIT)) begin
              skip_r  <= 1'b1;
              phase_r <= P_SB_WAIT;
            end else begin
              phase_r <= P_SB;
            end
          end
        end

        P_SB: begin
          phase_r <= P_SB_WAIT;
        end

        default: begin
          if (i_sb_write_done || skip_r) begin
            if (!skip_r && o_sb_retry && !i_sb_good) stop_r <= 1'b1;
            skip_r  <= 1'b0;
            phase_r <= P_IDLE;
          end
        end
      endcase

      if (i_resume) begin
        phase_r <= P_IDLE;
        stop_r  <= 1'b0;
        skip_r  <= 1'b0;
      end
    end else if ((phase_r == P_SB_WAIT) && i_sb_write_done) begin
      // A write already issued completes during a stop and is still reported
      if (o_sb_retry && !i_sb_good) stop_r <= 1'b1;
      phase_r <= P_IDLE;
    end
  end

  // ---------------------------------------------------------------------------
  // Results and requests
  // ---------------------------------------------------------------------------
  assign o_none     = run && sb_go && no_sb;
  assign o_img_load = run && sb_go && i_sb_ready && !no_sb;
  assign o_taken    = (phase_r == P_SB_WAIT) && (i_sb_write_done || (run && skip_r));
  assign o_mark_ok  = i_sb_write_done && i_sb_good && !skip_r;
  assign o_sb_stop  = stop_r;

  assign o_sb_write = run && (phase_r == P_SB);
  assign o_sb_both  = (i_use == SB_START) || (i_use == SB_DROP) || (i_use == SB_RELEASE);
  assign o_sb_retry = (i_use != SB_START);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FJ_ASSERT
  a_sb_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (phase_r == P_SB) |-> !stop_r)
  else $error("fj_commit_step: superblock issued after three errors");

  a_sb_halted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (phase_r == P_SB) |-> !i_halted)
  else $error("fj_commit_step: superblock issued while halted");

  a_go_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_enable || i_clear)
      i_go |-> (phase_r == P_IDLE))
  else $error("fj_commit_step: step requested while one is running");
`endif

endmodule
