// =============================================================================
// fj_mem_port.sv : AXI4 memory master with client arbitration and guard
// =============================================================================

module fj_mem_port
  import fj_cpr_pkg::*;
#(
    parameter int unsigned N_CLIENTS = 4,
    parameter int unsigned ADDR_W    = 36
) (
    input logic i_clk,
    input logic i_rst_n,

    // Clients
    input  logic   [N_CLIENTS-1:0] i_c_aw_valid,
    output logic   [N_CLIENTS-1:0] o_c_aw_ready,
    input  mem_a_t [N_CLIENTS-1:0] i_c_aw,
    input  logic   [N_CLIENTS-1:0] i_c_aw_bg,
    output logic   [N_CLIENTS-1:0] o_c_aw_sel,
    input  logic   [N_CLIENTS-1:0] i_c_w_valid,
    output logic   [N_CLIENTS-1:0] o_c_w_ready,
    input  mem_w_t [N_CLIENTS-1:0] i_c_w,
    output logic   [N_CLIENTS-1:0] o_c_b_valid,
    output mem_b_t                 o_c_b,
    input  logic   [N_CLIENTS-1:0] i_c_ar_valid,
    output logic   [N_CLIENTS-1:0] o_c_ar_ready,
    input  mem_a_t [N_CLIENTS-1:0] i_c_ar,
    input  logic   [N_CLIENTS-1:0] i_c_ar_bg,
    output logic   [N_CLIENTS-1:0] o_c_r_valid,
    output mem_r_t                 o_c_r,

    // Background write hold
    input logic i_bg_aw_hold,

    // AXI4 master
    output logic               o_m_awvalid,
    input  logic               i_m_awready,
    output logic  [M_ID_W-1:0] o_m_awid,
    output logic  [ADDR_W-1:0] o_m_awaddr,
    output logic  [       7:0] o_m_awlen,
    output logic  [       2:0] o_m_awsize,
    output logic  [       1:0] o_m_awburst,
    output logic               o_m_wvalid,
    input  logic               i_m_wready,
    output beat_t              o_m_wdata,
    output strb_t              o_m_wstrb,
    output logic               o_m_wlast,
    input  logic               i_m_bvalid,
    output logic               o_m_bready,
    input  logic  [M_ID_W-1:0] i_m_bid,
    input  logic  [       1:0] i_m_bresp,
    output logic               o_m_arvalid,
    input  logic               i_m_arready,
    output logic  [M_ID_W-1:0] o_m_arid,
    output logic  [ADDR_W-1:0] o_m_araddr,
    output logic  [       7:0] o_m_arlen,
    output logic  [       2:0] o_m_arsize,
    output logic  [       1:0] o_m_arburst,
    input  logic               i_m_rvalid,
    output logic               o_m_rready,
    input  logic  [M_ID_W-1:0] i_m_rid,
    input  beat_t              i_m_rdata,
    input  logic  [       1:0] i_m_rresp,
    input  logic               i_m_rlast,

    // Region guard
    input  logic    [N_CLIENTS-1:0]                  i_guard_en,
    input  region_t [N_CLIENTS-1:0][NUM_REGIONS-1:0] i_guard_win,
    output logic                                     o_guard_hit,
    output logic    [    SRC_W-1:0]                  o_guard_client,
    output pa_t                                      o_guard_addr
);

  // ---------------------------------------------------------------------------
  // Response ready
  // ---------------------------------------------------------------------------
  // Responses are always taken outside reset, from the first cycle after it
  assign o_m_bready = i_rst_n;
  assign o_m_rready = i_rst_n;

  // ---------------------------------------------------------------------------
  // Write channels
  // ---------------------------------------------------------------------------
  fj_mem_port_wr #(
      .N_CLIENTS(N_CLIENTS),
      .ADDR_W   (ADDR_W)
  ) u_wr (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_c_aw_valid  (i_c_aw_valid),
      .o_c_aw_ready  (o_c_aw_ready),
      .i_c_aw        (i_c_aw),
      .i_c_aw_bg     (i_c_aw_bg),
      .o_c_aw_sel    (o_c_aw_sel),
      .i_c_w_valid   (i_c_w_valid),
      .o_c_w_ready   (o_c_w_ready),
      .i_c_w         (i_c_w),
      .o_c_b_valid   (o_c_b_valid),
      .o_c_b         (o_c_b),
      .i_bg_aw_hold  (i_bg_aw_hold),
      .o_m_awvalid   (o_m_awvalid),
      .i_m_awready   (i_m_awready),
      .o_m_awid      (o_m_awid),
      .o_m_awaddr    (o_m_awaddr),
      .o_m_awlen     (o_m_awlen),
      .o_m_awsize    (o_m_awsize),
      .o_m_awburst   (o_m_awburst),
      .o_m_wvalid    (o_m_wvalid),
      .i_m_wready    (i_m_wready),
      .o_m_wdata     (o_m_wdata),
      .o_m_wstrb     (o_m_wstrb),
      .o_m_wlast     (o_m_wlast),
      .i_m_bvalid    (i_m_bvalid),
      .i_m_bid       (i_m_bid),
      .i_m_bresp     (i_m_bresp),
      .i_guard_en    (i_guard_en),
      .i_guard_win   (i_guard_win),
      .o_guard_hit   (o_guard_hit),
      .o_guard_client(o_guard_client),
      .o_guard_addr  (o_guard_addr)
  );

  // ---------------------------------------------------------------------------
  // Read channels
  // ---------------------------------------------------------------------------
  fj_mem_port_rd #(
      .N_CLIENTS(N_CLIENTS),
      .ADDR_W   (ADDR_W)
  ) u_rd (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_c_ar_valid(i_c_ar_valid),
      .o_c_ar_ready(o_c_ar_ready),
      .i_c_ar      (i_c_ar),
      .i_c_ar_bg   (i_c_ar_bg),
      .o_c_r_valid (o_c_r_valid),
      .o_c_r       (o_c_r),
      .o_m_arvalid (o_m_arvalid),
      .i_m_arready (i_m_arready),
      .o_m_arid    (o_m_arid),
      .o_m_araddr  (o_m_araddr),
      .o_m_arlen   (o_m_arlen),
      .o_m_arsize  (o_m_arsize),
      .o_m_arburst (o_m_arburst),
      .i_m_rvalid  (i_m_rvalid),
      .i_m_rid     (i_m_rid),
      .i_m_rdata   (i_m_rdata),
      .i_m_rresp   (i_m_rresp),
      .i_m_rlast   (i_m_rlast)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FJ_ASSERT
  a_ready_out_of_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> (!o_m_bready && !o_m_rready))
  else $error("fj_mem_port: response ready in reset");

  a_handshake_out_of_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> (!o_m_awvalid && !o_m_wvalid && !o_m_arvalid && o_c_b_valid == '0 && o_c_r_valid == '0 &&
      o_c_aw_ready == '0 && o_c_w_ready == '0 && o_c_ar_ready == '0))
  else $error("fj_mem_port: handshake signal active after reset");
`endif

endmodule
