// =============================================================================
// fj_commit_node_wr.sv : node mover beat store and MRAM writes
// =============================================================================

module fj_commit_node_wr
  import fj_cpr_pkg::*;
#(
    parameter int unsigned DATA_DEPTH = 128,
    parameter int unsigned HEADERS    = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // Node beats, the last one flagged in the top bit
    input  logic         i_beat_valid,
    input  logic [128:0] i_beat,
    output logic         o_beat_pop,
    output logic         o_beat_double,
    output logic         o_init_done,

    // Header and addresses of each finished node
    input  logic  i_node_valid,
    input  beat_t i_hdr,
    input  ma_t   i_node_addr,
    input  ma_t   i_hdr_addr,
    input  logic  i_int,
    output logic  o_hdr_pop,
    output logic  o_idle,

    // MRAM write client
    output logic   o_mram_aw_valid,
    input  logic   i_mram_aw_ready,
    output mem_a_t o_mram_aw,
    output logic   o_mram_w_valid,
    input  logic   i_mram_w_ready,
    output mem_w_t o_mram_w,
    input  logic   i_mram_b_valid
);

  localparam int unsigned DATA_PTR_W = $clog2(DATA_DEPTH);
  localparam int unsigned CREDIT_W = $clog2(DATA_DEPTH + 1);
  localparam int unsigned OUT_W = 8;
  localparam int unsigned OUTQ_DEPTH = 3;

  typedef struct packed {
    ma_t        node_addr;
    logic [7:0] len;
    ma_t        hdr_addr;
  } wr_task_t;

  // ---------------------------------------------------------------------------
  // Beat store
  // ---------------------------------------------------------------------------
  logic [DATA_PTR_W-1:0] store_wr_r;
  logic [DATA_PTR_W-1:0] store_rd_r;
  logic [  CREDIT_W-1:0] store_count_r;
  logic                  store_rd_en;
  logic                  out_pend_r;
  logic [         128:0] store_rdata;
  logic                  store_double;
  logic                  beat_valid;
  logic [         128:0] beat_r;
  logic [           1:0] outq_count;

  // A read is started only when the output queue has room for it on arrival
  assign store_rd_en = (store_count_r != '0) && ({1'b0, outq_count} + 3'(out_pend_r) < 3'(OUTQ_DEPTH));

  // Scrubbing is not used, a beat lives a few cycles
  /* verilator lint_off PINCONNECTEMPTY */
  fj_ram_1r1w #(
      .DATA_W(129),
      .DEPTH (DATA_DEPTH)
  ) u_store (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_wr_en       (i_beat_valid),
      .i_wr_addr     (store_wr_r),
      .i_wdata       (i_beat),
      .i_rd_en       (store_rd_en),
      .i_rd_addr     (store_rd_r),
      .o_rdata       (store_rdata),
      .o_rdata_raw   (),
      .o_rd_single   (),
      .o_rd_double   (store_double),
      .o_init_done   (o_init_done),
      .i_scrub_tick  (1'b0),
      .o_scrub_corr  (),
      .o_scrub_uncorr()
  );

  fj_fifo #(
      .WIDTH(129),
      .DEPTH(OUTQ_DEPTH)
  ) u_outq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(out_pend_r),
      .o_ready(),
      .i_data (store_rdata),
      .o_valid(beat_valid),
      .i_ready(o_beat_pop),
      .o_data (beat_r),
      .o_count(outq_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      store_wr_r    <= '0;
      store_rd_r    <= '0;
      store_count_r <= '0;
      out_pend_r    <= 1'b0;
    end else begin
      if (i_beat_valid) store_wr_r <= store_wr_r + 1'b1;
      if (store_rd_en) store_rd_r <= store_rd_r + 1'b1;
      store_count_r <= store_count_r + CREDIT_W'(i_beat_valid) - CREDIT_W'(store_rd_en);
      out_pend_r    <= store_rd_en;
    end
  end

  assign o_beat_double = out_pend_r && store_double;

  // ---------------------------------------------------------------------------
  // Headers and write tasks
  // ---------------------------------------------------------------------------
  logic     hdr_valid;
  beat_t    hdr_out;
  wr_task_t wr_task;
  wr_task_t aw_task;
  logic     aw_task_valid;
  logic     aw_hdr_r;
  logic     aw_take;

  assign wr_task.node_addr = i_node_addr;
  assign wr_task.hdr_addr = i_hdr_addr;
  assign wr_task.len = i_int ? 8'(INT_SECTORS - 1) : 8'(LEAF_SECTORS - 1);

  /* verilator lint_off PINCONNECTEMPTY */
  fj_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(HEADERS)
  ) u_headers (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_node_valid),
      .o_ready(),
      .i_data (i_hdr),
      .o_valid(hdr_valid),
      .i_ready(o_hdr_pop),
      .o_data (hdr_out),
      .o_count()
  );

  fj_fifo #(
      .WIDTH($bits(wr_task_t)),
      .DEPTH(HEADERS)
  ) u_writes (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_node_valid),
      .o_ready(),
      .i_data (wr_task),
      .o_valid(aw_task_valid),
      .i_ready(aw_take && aw_hdr_r),
      .o_data (aw_task),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // MRAM writes
  // ---------------------------------------------------------------------------
  logic             w_hdr_r;
  logic [OUT_W-1:0] out_r;

  // Every node burst is followed by its header burst
  assign o_mram_aw_valid = aw_task_valid && (out_r != '1);
  assign o_mram_aw.addr = PA_W'(aw_hdr_r ? aw_task.hdr_addr : aw_task.node_addr);
  assign o_mram_aw.len = aw_hdr_r ? 8'd0 : aw_task.len;
  assign o_mram_aw.id = '0;
  assign aw_take = o_mram_aw_valid && i_mram_aw_ready;

  assign o_mram_w_valid = w_hdr_r ? hdr_valid : beat_valid;
  assign o_mram_w.data = w_hdr_r ? hdr_out : beat_r[127:0];
  assign o_mram_w.strb = '1;
  assign o_mram_w.last = w_hdr_r ? 1'b1 : beat_r[128];
  assign o_beat_pop = !w_hdr_r && beat_valid && i_mram_w_ready;
  assign o_hdr_pop = w_hdr_r && hdr_valid && i_mram_w_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_hdr_r <= 1'b0;
      w_hdr_r  <= 1'b0;
      out_r    <= '0;
    end else begin
      if (aw_take) aw_hdr_r <= !aw_hdr_r;
      if (o_beat_pop && beat_r[128]) w_hdr_r <= 1'b1;
      else if (o_hdr_pop) w_hdr_r <= 1'b0;
      out_r <= out_r + OUT_W'(aw_take) - OUT_W'(i_mram_b_valid);
    end
  end

  assign o_idle = (store_count_r == '0) && !out_pend_r && !beat_valid && !hdr_valid && !aw_task_valid &&
      (out_r == '0) && !w_hdr_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FJ_ASSERT
  a_store_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) store_count_r <= CREDIT_W'(DATA_DEPTH))
  else $error("fj_commit_node_wr: beat store overflow");

  a_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mram_b_valid |-> (out_r != '0))
  else $error("fj_commit_node_wr: B with no write open");

  a_aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_mram_aw_valid && !i_mram_aw_ready) |=> (o_mram_aw_valid && $stable(
      o_mram_aw
  )))
  else $error("fj_commit_node_wr: MRAM AW changed while stalled");

  a_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_mram_w_valid && !i_mram_w_ready) |=> (o_mram_w_valid && $stable(
      o_mram_w
  )))
  else $error("fj_commit_node_wr: MRAM W changed while stalled");
`endif

endmodule
