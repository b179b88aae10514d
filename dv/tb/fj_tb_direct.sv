// =============================================================================
// fj_tb_direct.sv : L2 master wired straight to a DRAM model
// =============================================================================

module fj_tb_direct (
    input logic clk,
    input logic rst_n
);

  logic awvalid, awready, wvalid, wready, bvalid, bready;
  logic arvalid, arready, rvalid, rready, wlast, rlast;
  logic [5:0] awid, bid, arid, rid;
  logic [35:0] awaddr, araddr;
  logic [7:0] awlen, arlen;
  logic [2:0] awsize, arsize;
  logic [1:0] awburst, arburst, bresp, rresp;
  logic [127:0] wdata, rdata;
  logic [15:0] wstrb;
  logic [7:0] m_bid, m_rid;
  logic ack;

  assign bid = m_bid[5:0];
  assign rid = m_rid[5:0];

  fj_axi_l2_master #(
      .ID_W(6),
      .SALT(12)
  ) u_l2 (
      .clk         (clk),
      .rst_n       (rst_n),
      .awvalid     (awvalid),
      .awready     (awready),
      .awid        (awid),
      .awaddr      (awaddr),
      .awlen       (awlen),
      .awsize      (awsize),
      .awburst     (awburst),
      .wvalid      (wvalid),
      .wready      (wready),
      .wdata       (wdata),
      .wstrb       (wstrb),
      .wlast       (wlast),
      .bvalid      (bvalid),
      .bready      (bready),
      .bid         (bid),
      .bresp       (bresp),
      .arvalid     (arvalid),
      .arready     (arready),
      .arid        (arid),
      .araddr      (araddr),
      .arlen       (arlen),
      .arsize      (arsize),
      .arburst     (arburst),
      .rvalid      (rvalid),
      .rready      (rready),
      .rid         (rid),
      .rdata       (rdata),
      .rresp       (rresp),
      .rlast       (rlast),
      .quiesce_req (1'b0),
      .quiesce_mode(1'b0),
      .quiesce_ack (ack)
  );

  fj_axi_mem #(
      .ADDR_W(36),
      .WIN_W (16),
      .SALT  (13)
  ) u_dram (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(awvalid),
      .awready(awready),
      .awid   ({2'b00, awid}),
      .awaddr (awaddr),
      .awlen  (awlen),
      .awsize (awsize),
      .awburst(awburst),
      .wvalid (wvalid),
      .wready (wready),
      .wdata  (wdata),
      .wstrb  (wstrb),
      .wlast  (wlast),
      .bvalid (bvalid),
      .bready (bready),
      .bid    (m_bid),
      .bresp  (bresp),
      .arvalid(arvalid),
      .arready(arready),
      .arid   ({2'b00, arid}),
      .araddr (araddr),
      .arlen  (arlen),
      .arsize (arsize),
      .arburst(arburst),
      .rvalid (rvalid),
      .rready (rready),
      .rid    (m_rid),
      .rdata  (rdata),
      .rresp  (rresp),
      .rlast  (rlast)
  );

endmodule
