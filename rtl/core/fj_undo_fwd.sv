// =============================================================================
// fj_undo_fwd.sv : forward of old lines and tags to MRAM
// =============================================================================

module fj_undo_fwd
  import fj_cpr_pkg::*;
#(
    parameter  int unsigned BUFFERS = 8,
    localparam int unsigned BUF_W   = $clog2(BUFFERS),
    localparam int unsigned BEATS   = BUFFERS * LINE_BEATS
) (
    input logic i_clk,
    input logic i_rst_n,

    input cfg_t i_cfg,
    input logic i_stop,

    // Oldest buffer not yet forwarded
    input  logic              i_head_valid,
    input  logic  [BUF_W-1:0] i_head_idx,
    input  logic              i_head_wait,
    input  logic              i_head_do,
    input  logic              i_head_rerr,
    input  line_t             i_head_line,
    input  mptr_t             i_head_ptr,
    input  crc_t              i_head_crc,
    output logic              o_head_done,
    input  beat_t             i_buf_data  [BEATS],

    // MRAM client, writes only
    output logic   o_mram_aw_valid,
    input  logic   i_mram_aw_ready,
    output mem_a_t o_mram_aw,
    output logic   o_mram_w_valid,
    input  logic   i_mram_w_ready,
    output mem_w_t o_mram_w,
    input  logic   i_mram_b_valid,
    input  mem_b_t i_mram_b,

    output logic o_fwd_error,
    output logic o_idle,
    output logic o_cnt_fwd
);

  localparam int unsigned OUT_W = 6;
  localparam logic [2:0] TAG_BEAT = 3'(LINE_BEATS);
  localparam logic [2:0] LINE_LAST = 3'(LINE_BEATS - 1);
  localparam logic [7:0] LINE_LEN = 8'(LINE_BEATS - 1);
  localparam iid_t IID_LINE = iid_t'(0);
  localparam iid_t IID_TAG = iid_t'(1);

  logic               maw_valid_r;
  mem_a_t             maw_r;
  logic               tag_aw_r;
  logic               mw_valid_r;
  mem_w_t             mw_r;
  logic               busy_r;
  logic   [      2:0] beat_r;
  line_t              line_r;
  mptr_t              ptr_r;
  crc_t               crc_r;
  logic   [OUT_W-1:0] out_r;
  logic               error_r;
  logic               cnt_r;
  logic               tag_dropped_r;

  // ---------------------------------------------------------------------------
  // Head decision
  // ---------------------------------------------------------------------------
  logic               head_ready;
  logic               head_skip;
  logic               head_bad;
  logic               start;
  logic               w_load;
  logic               w_done;
  logic               tag_drop;
  logic               b_err;

  // Two bursts per line: the line, then its tag. A stop skips every buffer
  // not yet started.
  assign head_ready = i_head_valid && !i_head_wait && !busy_r;
  assign head_skip = head_ready && (!i_head_do || i_stop);
  assign head_bad = head_ready && i_head_do && i_head_rerr && !i_stop;
  assign start = head_ready && i_head_do && !i_head_rerr && !maw_valid_r && !i_stop &&
      (out_r < OUT_W'((1 << OUT_W) - 2));

  // A tag AW not yet raised when the stop comes is dropped, so that no new
  // burst starts after it. Its pool line is free once the checkpoint is
  // abandoned, so the stale tag there does no harm.
  assign tag_drop = maw_valid_r && i_mram_aw_ready && tag_aw_r && i_stop;

  // Data follows its address: the line beats wait for the line AW and the
  // tag beat for the tag AW
  logic [1:0] aw_sent_r;
  logic       beat_addressed;

  assign beat_addressed = (beat_r == TAG_BEAT) ? (aw_sent_r == 2'd2) : (aw_sent_r != 2'd0);
  assign w_load = busy_r && beat_addressed && (!mw_valid_r || i_mram_w_ready);
  assign b_err = i_mram_b_valid && (i_mram_b.resp != AXI_OKAY) && (i_mram_b.resp != AXI_EXOKAY);

  assign w_done = w_load && ((beat_r == TAG_BEAT) || (tag_dropped_r && beat_r == LINE_LAST));
  assign o_head_done = head_skip || head_bad || w_done;

  // ---------------------------------------------------------------------------
  // Buffer read select
  // ---------------------------------------------------------------------------
  logic  [      1:0] beat_nxt;
  logic  [BUF_W-1:0] idx_nxt;
  logic  [BEATS-1:0] sel_r;
  beat_t             rd_data;

  always_comb begin
    if (start) beat_nxt = '0;
    else if (w_load) beat_nxt = beat_r[1:0] + 2'd1;
    else beat_nxt = beat_r[1:0];
  end

  assign idx_nxt = i_head_idx + BUF_W'(o_head_done);

  // One-hot select, loaded from the next buffer and beat, so that the
  // multiplexer does not wait on a decode of the pointer
  always_ff @(posedge i_clk) begin
    sel_r <= BEATS'(1) << {idx_nxt, beat_nxt};
  end

  always_comb begin
    rd_data = '0;
    for (int e = 0; e < BEATS; e++) begin
      if (sel_r[e]) rd_data |= i_buf_data[e];
    end
  end

  // ---------------------------------------------------------------------------
  // Tag beat
  // ---------------------------------------------------------------------------
  mtag_t tag;
  beat_t tag_zero;

  always_comb begin
    tag      = '0;
    tag.line = line_r;
    tag.ptr  = ptr_r;
    tag_zero = tag;
    tag.crc  = crc32c_beat(crc_r, tag_zero) ^ CRC_XOROUT;
  end

  // ---------------------------------------------------------------------------
  // Bursts
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      maw_valid_r   <= 1'b0;
      tag_aw_r      <= 1'b0;
      mw_valid_r    <= 1'b0;
      busy_r        <= 1'b0;
      beat_r        <= '0;
      out_r         <= '0;
      error_r       <= 1'b0;
      cnt_r         <= 1'b0;
      aw_sent_r     <= '0;
      tag_dropped_r <= 1'b0;
    end else begin
      if (start) aw_sent_r <= '0;
      else if (maw_valid_r && i_mram_aw_ready) aw_sent_r <= aw_sent_r + 2'd1;

      if (start) begin
        maw_valid_r <= 1'b1;
        tag_aw_r    <= 1'b1;
      end else if (maw_valid_r && i_mram_aw_ready) begin
        maw_valid_r <= tag_aw_r && !i_stop;
        tag_aw_r    <= 1'b0;
      end

      if (start) tag_dropped_r <= 1'b0;
      else if (tag_drop) tag_dropped_r <= 1'b1;

      if (w_load) mw_valid_r <= 1'b1;
      else if (i_mram_w_ready) mw_valid_r <= 1'b0;

      if (start) begin
        busy_r <= 1'b1;
        beat_r <= '0;
      end else if (w_load) begin
        beat_r <= beat_r + 3'd1;
        if (w_done) busy_r <= 1'b0;
      end

      out_r <= out_r + (start ? OUT_W'(2) : OUT_W'(0)) - OUT_W'(i_mram_b_valid) - OUT_W'(tag_drop);

      error_r <= head_bad || b_err;
      cnt_r <= start;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      maw_r.addr <= PA_W'(ma_t'(i_cfg.mram_pool_base + {i_head_ptr, 6'd0}));
      maw_r.len  <= LINE_LEN;
      maw_r.id   <= IID_LINE;
      line_r     <= i_head_line;
      ptr_r      <= i_head_ptr;
      crc_r      <= i_head_crc;
    end else if (maw_valid_r && i_mram_aw_ready && tag_aw_r) begin
      maw_r.addr <= PA_W'(ma_t'(i_cfg.mram_tag_base + MA_W'({ptr_r, 4'd0})));
      maw_r.len  <= '0;
      maw_r.id   <= IID_TAG;
    end
    if (w_load) begin
      if (beat_r == TAG_BEAT) begin
        mw_r.data <= tag;
        mw_r.last <= 1'b1;
      end else begin
        mw_r.data <= rd_data;
        mw_r.last <= (beat_r == LINE_LAST);
      end
      mw_r.strb <= '1;
    end
  end

  assign o_mram_aw_valid = maw_valid_r;
  assign o_mram_aw       = maw_r;
  assign o_mram_w_valid  = mw_valid_r;
  assign o_mram_w        = mw_r;
  assign o_fwd_error     = error_r;
  assign o_cnt_fwd       = cnt_r;
  assign o_idle          = (out_r == '0) && !busy_r && !maw_valid_r && !mw_valid_r;

  // Fields this unit does not need
  logic unused_inputs;

  assign unused_inputs = ^{i_cfg, i_mram_b.id};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FJ_ASSERT
  logic reset_seen_r;

  // The select is not reset, so it is checked from the second cycle after reset
  always_ff @(posedge i_clk) reset_seen_r <= !i_rst_n;

  a_aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_mram_aw_valid && !i_mram_aw_ready) |=> (o_mram_aw_valid && $stable(
      o_mram_aw
  )))
  else $error("fj_undo_fwd: MRAM AW changed while stalled");

  a_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_mram_w_valid && !i_mram_w_ready) |=> (o_mram_w_valid && $stable(
      o_mram_w
  )))
  else $error("fj_undo_fwd: MRAM W changed while stalled");

  a_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mram_b_valid |-> (out_r != '0))
  else $error("fj_undo_fwd: MRAM response with nothing outstanding");

  a_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || reset_seen_r)
      sel_r == (BEATS'(1) << {i_head_idx, beat_r[1:0]}))
  else $error("fj_undo_fwd: buffer read select out of step");

  a_pointer_in_pool :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      start |-> ((i_head_ptr != '0) && (i_head_ptr < i_cfg.mram_pool_lines)))
  else $error("fj_undo_fwd: forward pointer outside the pool");
`endif

endmodule
