// =============================================================================
// fj_commit_mux.sv : MRAM client merge for the commit cluster
// =============================================================================

module fj_commit_mux
  import fj_cpr_pkg::*;
#(
    parameter int unsigned N = 3
) (
    input logic i_clk,
    input logic i_rst_n,

    // Sub-clients, numbered by IID[5:4]
    input  logic   [N-1:0] i_aw_valid,
    output logic   [N-1:0] o_aw_ready,
    input  mem_a_t [N-1:0] i_aw,
    input  logic   [N-1:0] i_w_valid,
    output logic   [N-1:0] o_w_ready,
    input  mem_w_t [N-1:0] i_w,
    output logic   [N-1:0] o_b_valid,
    input  logic   [N-1:0] i_ar_valid,
    output logic   [N-1:0] o_ar_ready,
    input  mem_a_t [N-1:0] i_ar,
    output logic   [N-1:0] o_r_valid,

    // Merged client
    output logic   o_aw_valid,
    input  logic   i_aw_ready,
    output mem_a_t o_aw,
    output logic   o_w_valid,
    input  logic   i_w_ready,
    output mem_w_t o_w,
    input  logic   i_b_valid,
    input  mem_b_t i_b,
    output logic   o_ar_valid,
    input  logic   i_ar_ready,
    output mem_a_t o_ar,
    input  logic   i_r_valid,
    input  mem_r_t i_r
);

  localparam int unsigned IDX_W = 2;
  localparam int unsigned ORDER_DEPTH = 4;

  // ---------------------------------------------------------------------------
  // AW
  // ---------------------------------------------------------------------------
  // A presented AW stays locked to its client until taken
  logic             aw_lock_r;
  logic [IDX_W-1:0] aw_lock_idx_r;
  logic [IDX_W-1:0] aw_sel;
  logic             aw_any;
  logic             order_room;
  logic             aw_take;

  always_comb begin
    aw_any = 1'b0;
    aw_sel = '0;
    if (aw_lock_r) begin
      aw_any = 1'b1;
      aw_sel = aw_lock_idx_r;
    end else begin
      for (int c = N - 1; c >= 0; c--) begin
        if (i_aw_valid[c]) begin
          aw_any = 1'b1;
          aw_sel = IDX_W'(c);
        end
      end
    end
  end

  assign o_aw_valid = aw_any && order_room;
  assign aw_take = o_aw_valid && i_aw_ready;

  always_comb begin
    o_aw               = i_aw[aw_sel];
    o_aw.id            = {aw_sel, i_aw[aw_sel].id[3:0]};
    o_aw_ready         = '0;
    o_aw_ready[aw_sel] = aw_take;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_lock_r     <= 1'b0;
      aw_lock_idx_r <= '0;
    end else begin
      aw_lock_r <= o_aw_valid && !i_aw_ready;
      if (o_aw_valid) aw_lock_idx_r <= aw_sel;
    end
  end

  // ---------------------------------------------------------------------------
  // W in AW order
  // ---------------------------------------------------------------------------
  logic             w_head_valid;
  logic [IDX_W-1:0] w_owner;
  logic             w_take;

  /* verilator lint_off PINCONNECTEMPTY */
  fj_fifo #(
      .WIDTH(IDX_W),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(aw_take),
      .o_ready(order_room),
      .i_data (aw_sel),
      .o_valid(w_head_valid),
      .i_ready(w_take && i_w[w_owner].last),
      .o_data (w_owner),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign o_w_valid = w_head_valid && i_w_valid[w_owner];
  assign o_w = i_w[w_owner];
  assign w_take = o_w_valid && i_w_ready;

  always_comb begin
    o_w_ready = '0;
    o_w_ready[w_owner] = w_head_valid && i_w_ready;
  end

  // ---------------------------------------------------------------------------
  // AR
  // ---------------------------------------------------------------------------
  logic             ar_lock_r;
  logic [IDX_W-1:0] ar_lock_idx_r;
  logic [IDX_W-1:0] ar_sel;
  logic             ar_any;

  always_comb begin
    ar_any = 1'b0;
    ar_sel = '0;
    if (ar_lock_r) begin
      ar_any = 1'b1;
      ar_sel = ar_lock_idx_r;
    end else begin
      for (int c = N - 1; c >= 0; c--) begin
        if (i_ar_valid[c]) begin
          ar_any = 1'b1;
          ar_sel = IDX_W'(c);
        end
      end
    end
  end

  assign o_ar_valid = ar_any;

  always_comb begin
    o_ar               = i_ar[ar_sel];
    o_ar.id            = {ar_sel, i_ar[ar_sel].id[3:0]};
    o_ar_ready         = '0;
    o_ar_ready[ar_sel] = i_ar_ready;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_lock_r     <= 1'b0;
      ar_lock_idx_r <= '0;
    end else begin
      ar_lock_r <= o_ar_valid && !i_ar_ready;
      if (o_ar_valid) ar_lock_idx_r <= ar_sel;
    end
  end

  // ---------------------------------------------------------------------------
  // Responses by IID[5:4]
  // ---------------------------------------------------------------------------
  for (genvar c = 0; c < N; c++) begin : g_resp
    assign o_b_valid[c] = i_b_valid && (i_b.id[5:4] == IDX_W'(c));
    assign o_r_valid[c] = i_r_valid && (i_r.id[5:4] == IDX_W'(c));
  end

  // Only the routing bits of the responses are used here
  logic unused_inputs;

  assign unused_inputs = ^{i_b.id[3:0], i_b.resp, i_r.id[3:0], i_r.data, i_r.resp, i_r.last};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FJ_ASSERT
  a_aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_aw_valid && !i_aw_ready) |=> (o_aw_valid && $stable(
      o_aw
  )))
  else $error("fj_commit_mux: AW changed while stalled");

  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_ar_valid && !i_ar_ready) |=> (o_ar_valid && $stable(
      o_ar
  )))
  else $error("fj_commit_mux: AR changed while stalled");

  a_b_routed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_b_valid |-> $onehot(o_b_valid))
  else $error("fj_commit_mux: B for no client");

  a_r_routed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_r_valid |-> $onehot(o_r_valid))
  else $error("fj_commit_mux: R for no client");
`endif

endmodule
