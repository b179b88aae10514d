// =============================================================================
// fj_undo_trk.sv : record write trackers and entry release
// =============================================================================

module fj_undo_trk
  import fj_cpr_pkg::*;
#(
    parameter  int unsigned BUFFERS  = 8,
    parameter  int unsigned TRACKERS = 8,
    localparam int unsigned BUF_W    = $clog2(BUFFERS),
    localparam int unsigned TRK_W    = $clog2(TRACKERS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Allocation, one per record buffer leaving the write stage
    output logic               o_room,
    output logic [  TRK_W-1:0] o_alloc_idx,
    input  logic               i_alloc_record,
    input  logic               i_alloc_skip,
    input  ent_t               i_head_ent,
    input  pa_t                i_head_addr,
    input  logic [  BUF_W-1:0] i_head_buf,
    input  logic [BUFFERS-1:0] i_buf_wait,

    // Release with no record, taken only while no tracker releases
    input  logic i_imm_valid,
    input  ent_t i_imm_ent,
    output logic o_rel_busy,

    // DRAM write responses
    input logic   i_dram_b_valid,
    input mem_b_t i_dram_b,

    output logic o_write_fail,
    output pa_t  o_fail_addr,
    output logic o_rel_valid,
    output ent_t o_rel_ent,
    output logic o_cnt_record,
    output logic o_idle
);

  localparam int unsigned TPTR_W = TRK_W + 1;
  localparam logic [TPTR_W-1:0] TRK_FULL = TPTR_W'(TRACKERS);

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  ent_t                trk_ent      [TRACKERS];
  pa_t                 trk_addr     [TRACKERS];
  logic [   BUF_W-1:0] trk_buf      [TRACKERS];
  logic [TRACKERS-1:0] trk_record_r;
  logic [TRACKERS-1:0] trk_ok_r;
  logic [TRACKERS-1:0] trk_pend_r;
  logic [TRACKERS-1:0] trk_done_r;
  logic [TRACKERS-1:0] trk_dec_r;
  logic [  TPTR_W-1:0] alloc_p_r;
  logic [  TPTR_W-1:0] free_p_r;
  logic [   TRK_W-1:0] alloc_idx;
  logic                alloc;

  assign alloc_idx   = alloc_p_r[TRK_W-1:0];
  assign alloc       = i_alloc_record || i_alloc_skip;
  assign o_room      = (alloc_p_r - free_p_r) != TRK_FULL;
  assign o_alloc_idx = alloc_idx;

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------
  logic               b_valid_r;
  mem_b_t             b_r;
  logic   [TRK_W-1:0] b_idx;
  logic               b_err;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) b_valid_r <= 1'b0;
    else b_valid_r <= i_dram_b_valid;
  end

  always_ff @(posedge i_clk) begin
    if (i_dram_b_valid) b_r <= i_dram_b;
  end

  assign b_idx        = b_r.id[TRK_W-1:0];
  assign b_err        = (b_r.resp != AXI_OKAY) && (b_r.resp != AXI_EXOKAY);
  assign o_write_fail = b_valid_r && b_err;
  assign o_fail_addr  = trk_addr[b_idx];

  // ---------------------------------------------------------------------------
  // Release
  // ---------------------------------------------------------------------------
  // A write is released only once its forward decision is in, so that its
  // entry cannot be reused while a decision for it is still on the way. The
  // decision is latched per tracker, because the buffer is freed after its
  // forward, long before the B, and a newer request in it may wait again.
  logic [TRACKERS-1:0] trk_ready;
  logic [   TRK_W-1:0] pick_idx;
  logic [   TRK_W-1:0] head_idx;
  logic                rel_any;
  logic                rel_valid_r;
  ent_t                rel_ent_r;
  logic                cnt_record_r;

  always_comb begin
    for (int i = 0; i < TRACKERS; i++) begin
      trk_ready[i] = trk_pend_r[i] && (trk_dec_r[i] || !i_buf_wait[trk_buf[i]]);
    end
    pick_idx = '0;
    for (int i = TRACKERS - 1; i >= 0; i--) begin
      if (trk_ready[i]) pick_idx = TRK_W'(i);
    end
  end

  assign rel_any    = (trk_ready != '0);
  assign head_idx   = free_p_r[TRK_W-1:0];
  assign o_rel_busy = rel_any;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_p_r    <= '0;
      free_p_r     <= '0;
      trk_record_r <= '0;
      trk_ok_r     <= '0;
      trk_pend_r   <= '0;
      trk_done_r   <= '0;
      trk_dec_r    <= '0;
      rel_valid_r  <= 1'b0;
      rel_ent_r    <= '0;
      cnt_record_r <= 1'b0;
    end else begin
      // A buffer is freed only after its decision, so a clear wait bit seen
      // at any time after allocation belongs to this tracker's request or a
      // later one
      for (int i = 0; i < TRACKERS; i++) begin
        if (!i_buf_wait[trk_buf[i]]) trk_dec_r[i] <= 1'b1;
      end

      // Allocate
      if (alloc) begin
        alloc_p_r               <= alloc_p_r + 1'b1;
        trk_record_r[alloc_idx] <= i_alloc_record;
        trk_ok_r[alloc_idx]     <= 1'b0;
        trk_pend_r[alloc_idx]   <= i_alloc_skip;
        trk_done_r[alloc_idx]   <= 1'b0;
        trk_dec_r[alloc_idx]    <= !i_buf_wait[i_head_buf];
      end

      // Response
      if (b_valid_r) begin
        trk_pend_r[b_idx] <= 1'b1;
        trk_ok_r[b_idx]   <= !b_err;
      end

      // Release, trackers ahead of immediate releases
      rel_valid_r  <= rel_any || i_imm_valid;
      cnt_record_r <= rel_any && trk_record_r[pick_idx] && trk_ok_r[pick_idx];
      if (rel_any) begin
        rel_ent_r            <= trk_ent[pick_idx];
        trk_pend_r[pick_idx] <= 1'b0;
        trk_done_r[pick_idx] <= 1'b1;
      end else if (i_imm_valid) begin
        rel_ent_r <= i_imm_ent;
      end

      // Retire in order
      if (alloc_p_r != free_p_r && trk_done_r[head_idx]) begin
        free_p_r <= free_p_r + 1'b1;
      end
    end
  end

  // The next tracker is written in every cycle that it is free, so that the
  // enable does not wait on the write decision
  always_ff @(posedge i_clk) begin
    if (o_room) begin
      trk_ent[alloc_idx]  <= i_head_ent;
      trk_addr[alloc_idx] <= i_head_addr;
      trk_buf[alloc_idx]  <= i_head_buf;
    end
  end

  assign o_rel_valid  = rel_valid_r;
  assign o_rel_ent    = rel_ent_r;
  assign o_cnt_record = cnt_record_r;
  assign o_idle       = (alloc_p_r == free_p_r) && !rel_valid_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FJ_ASSERT
  a_alloc_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !alloc || o_room)
  else $error("fj_undo_trk: allocation with no free tracker");

  a_imm_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_imm_valid && rel_any))
  else $error("fj_undo_trk: immediate release beside a tracker release");

  a_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      b_valid_r |-> ((alloc_p_r != free_p_r) && trk_record_r[b_idx] && !trk_pend_r[b_idx] &&
      !trk_done_r[b_idx]))
  else $error("fj_undo_trk: write response for an idle tracker");
`endif

endmodule
