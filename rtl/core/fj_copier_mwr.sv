// =============================================================================
// fj_copier_mwr.sv : pool line and tag writes to MRAM
// =============================================================================

module fj_copier_mwr
  import fj_cpr_pkg::*;
  import fj_copier_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input ma_t  i_pool_base,
    input ma_t  i_tag_base,

    // Buffered lines
    input  logic                        i_done_valid,
    output logic                        o_done_ready,
    input  line_done_t                  i_done,
    output logic                        o_buf_rd_en,
    output logic       [BUF_SLOT_W+1:0] o_buf_rd_addr,
    input  beat_t                       i_buf_rdata,
    output logic                        o_slot_free,
    output buf_slot_t                   o_slot_free_idx,

    // MRAM writes
    output logic   o_aw_valid,
    input  logic   i_aw_ready,
    output mem_a_t o_aw,
    output logic   o_w_valid,
    input  logic   i_w_ready,
    output mem_w_t o_w,
    input  logic   i_b_valid,
    input  mem_b_t i_b,

    // Status
    output logic o_err,
    output logic o_cnt_copied,
    output logic o_idle
);

  localparam logic [1:0] AW_DATA = 2'd0;
  localparam logic [1:0] AW_TAG = 2'd1;
  localparam logic [1:0] AW_DONE = 2'd2;
  localparam logic [2:0] FEED_TAG = 3'd4;
  localparam logic [2:0] FEED_DONE = 3'd5;

  // ---------------------------------------------------------------------------
  // Current line
  // ---------------------------------------------------------------------------
  logic                     job_valid_r;
  line_done_t               job_r;
  ticket_t                  job_ticket_r;
  ticket_t                  next_ticket_r;
  logic       [        1:0] aw_step_r;
  logic       [        2:0] feed_step_r;
  logic       [TICKETS-1:0] busy_r;
  logic                     aw_load;
  logic                     feed_issue;
  logic                     aw_last;
  logic                     feed_last;
  logic                     job_take;

  assign aw_last = (aw_step_r == AW_DONE) || ((aw_step_r == AW_TAG) && aw_load);
  assign feed_last = (feed_step_r == FEED_DONE) || ((feed_step_r == FEED_TAG) && feed_issue);
  assign o_done_ready = (!job_valid_r || (aw_last && feed_last)) && !busy_r[next_ticket_r];
  assign job_take = i_done_valid && o_done_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_valid_r   <= 1'b0;
      next_ticket_r <= '0;
      aw_step_r     <= AW_DONE;
      feed_step_r   <= FEED_DONE;
    end else begin
      if (job_take) begin
        job_valid_r   <= 1'b1;
        next_ticket_r <= next_ticket_r + 1'b1;
        aw_step_r     <= AW_DATA;
        feed_step_r   <= '0;
      end else begin
        if (job_valid_r && aw_last && feed_last) job_valid_r <= 1'b0;
        if (aw_load) aw_step_r <= aw_step_r + 1'b1;
        if (feed_issue) feed_step_r <= feed_step_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (job_take) begin
      job_r        <= i_done;
      job_ticket_r <= next_ticket_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Write addresses
  // ---------------------------------------------------------------------------
  logic   aw_valid_r;
  mem_a_t aw_r;

  assign aw_load = job_valid_r && (aw_step_r != AW_DONE) && (!aw_valid_r || i_aw_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) aw_valid_r <= 1'b0;
    else if (aw_load) aw_valid_r <= 1'b1;
    else if (i_aw_ready) aw_valid_r <= 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (aw_load) begin
      if (aw_step_r == AW_DATA) begin
        aw_r.addr <= PA_W'(i_pool_base + {job_r.ptr, 6'h00});
        aw_r.len  <= 8'(LINE_BEATS - 1);
        aw_r.id   <= {1'b0, job_ticket_r};
      end else begin
        aw_r.addr <= PA_W'(i_tag_base + {job_r.ptr, 4'h0});
        aw_r.len  <= 8'd0;
        aw_r.id   <= {1'b1, job_ticket_r};
      end
    end
  end

  assign o_aw_valid = aw_valid_r;
  assign o_aw       = aw_r;

  // ---------------------------------------------------------------------------
  // Write data
  // ---------------------------------------------------------------------------
  // Four buffer reads and then the tag beat pass one pipe stage into a
  // two-entry queue, so the data stream can run at one beat a cycle.
  logic         pipe_valid_r;
  logic         pipe_tag_r;
  logic         pipe_last_r;
  beat_t        pipe_beat_r;
  logic   [1:0] wq_count;
  logic         wq_pop;
  mtag_t        tag_beat;
  mem_w_t       wq_in;

  assign wq_pop = o_w_valid && i_w_ready;
  assign feed_issue = job_valid_r && (feed_step_r != FEED_DONE) &&
      ({1'b0, wq_count} + {2'b00, pipe_valid_r} <= 3'd1 + {2'b00, wq_pop});

  always_comb begin
    tag_beat      = '0;
    tag_beat.line = job_r.line;
    tag_beat.ptr  = job_r.ptr;
    tag_beat.crc  = job_r.crc;
  end

  assign o_buf_rd_en     = feed_issue && (feed_step_r != FEED_TAG);
  assign o_buf_rd_addr   = {job_r.slot, feed_step_r[1:0]};
  assign o_slot_free     = feed_issue && (feed_step_r == 3'd3);
  assign o_slot_free_idx = job_r.slot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) pipe_valid_r <= 1'b0;
    else pipe_valid_r <= feed_issue;
  end

  always_ff @(posedge i_clk) begin
    if (feed_issue) begin
      pipe_tag_r  <= (feed_step_r == FEED_TAG);
      pipe_last_r <= (feed_step_r == 3'd3) || (feed_step_r == FEED_TAG);
      pipe_beat_r <= tag_beat;
    end
  end

  assign wq_in.data = pipe_tag_r ? pipe_beat_r : i_buf_rdata;
  assign wq_in.strb = '1;
  assign wq_in.last = pipe_last_r;

  /* verilator lint_off PINCONNECTEMPTY */
  fj_fifo #(
      .WIDTH($bits(mem_w_t)),
      .DEPTH(2)
  ) u_w_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(pipe_valid_r),
      .o_ready(),
      .i_data (wq_in),
      .o_valid(o_w_valid),
      .i_ready(i_w_ready),
      .o_data (o_w),
      .o_count(wq_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // Write responses
  // ---------------------------------------------------------------------------
  // Every line holds one ticket until both its data and its tag burst
  // have answered.
  logic    [TICKETS-1:0] got_data_r;
  logic    [TICKETS-1:0] got_tag_r;
  logic    [TICKETS-1:0] err_r;
  ticket_t               b_ticket;
  logic                  b_tag;
  logic                  b_err;
  logic                  b_both;

  assign b_ticket = i_b.id[TICKET_W-1:0];
  assign b_tag    = i_b.id[TICKET_W];
  assign b_err    = (i_b.resp != AXI_OKAY) && (i_b.resp != AXI_EXOKAY);
  assign b_both   = b_tag ? got_data_r[b_ticket] : got_tag_r[b_ticket];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r       <= '0;
      got_data_r   <= '0;
      got_tag_r    <= '0;
      err_r        <= '0;
      o_err        <= 1'b0;
      o_cnt_copied <= 1'b0;
    end else begin
      o_err        <= i_b_valid && b_err;
      o_cnt_copied <= i_b_valid && b_both && !b_err && !err_r[b_ticket];
      if (job_take) begin
        busy_r[next_ticket_r]     <= 1'b1;
        got_data_r[next_ticket_r] <= 1'b0;
        got_tag_r[next_ticket_r]  <= 1'b0;
        err_r[next_ticket_r]      <= 1'b0;
      end
      if (i_b_valid) begin
        if (b_tag) got_tag_r[b_ticket] <= 1'b1;
        else got_data_r[b_ticket] <= 1'b1;
        if (b_err) err_r[b_ticket] <= 1'b1;
        if (b_both) busy_r[b_ticket] <= 1'b0;
      end
    end
  end

  assign o_idle = !job_valid_r && (busy_r == '0) && !aw_valid_r && !pipe_valid_r && !o_w_valid;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FJ_ASSERT
  a_aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_aw_valid && !i_aw_ready) |=> (o_aw_valid && $stable(
      o_aw
  )))
  else $error("fj_copier_mwr: AW changed before its handshake");

  a_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_w_valid && !i_w_ready) |=> (o_w_valid && $stable(
      o_w
  )))
  else $error("fj_copier_mwr: W changed before its handshake");

  a_b_ticket :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_b_valid && !busy_r[b_ticket]))
  else $error("fj_copier_mwr: B for a ticket not in flight");

  a_b_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_b_valid && (b_tag ? got_tag_r[b_ticket] : got_data_r[b_ticket])))
  else $error("fj_copier_mwr: second B for one burst");

  a_w_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(pipe_valid_r && (wq_count == 2'd2) && !wq_pop))
  else $error("fj_copier_mwr: write data queue overflow");
`endif

endmodule
