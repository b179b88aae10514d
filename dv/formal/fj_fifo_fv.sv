// =============================================================================
// fj_fifo_fv.sv : formal properties of fj_fifo
// =============================================================================

module fj_fifo_fv #(
    parameter  int unsigned WIDTH   = 4,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_valid,
    input logic [WIDTH-1:0] i_data,
    input logic             i_ready,
    input logic             i_pick
);

  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);

  logic               o_ready;
  logic               o_valid;
  logic [  WIDTH-1:0] o_data;
  logic [COUNT_W-1:0] o_count;
  logic               push;
  logic               pop;

  fj_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .o_ready(o_ready),
      .i_data (i_data),
      .o_valid(o_valid),
      .i_ready(i_ready),
      .o_data (o_data),
      .o_count(o_count)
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
  // i_pick chooses an accepted item, which is then followed through the
  // queue by the number of items still ahead of it.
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
      ahead_r <= o_count - COUNT_W'(pop);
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

  // Induction aids on the storage and pointers
  logic [  WIDTH-1:0] item_slot;
  logic [COUNT_W-1:0] ptr_span;

  assign item_slot = u_fifo.store[(int'(u_fifo.rd_ptr_r)+int'(ahead_r))%DEPTH];
  assign ptr_span  = COUNT_W'((int'(u_fifo.wr_ptr_r) + DEPTH - int'(u_fifo.rd_ptr_r)) % DEPTH);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FORMAL
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  a_count_model :
  assert property (@(posedge i_clk) !i_rst_n || (o_count == model_count_r));
  a_count_bound :
  assert property (@(posedge i_clk) !i_rst_n || (o_count <= FULL_COUNT));
  a_full_refuses :
  assert property (@(posedge i_clk) !i_rst_n || (o_ready == (o_count != FULL_COUNT)));
  a_valid_count :
  assert property (@(posedge i_clk) !i_rst_n || (o_valid == (o_count != '0)));
  a_item_inside :
  assert property (@(posedge i_clk) !i_rst_n || (track_r != TRACK_INSIDE) || (ahead_r < o_count));
  a_item_order :
  assert property (@(posedge i_clk) !i_rst_n || !track_leave || (o_data == item_r));
  a_item_stored :
  assert property (@(posedge i_clk) !i_rst_n || (track_r != TRACK_INSIDE) || (item_slot == item_r));
  a_ptr_range :
  assert property (@(posedge i_clk) !i_rst_n || (int'(u_fifo.wr_ptr_r) < DEPTH && int'(u_fifo.rd_ptr_r) < DEPTH));
  a_ptr_span :
  assert property (@(posedge i_clk) !i_rst_n || (ptr_span == COUNT_W'(int'(o_count) % DEPTH)));

  c_item_left :
  cover property (@(posedge i_clk) i_rst_n && track_leave && (ahead_r == '0) && (o_count == FULL_COUNT));
`else
  a_count_model :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_count == model_count_r)
  else $error("fj_fifo_fv: count differs from handshakes");

  a_full_refuses :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_count == FULL_COUNT) |-> !o_ready)
  else $error("fj_fifo_fv: ready when full");

  a_valid_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == (o_count != '0))
  else $error("fj_fifo_fv: valid differs from count");

  a_count_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (push && !pop) |=> (o_count == $past(
      o_count
  ) + 1'b1))
  else $error("fj_fifo_fv: push not counted");

  a_item_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (track_r == TRACK_INSIDE) |-> (o_valid && ahead_r < o_count))
  else $error("fj_fifo_fv: tracked item lost");

  a_item_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) track_leave |-> (o_data == item_r))
  else $error("fj_fifo_fv: tracked item out of order");

  a_item_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) track_leave |=> (track_r == TRACK_LEFT))
  else $error("fj_fifo_fv: tracked item left twice");
`endif

endmodule
