// =============================================================================
// fj_undo_seg.sv : undo ring position and segment table
// =============================================================================

module fj_undo_seg
  import fj_cpr_pkg::*;
#(
    localparam int unsigned SEG_CNT_W = $clog2(RETAINED + 1),
    localparam int unsigned SEG_IDX_W = $clog2(RETAINED)
) (
    input logic i_clk,
    input logic i_rst_n,

    input cfg_t   i_cfg,
    input logic   i_start,
    input epoch_t i_start_epoch,

    // Ring events from the request decision
    input logic i_mark,
    input gin_t i_mark_gin,
    input logic i_drop,
    input logic i_record,
    input logic i_abort,
    input logic i_truncate_valid,
    input logic [3:0] i_truncate_depth,

    // Ring state
    output ring_pos_t                 o_wr_pos,
    output pa_t                       o_rec_addr,
    output seq_t                      o_next_seq,
    output logic                      o_overflow_hit,
    output logic                      o_drop_hit,
    output seg_t                      o_cur_seg,
    output seg_t                      o_seg         [RETAINED],
    output logic      [SEG_CNT_W-1:0] o_seg_count,
    output logic                      o_dropped
);

  localparam logic [5:0] LAST_SLOT = 6'(RECORDS_PER_PAGE - 1);
  localparam logic [SEG_CNT_W-1:0] SEG_FULL = SEG_CNT_W'(RETAINED);
  // Slot 1 of page 0
  localparam ring_pos_t FIRST_NEXT = ring_pos_t'(1);

  seg_t      [ RETAINED-1:0] seg_r;
  seg_t      [ RETAINED-1:0] seg_nxt;
  logic      [SEG_CNT_W-1:0] seg_count_r;
  logic      [SEG_CNT_W-1:0] seg_count_nxt;
  ring_pos_t                 wr_pos_r;
  ring_pos_t                 next_pos_r;
  seq_t                      next_seq_r;
  logic                      dropped_r;

  // ---------------------------------------------------------------------------
  // Ring position
  // ---------------------------------------------------------------------------
  function automatic ring_pos_t ring_step(ring_pos_t pos, logic [23:0] pages);
    ring_pos_t step;
    step = pos;
    if (pos.slot == LAST_SLOT) begin
      step.slot = '0;
      if (pos.page + 24'd1 == pages) step.page = '0;
      else step.page = pos.page + 24'd1;
    end else begin
      step.slot = pos.slot + 6'd1;
    end
    return step;
  endfunction

  // The position after the write position is kept in a register, so that the
  // overflow compare does not wait on the page increment and wrap. It is
  // refreshed in every cycle without a ring event, which also settles it in
  // the cycle after a truncation, as the next request is then a mark.
  ring_pos_t        next_pos;
  ring_pos_t        record_next;
  logic      [11:0] slot_offset;

  always_comb begin
    next_pos = wr_pos_r;
    if (wr_pos_r.slot == LAST_SLOT) begin
      next_pos.slot = '0;
      if (wr_pos_r.page + 24'd1 == i_cfg.ring_pages) next_pos.page = '0;
      else next_pos.page = wr_pos_r.page + 24'd1;
    end else begin
      next_pos.slot = wr_pos_r.slot + 6'd1;
    end
  end

  assign record_next = ring_step(next_pos_r, i_cfg.ring_pages);

  // Slot offset is slot * 80, which stays below 4 KB
  assign slot_offset = {wr_pos_r.slot, 6'd0} + {2'd0, wr_pos_r.slot, 4'd0};
  assign o_rec_addr  = {i_cfg.ring_base + page_t'(wr_pos_r.page), slot_offset};

  // ---------------------------------------------------------------------------
  // Overflow and drop
  // ---------------------------------------------------------------------------
  seg_t oldest_seg;

  assign oldest_seg = seg_r[SEG_IDX_W'(seg_count_r-1'b1)];
  assign o_overflow_hit = (next_pos_r == seg_r[0].start);

  // A segment is lost only when this record lands on its start one full lap
  // later. An empty segment sharing the position with a newer one survives.
  assign o_drop_hit = (seg_count_r >= SEG_CNT_W'(2)) && (wr_pos_r == oldest_seg.start) &&
      (next_seq_r != oldest_seg.seq);

  // ---------------------------------------------------------------------------
  // Segment table
  // ---------------------------------------------------------------------------
  seg_t                 open_seg;
  seg_t                 trunc_seg;
  logic [SEG_IDX_W-1:0] trunc_idx;
  logic                 mark_open;

  // A start after a restore opens the segment of the interval that the
  // release advance begins, so the mark of that advance finds it open.
  assign mark_open = (seg_count_r != '0) && (i_mark_gin == seg_r[0].gin);

  assign trunc_idx = SEG_IDX_W'(i_truncate_depth - 4'd1);
  assign trunc_seg = seg_r[trunc_idx];

  always_comb begin
    open_seg       = '0;
    open_seg.valid = 1'b1;
    if (i_start) begin
      open_seg.gin = i_start_epoch.gin;
    end else begin
      open_seg.start = wr_pos_r;
      open_seg.seq   = next_seq_r;
      open_seg.gin   = i_mark_gin;
    end
  end

  always_comb begin
    seg_nxt       = seg_r;
    seg_count_nxt = seg_count_r;
    if (i_abort) seg_nxt[0].aborted = 1'b1;

    if (i_start) begin
      seg_nxt       = '0;
      seg_nxt[0]    = open_seg;
      seg_count_nxt = SEG_CNT_W'(1);
    end else if (i_truncate_valid) begin
      for (int i = 0; i < RETAINED; i++) begin
        seg_nxt[i] = '0;
        for (int k = 1; k <= RETAINED; k++) begin
          if (i + k < RETAINED && i_truncate_depth == 4'(k)) seg_nxt[i] = seg_r[i+k];
        end
      end
      seg_count_nxt = seg_count_r - SEG_CNT_W'(i_truncate_depth);
    end else if (i_mark && !mark_open) begin
      for (int i = RETAINED - 1; i > 0; i--) seg_nxt[i] = seg_nxt[i-1];
      seg_nxt[0] = open_seg;
      if (seg_count_r != SEG_FULL) seg_count_nxt = seg_count_r + 1'b1;
    end else if (i_drop) begin
      seg_nxt[SEG_IDX_W'(seg_count_r-1'b1)] = '0;
      seg_count_nxt = seg_count_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seg_r       <= '0;
      seg_count_r <= '0;
      wr_pos_r    <= '0;
      next_pos_r  <= FIRST_NEXT;
      next_seq_r  <= '0;
      dropped_r   <= 1'b0;
    end else begin
      seg_r       <= seg_nxt;
      seg_count_r <= seg_count_nxt;
      dropped_r   <= i_drop;
      if (i_start) begin
        wr_pos_r   <= '0;
        next_pos_r <= FIRST_NEXT;
        next_seq_r <= '0;
      end else if (i_truncate_valid) begin
        wr_pos_r   <= trunc_seg.start;
        next_seq_r <= trunc_seg.seq;
      end else if (i_record) begin
        wr_pos_r   <= next_pos_r;
        next_pos_r <= record_next;
        next_seq_r <= next_seq_r + 1'b1;
      end else begin
        next_pos_r <= next_pos;
      end
    end
  end

  for (genvar g = 0; g < RETAINED; g++) begin : g_seg_out
    assign o_seg[g] = seg_r[g];
  end

  assign o_wr_pos    = wr_pos_r;
  assign o_next_seq  = next_seq_r;
  assign o_cur_seg   = seg_r[0];
  assign o_seg_count = seg_count_r;
  assign o_dropped   = dropped_r;

  // Fields this unit does not need
  logic unused_inputs;

  assign unused_inputs = ^{i_cfg, i_start_epoch, oldest_seg, trunc_seg};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FJ_ASSERT
  a_slot_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_pos_r.slot <= LAST_SLOT)
  else $error("fj_undo_seg: slot past the last record of a page");

  a_next_pos :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_record |-> (next_pos_r == next_pos))
  else $error("fj_undo_seg: next position out of step with the write position");

  a_seq_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_record && !i_start && !i_truncate_valid) |=> (next_seq_r == $past(
      next_seq_r
  ) + 1))
  else $error("fj_undo_seg: sequence did not step by one");

  a_truncate_depth :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_truncate_valid |-> (i_truncate_depth >= 4'd1 &&
      SEG_CNT_W'(i_truncate_depth) <= seg_count_r))
  else $error("fj_undo_seg: truncate deeper than the table");

  a_one_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_mark && i_drop) && !(i_mark && i_record) && !(i_drop && i_record))
  else $error("fj_undo_seg: two ring events in one cycle");
`endif

endmodule
