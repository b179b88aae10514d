// =============================================================================
// fj_skid_fv.sv : formal properties of fj_skid
// =============================================================================

module fj_skid_fv #(
    parameter int unsigned WIDTH = 4
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_valid,
    input logic [WIDTH-1:0] i_data,
    input logic             i_ready,
    input logic             i_pick
);

  localparam int unsigned COUNT_W = 2;
  localparam logic [COUNT_W-1:0] FULL_COUNT = 2'd2;

  logic             o_ready;
  logic             o_valid;
  logic [WIDTH-1:0] o_data;
  logic             push;
  logic             pop;

  fj_skid #(
      .WIDTH(WIDTH)
  ) u_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .o_ready(o_ready),
      .i_data (i_data),
      .o_valid(o_valid),
      .i_ready(i_ready),
      .o_data (o_data)
  );

  assign push = i_valid && o_ready;
  assign pop  = o_valid && i_ready;

  // ---------------------------------------------------------------------------
  // Occupancy model
  // ---------------------------------------------------------------------------
  logic [COUNT_W-1:0] model_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) model_count_r <= '0;
    else if (push && !pop) model_count_r <= model_count_r + 1'b1;
    else if (pop && !push) model_count_r <= model_count_r - 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Tracked item
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    TRACK_IDLE,
    TRACK_INSIDE,
    TRACK_LEFT
  } track_t;

  track_t               track_r;
  logic   [COUNT_W-1:0] ahead_r;
  logic   [  WIDTH-1:0] item_r;
  logic                 track_enter;
  logic                 track_leave;

  assign track_enter = push && i_pick && (track_r == TRACK_IDLE);
  assign track_leave = pop && (track_r == TRACK_INSIDE) && (ahead_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_r <= TRACK_IDLE;
      ahead_r <= '0;
    end else if (track_enter) begin
      track_r <= TRACK_INSIDE;
      ahead_r <= model_count_r - COUNT_W'(pop);
    end else if (pop && (track_r == TRACK_INSIDE)) begin
      if (ahead_r == '0) track_r <= TRACK_LEFT;
      else ahead_r <= ahead_r - 1'b1;
    end else if (track_r == TRACK_LEFT) begin
      track_r <= TRACK_IDLE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (track_enter) item_r <= i_data;
  end

  // Stall history
  logic             stall_r;
  logic [WIDTH-1:0] stall_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) stall_r <= 1'b0;
    else stall_r <= o_valid && !i_ready;
  end

  always_ff @(posedge i_clk) begin
    stall_data_r <= o_data;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FORMAL
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  a_count_bound :
  assert property (@(posedge i_clk) !i_rst_n || (model_count_r <= FULL_COUNT));
  a_valid_count :
  assert property (@(posedge i_clk) !i_rst_n || (o_valid == (model_count_r != '0)));
  a_ready_count :
  assert property (@(posedge i_clk) !i_rst_n || (o_ready == (model_count_r != FULL_COUNT)));
  a_item_inside :
  assert property (@(posedge i_clk) !i_rst_n || (track_r != TRACK_INSIDE) || (ahead_r < model_count_r));
  a_item_order :
  assert property (@(posedge i_clk) !i_rst_n || !track_leave || (o_data == item_r));
  a_out_held :
  assert property (@(posedge i_clk) !i_rst_n || !stall_r || (o_valid && o_data == stall_data_r));

  // Induction aid on the skid entry
  a_item_stored :
  assert property (@(posedge i_clk) !i_rst_n || (track_r != TRACK_INSIDE) ||
      (ahead_r == '0 ? o_data == item_r : u_skid.skid_data_r == item_r));

  c_item_skid :
  cover property (@(posedge i_clk) i_rst_n && track_leave && $past(ahead_r != '0));
`else
  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) model_count_r <= FULL_COUNT)
  else $error("fj_skid_fv: more than two entries");

  a_valid_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == (model_count_r != '0))
  else $error("fj_skid_fv: valid differs from occupancy");

  a_ready_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (model_count_r == FULL_COUNT) |-> !o_ready)
  else $error("fj_skid_fv: ready when full");

  a_item_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (track_r == TRACK_INSIDE) |-> (o_valid && ahead_r < model_count_r))
  else $error("fj_skid_fv: tracked item lost");

  a_item_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) track_leave |-> (o_data == item_r))
  else $error("fj_skid_fv: tracked item out of order");

  a_out_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_valid && !i_ready) |=> (o_valid && $stable(
      o_data
  )))
  else $error("fj_skid_fv: output changed while stalled");
`endif

endmodule
