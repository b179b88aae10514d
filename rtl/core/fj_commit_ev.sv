// =============================================================================
// fj_commit_ev.sv : events, interrupts and counters of the commit cluster
// =============================================================================

module fj_commit_ev
  import fj_cpr_pkg::*;
#(
    parameter int unsigned DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Event causes
    input logic    i_commit,
    input gen_t    i_commit_gen,
    input pa_t     i_commit_seq,
    input logic    i_abort,
    input rabort_e i_abort_cause,
    input logic    i_abort_counted,
    input logic    i_applied,
    input gen_t    i_base_gen,
    input logic    i_forced_apply,
    input logic    i_node_lost,
    input logic    i_sb_bad,
    input logic    i_ring_bad,
    input ma_t     i_ring_bad_addr,
    input logic    i_lost,
    input line_t   i_lost_line,

    // Event port
    output logic     o_valid,
    input  logic     i_ready,
    output log_ent_t o_ev,

    // Pulses
    output logic o_irq_commit,
    output logic o_irq_abort,
    output logic o_irq_point_lost,
    output logic o_cnt_commit,
    output logic o_cnt_abort,
    output logic o_cnt_ring_bad
);

  localparam int unsigned N = 4;

  logic     [N-1:0] in_valid;
  log_ent_t [N-1:0] in_ev;
  logic     [N-1:0] q_valid;
  logic     [N-1:0] q_pop;
  log_ent_t [N-1:0] q_ev;
  logic             out_free;
  logic             pick_any;
  log_ent_t         pick_ev;

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------
  // Controller events never coincide, the other sources each have a queue
  always_comb begin
    in_ev = '0;
    in_valid = {
      i_lost,
      i_ring_bad,
      i_sb_bad,
      i_commit || i_abort || i_applied || i_forced_apply || i_node_lost
    };

    if (i_commit) begin
      in_ev[0].code   = EV_REDO_COMMIT;
      in_ev[0].detail = i_commit_gen;
      in_ev[0].addr   = i_commit_seq[PA_W-1:0];
    end else if (i_abort) begin
      in_ev[0].code   = EV_REDO_ABORT;
      in_ev[0].detail = 16'(i_abort_cause);
    end else if (i_applied) begin
      in_ev[0].code   = EV_BASE_APPLIED;
      in_ev[0].detail = i_base_gen;
    end else if (i_node_lost) begin
      in_ev[0].code   = EV_POINT_LOST;
      in_ev[0].detail = 16'd3;
    end else begin
      in_ev[0].code   = EV_POINT_LOST;
      in_ev[0].detail = 16'd2;
    end

    in_ev[1].code   = EV_REDO_ABORT;
    in_ev[1].detail = 16'(RABORT_SB_ERR);
    in_ev[2].code   = EV_RING_LINE_BAD;
    in_ev[2].addr   = PA_W'(i_ring_bad_addr);
    in_ev[3].code   = EV_POINT_LOST;
    in_ev[3].detail = 16'd1;
    in_ev[3].addr   = {i_lost_line, 6'd0};
  end

  // ---------------------------------------------------------------------------
  // Queues
  // ---------------------------------------------------------------------------
  for (genvar s = 0; s < N; s++) begin : g_queue
    /* verilator lint_off PINCONNECTEMPTY */
    fj_fifo #(
        .WIDTH($bits(log_ent_t)),
        .DEPTH(DEPTH)
    ) u_queue (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(in_valid[s]),
        .o_ready(),
        .i_data (in_ev[s]),
        .o_valid(q_valid[s]),
        .i_ready(q_pop[s]),
        .o_data (q_ev[s]),
        .o_count()
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  // ---------------------------------------------------------------------------
  // Output register, lowest source first
  // ---------------------------------------------------------------------------
  assign out_free = !o_valid || i_ready;

  always_comb begin
    pick_any = 1'b0;
    pick_ev  = '0;
    q_pop    = '0;
    for (int s = N - 1; s >= 0; s--) begin
      if (q_valid[s]) begin
        pick_any = 1'b1;
        pick_ev  = q_ev[s];
        q_pop    = '0;
        q_pop[s] = out_free;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
      o_ev    <= '0;
    end else if (out_free) begin
      o_valid <= pick_any;
      if (pick_any) o_ev <= pick_ev;
    end
  end

  // ---------------------------------------------------------------------------
  // Interrupts and counters
  // ---------------------------------------------------------------------------
  // A forced apply loses a recovery point as well
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_irq_commit     <= 1'b0;
      o_irq_abort      <= 1'b0;
      o_irq_point_lost <= 1'b0;
      o_cnt_commit     <= 1'b0;
      o_cnt_abort      <= 1'b0;
      o_cnt_ring_bad   <= 1'b0;
    end else begin
      o_irq_commit     <= i_commit;
      o_irq_abort      <= i_abort || i_sb_bad;
      o_irq_point_lost <= i_forced_apply || i_node_lost || i_lost;
      o_cnt_commit     <= i_commit;
      o_cnt_abort      <= i_abort && i_abort_counted;
      o_cnt_ring_bad   <= i_ring_bad;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FJ_ASSERT
  a_ev_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_valid && !i_ready) |=> (o_valid && $stable(
      o_ev
  )))
  else $error("fj_commit_ev: event changed while stalled");

  a_ctl_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_commit, i_abort, i_applied, i_forced_apply, i_node_lost}
  ))
  else $error("fj_commit_ev: two controller events in one cycle");
`endif

endmodule
