// =============================================================================
// tb_top.sv : top-level testbench
// =============================================================================

`timescale 1ns / 1ps

module tb_top #(
    parameter int REDO_EN         = 1,
    parameter int CONSOLIDATOR_EN = 1
);
  import fj_tb_pkg::*;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Nets
  // ---------------------------------------------------------------------------
  logic s_awvalid, s_awready, s_wvalid, s_wready, s_bvalid, s_bready;
  logic s_arvalid, s_arready, s_rvalid, s_rready, s_wlast, s_rlast;
  logic [5:0] s_awid, s_bid, s_arid, s_rid;
  logic [35:0] s_awaddr, s_araddr;
  logic [7:0] s_awlen, s_arlen;
  logic [2:0] s_awsize, s_arsize;
  logic [1:0] s_awburst, s_arburst, s_bresp, s_rresp;
  logic [127:0] s_wdata, s_rdata;
  logic [15:0] s_wstrb;

  logic d_awvalid, d_awready, d_wvalid, d_wready, d_bvalid, d_bready;
  logic d_arvalid, d_arready, d_rvalid, d_rready, d_wlast, d_rlast;
  logic [7:0] d_awid, d_bid, d_arid, d_rid;
  logic [35:0] d_awaddr, d_araddr;
  logic [7:0] d_awlen, d_arlen;
  logic [2:0] d_awsize, d_arsize;
  logic [1:0] d_awburst, d_arburst, d_bresp, d_rresp;
  logic [127:0] d_wdata, d_rdata;
  logic [15:0] d_wstrb;

  logic m_awvalid, m_awready, m_wvalid, m_wready, m_bvalid, m_bready;
  logic m_arvalid, m_arready, m_rvalid, m_rready, m_wlast, m_rlast;
  logic [7:0] m_awid, m_bid, m_arid, m_rid;
  logic [29:0] m_awaddr, m_araddr;
  logic [7:0] m_awlen, m_arlen;
  logic [2:0] m_awsize, m_arsize;
  logic [1:0] m_awburst, m_arburst, m_bresp, m_rresp;
  logic [127:0] m_wdata, m_rdata;
  logic [15:0] m_wstrb;

  // A superblock AW can be kept from the MRAM, so that a reset lands before it
  bit   mram_block_sb;
  logic m_awvalid_mem, m_awready_dut, m_sb_blocked;
  assign m_sb_blocked  = mram_block_sb && m_awaddr < 30'(MR_SB_END);
  assign m_awvalid_mem = m_awvalid && !m_sb_blocked;
  assign m_awready_dut = m_awready && !m_sb_blocked;

  logic hint_valid, hint_ready;
  logic [35:0] hint_addr;
  logic quiesce_req, quiesce_mode;
  wire         quiesce_ack;
  logic [15:0] err_valid;
  logic [31:0] err_class;
  logic psel, penable, pwrite, pready, pslverr;
  logic [11:0] paddr;
  logic [31:0] pwdata, prdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic       irq;

  // ---------------------------------------------------------------------------
  // Models
  // ---------------------------------------------------------------------------
  fj_axi_l2_master #(
      .ID_W(6),
      .SALT(2)
  ) u_l2 (
      .clk         (clk),
      .rst_n       (rst_n),
      .awvalid     (s_awvalid),
      .awready     (s_awready),
      .awid        (s_awid),
      .awaddr      (s_awaddr),
      .awlen       (s_awlen),
      .awsize      (s_awsize),
      .awburst     (s_awburst),
      .wvalid      (s_wvalid),
      .wready      (s_wready),
      .wdata       (s_wdata),
      .wstrb       (s_wstrb),
      .wlast       (s_wlast),
      .bvalid      (s_bvalid),
      .bready      (s_bready),
      .bid         (s_bid),
      .bresp       (s_bresp),
      .arvalid     (s_arvalid),
      .arready     (s_arready),
      .arid        (s_arid),
      .araddr      (s_araddr),
      .arlen       (s_arlen),
      .arsize      (s_arsize),
      .arburst     (s_arburst),
      .rvalid      (s_rvalid),
      .rready      (s_rready),
      .rid         (s_rid),
      .rdata       (s_rdata),
      .rresp       (s_rresp),
      .rlast       (s_rlast),
      .quiesce_req (quiesce_req),
      .quiesce_mode(quiesce_mode),
      .quiesce_ack (quiesce_ack)
  );

  fj_hint_driver u_hint (
      .clk       (clk),
      .rst_n     (rst_n),
      .hint_valid(hint_valid),
      .hint_ready(hint_ready),
      .hint_addr (hint_addr)
  );

  fj_apb_driver u_apb (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .pready (pready),
      .prdata (prdata),
      .pslverr(pslverr)
  );

  fj_err_driver u_err (
      .clk      (clk),
      .err_valid(err_valid),
      .err_class(err_class)
  );

  fj_axi_mem #(
      .ADDR_W(36),
      .WIN_W (DRAM_WIN_BEATS_W),
      .SALT  (3)
  ) u_dram (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(d_awvalid),
      .awready(d_awready),
      .awid   (d_awid),
      .awaddr (d_awaddr),
      .awlen  (d_awlen),
      .awsize (d_awsize),
      .awburst(d_awburst),
      .wvalid (d_wvalid),
      .wready (d_wready),
      .wdata  (d_wdata),
      .wstrb  (d_wstrb),
      .wlast  (d_wlast),
      .bvalid (d_bvalid),
      .bready (d_bready),
      .bid    (d_bid),
      .bresp  (d_bresp),
      .arvalid(d_arvalid),
      .arready(d_arready),
      .arid   (d_arid),
      .araddr (d_araddr),
      .arlen  (d_arlen),
      .arsize (d_arsize),
      .arburst(d_arburst),
      .rvalid (d_rvalid),
      .rready (d_rready),
      .rid    (d_rid),
      .rdata  (d_rdata),
      .rresp  (d_rresp),
      .rlast  (d_rlast)
  );

  fj_axi_mem #(
      .ADDR_W(30),
      .WIN_W (4),
      .SALT  (4),
      .SPARSE(1)
  ) u_mram (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(m_awvalid_mem),
      .awready(m_awready),
      .awid   (m_awid),
      .awaddr (m_awaddr),
      .awlen  (m_awlen),
      .awsize (m_awsize),
      .awburst(m_awburst),
      .wvalid (m_wvalid),
      .wready (m_wready),
      .wdata  (m_wdata),
      .wstrb  (m_wstrb),
      .wlast  (m_wlast),
      .bvalid (m_bvalid),
      .bready (m_bready),
      .bid    (m_bid),
      .bresp  (m_bresp),
      .arvalid(m_arvalid),
      .arready(m_arready),
      .arid   (m_arid),
      .araddr (m_araddr),
      .arlen  (m_arlen),
      .arsize (m_arsize),
      .arburst(m_arburst),
      .rvalid (m_rvalid),
      .rready (m_rready),
      .rid    (m_rid),
      .rdata  (m_rdata),
      .rresp  (m_rresp),
      .rlast  (m_rlast)
  );

  fj_ref_model #(
      .ID_W   (6),
      .REDO_EN(REDO_EN)
  ) u_ref (
      .clk         (clk),
      .rst_n       (rst_n),
      .awvalid     (s_awvalid),
      .awready     (s_awready),
      .awid        (s_awid),
      .awaddr      (s_awaddr),
      .awlen       (s_awlen),
      .awsize      (s_awsize),
      .awburst     (s_awburst),
      .wvalid      (s_wvalid),
      .wready      (s_wready),
      .wdata       (s_wdata),
      .wstrb       (s_wstrb),
      .wlast       (s_wlast),
      .arvalid     (s_arvalid),
      .arready     (s_arready),
      .arid        (s_arid),
      .araddr      (s_araddr),
      .arlen       (s_arlen),
      .arsize      (s_arsize),
      .arburst     (s_arburst),
      .rvalid      (s_rvalid),
      .rready      (s_rready),
      .rid         (s_rid),
      .rdata       (s_rdata),
      .rresp       (s_rresp),
      .rlast       (s_rlast),
      .hint_valid  (hint_valid),
      .hint_ready  (hint_ready),
      .hint_addr   (hint_addr),
      .quiesce_req (quiesce_req),
      .quiesce_mode(quiesce_mode),
      .quiesce_ack (quiesce_ack)
  );

  fj_dram_monitor u_mon (
      .clk         (clk),
      .rst_n       (rst_n),
      .awvalid     (d_awvalid),
      .awready     (d_awready),
      .awid        (d_awid),
      .awaddr      (d_awaddr),
      .awlen       (d_awlen),
      .awsize      (d_awsize),
      .awburst     (d_awburst),
      .wvalid      (d_wvalid),
      .wready      (d_wready),
      .wdata       (d_wdata),
      .wstrb       (d_wstrb),
      .wlast       (d_wlast),
      .bvalid      (d_bvalid),
      .bready      (d_bready),
      .bid         (d_bid),
      .bresp       (d_bresp),
      .arvalid     (d_arvalid),
      .arready     (d_arready),
      .arid        (d_arid),
      .araddr      (d_araddr),
      .arlen       (d_arlen),
      .rvalid      (d_rvalid),
      .rready      (d_rready),
      .rid         (d_rid),
      .rresp       (d_rresp),
      .rlast       (d_rlast),
      .quiesce_req (quiesce_req),
      .quiesce_mode(quiesce_mode)
  );

  fj_tb_direct u_direct (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // ---------------------------------------------------------------------------
  // Hold checks on every channel the design drives
  // ---------------------------------------------------------------------------
`ifndef FJ_TB_NO_DUT
  fj_hold_check #(
      .NAME("L2 B"),
      .W   (8)
  ) u_hold_s_b (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (s_bvalid),
      .ready  (s_bready),
      .payload({s_bid, s_bresp})
  );

  fj_hold_check #(
      .NAME("L2 R"),
      .W   (137)
  ) u_hold_s_r (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (s_rvalid),
      .ready  (s_rready),
      .payload({s_rid, s_rdata, s_rresp, s_rlast})
  );

  fj_hold_check #(
      .NAME("DRAM AW"),
      .W   (57)
  ) u_hold_d_aw (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (d_awvalid),
      .ready  (d_awready),
      .payload({d_awid, d_awaddr, d_awlen, d_awsize, d_awburst})
  );

  fj_hold_check #(
      .NAME("DRAM W"),
      .W   (145)
  ) u_hold_d_w (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (d_wvalid),
      .ready  (d_wready),
      .payload({d_wdata, d_wstrb, d_wlast})
  );

  fj_hold_check #(
      .NAME("DRAM AR"),
      .W   (57)
  ) u_hold_d_ar (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (d_arvalid),
      .ready  (d_arready),
      .payload({d_arid, d_araddr, d_arlen, d_arsize, d_arburst})
  );

  fj_hold_check #(
      .NAME("MRAM AW"),
      .W   (51)
  ) u_hold_m_aw (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (m_awvalid),
      .ready  (m_awready_dut),
      .payload({m_awid, m_awaddr, m_awlen, m_awsize, m_awburst})
  );

  fj_hold_check #(
      .NAME("MRAM W"),
      .W   (145)
  ) u_hold_m_w (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (m_wvalid),
      .ready  (m_wready),
      .payload({m_wdata, m_wstrb, m_wlast})
  );

  fj_hold_check #(
      .NAME("MRAM AR"),
      .W   (51)
  ) u_hold_m_ar (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (m_arvalid),
      .ready  (m_arready),
      .payload({m_arid, m_araddr, m_arlen, m_arsize, m_arburst})
  );

  function automatic int hold_errors();
    return u_hold_s_b.errors + u_hold_s_r.errors + u_hold_d_aw.errors + u_hold_d_w.errors +
        u_hold_d_ar.errors + u_hold_m_aw.errors + u_hold_m_w.errors + u_hold_m_ar.errors;
  endfunction
`endif

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
`ifdef FJ_TB_NO_DUT
  // Passthrough used while no design is present
  assign d_awvalid = s_awvalid;
  assign s_awready = d_awready;
  assign d_awid = {2'b00, s_awid};
  assign d_awaddr = s_awaddr;
  assign d_awlen = s_awlen;
  assign d_awsize = s_awsize;
  assign d_awburst = s_awburst;
  assign d_wvalid = s_wvalid;
  assign s_wready = d_wready;
  assign d_wdata = s_wdata;
  assign d_wstrb = s_wstrb;
  assign d_wlast = s_wlast;
  assign s_bvalid = d_bvalid;
  assign d_bready = s_bready;
  assign s_bid = d_bid[5:0];
  assign s_bresp = d_bresp;
  assign d_arvalid = s_arvalid;
  assign s_arready = d_arready;
  assign d_arid = {2'b00, s_arid};
  assign d_araddr = s_araddr;
  assign d_arlen = s_arlen;
  assign d_arsize = s_arsize;
  assign d_arburst = s_arburst;
  assign s_rvalid = d_rvalid;
  assign d_rready = s_rready;
  assign s_rid = d_rid[5:0];
  assign s_rdata = d_rdata;
  assign s_rresp = d_rresp;
  assign s_rlast = d_rlast;
  assign m_awvalid = 1'b0;
  assign m_wvalid = 1'b0;
  assign m_arvalid = 1'b0;
  assign m_bready = 1'b1;
  assign m_rready = 1'b1;
  assign hint_ready = 1'b1;
  assign quiesce_req = 1'b0;
  assign quiesce_mode = 1'b0;
  assign pready = 1'b1;
  assign prdata = 32'd0;
  assign pslverr = 1'b0;
  assign irq = 1'b0;
`else
  fj_cpr_top #(
      .REDO_EN        (REDO_EN),
      .CONSOLIDATOR_EN(REDO_EN != 0 && CONSOLIDATOR_EN != 0),
      .S_ID_W         (6)
  ) u_dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_s_axi_awvalid     (s_awvalid),
      .o_s_axi_awready     (s_awready),
      .i_s_axi_awid        (s_awid),
      .i_s_axi_awaddr      (s_awaddr),
      .i_s_axi_awlen       (s_awlen),
      .i_s_axi_awsize      (s_awsize),
      .i_s_axi_awburst     (s_awburst),
      .i_s_axi_wvalid      (s_wvalid),
      .o_s_axi_wready      (s_wready),
      .i_s_axi_wdata       (s_wdata),
      .i_s_axi_wstrb       (s_wstrb),
      .i_s_axi_wlast       (s_wlast),
      .o_s_axi_bvalid      (s_bvalid),
      .i_s_axi_bready      (s_bready),
      .o_s_axi_bid         (s_bid),
      .o_s_axi_bresp       (s_bresp),
      .i_s_axi_arvalid     (s_arvalid),
      .o_s_axi_arready     (s_arready),
      .i_s_axi_arid        (s_arid),
      .i_s_axi_araddr      (s_araddr),
      .i_s_axi_arlen       (s_arlen),
      .i_s_axi_arsize      (s_arsize),
      .i_s_axi_arburst     (s_arburst),
      .o_s_axi_rvalid      (s_rvalid),
      .i_s_axi_rready      (s_rready),
      .o_s_axi_rid         (s_rid),
      .o_s_axi_rdata       (s_rdata),
      .o_s_axi_rresp       (s_rresp),
      .o_s_axi_rlast       (s_rlast),
      .o_m_dram_axi_awvalid(d_awvalid),
      .i_m_dram_axi_awready(d_awready),
      .o_m_dram_axi_awid   (d_awid),
      .o_m_dram_axi_awaddr (d_awaddr),
      .o_m_dram_axi_awlen  (d_awlen),
      .o_m_dram_axi_awsize (d_awsize),
      .o_m_dram_axi_awburst(d_awburst),
      .o_m_dram_axi_wvalid (d_wvalid),
      .i_m_dram_axi_wready (d_wready),
      .o_m_dram_axi_wdata  (d_wdata),
      .o_m_dram_axi_wstrb  (d_wstrb),
      .o_m_dram_axi_wlast  (d_wlast),
      .i_m_dram_axi_bvalid (d_bvalid),
      .o_m_dram_axi_bready (d_bready),
      .i_m_dram_axi_bid    (d_bid),
      .i_m_dram_axi_bresp  (d_bresp),
      .o_m_dram_axi_arvalid(d_arvalid),
      .i_m_dram_axi_arready(d_arready),
      .o_m_dram_axi_arid   (d_arid),
      .o_m_dram_axi_araddr (d_araddr),
      .o_m_dram_axi_arlen  (d_arlen),
      .o_m_dram_axi_arsize (d_arsize),
      .o_m_dram_axi_arburst(d_arburst),
      .i_m_dram_axi_rvalid (d_rvalid),
      .o_m_dram_axi_rready (d_rready),
      .i_m_dram_axi_rid    (d_rid),
      .i_m_dram_axi_rdata  (d_rdata),
      .i_m_dram_axi_rresp  (d_rresp),
      .i_m_dram_axi_rlast  (d_rlast),
      .o_m_mram_axi_awvalid(m_awvalid),
      .i_m_mram_axi_awready(m_awready_dut),
      .o_m_mram_axi_awid   (m_awid),
      .o_m_mram_axi_awaddr (m_awaddr),
      .o_m_mram_axi_awlen  (m_awlen),
      .o_m_mram_axi_awsize (m_awsize),
      .o_m_mram_axi_awburst(m_awburst),
      .o_m_mram_axi_wvalid (m_wvalid),
      .i_m_mram_axi_wready (m_wready),
      .o_m_mram_axi_wdata  (m_wdata),
      .o_m_mram_axi_wstrb  (m_wstrb),
      .o_m_mram_axi_wlast  (m_wlast),
      .i_m_mram_axi_bvalid (m_bvalid),
      .o_m_mram_axi_bready (m_bready),
      .i_m_mram_axi_bid    (m_bid),
      .i_m_mram_axi_bresp  (m_bresp),
      .o_m_mram_axi_arvalid(m_arvalid),
      .i_m_mram_axi_arready(m_arready),
      .o_m_mram_axi_arid   (m_arid),
      .o_m_mram_axi_araddr (m_araddr),
      .o_m_mram_axi_arlen  (m_arlen),
      .o_m_mram_axi_arsize (m_arsize),
      .o_m_mram_axi_arburst(m_arburst),
      .i_m_mram_axi_rvalid (m_rvalid),
      .o_m_mram_axi_rready (m_rready),
      .i_m_mram_axi_rid    (m_rid),
      .i_m_mram_axi_rdata  (m_rdata),
      .i_m_mram_axi_rresp  (m_rresp),
      .i_m_mram_axi_rlast  (m_rlast),
      .i_hint_valid        (hint_valid),
      .o_hint_ready        (hint_ready),
      .i_hint_addr         (hint_addr),
      .o_quiesce_req       (quiesce_req),
      .o_quiesce_mode      (quiesce_mode),
      .i_quiesce_ack       (quiesce_ack),
      .i_err_valid         (err_valid),
      .i_err_class         (err_class),
      .i_apb_psel          (psel),
      .i_apb_penable       (penable),
      .i_apb_pwrite        (pwrite),
      .i_apb_paddr         (paddr),
      .i_apb_pwdata        (pwdata),
      .i_apb_pstrb         (pstrb),
      .i_apb_pprot         (pprot),
      .o_apb_pready        (pready),
      .o_apb_prdata        (prdata),
      .o_apb_pslverr       (pslverr),
      .o_irq               (irq)
  );
`endif

  // ---------------------------------------------------------------------------
  // Test control
  // ---------------------------------------------------------------------------
  string  test_name;
  int     seed;
  longint watchdog;
  longint cycle;
  int     checks;
  int     errors;
  int     reset_checks;
  string  first_error;
  bit     finished;
  bit     strict_reset;

  // MRAM checker totals, kept here because finish_test reports them
  int     mck_errors;
  string  mck_first;
  int     mck_decodes;
  int     mck_lines;
  int     mck_guards;
  int     fr_checks;
  bit     mck_in_start;

  task automatic fail(input string msg);
    errors++;
    if (errors == 1) first_error = msg;
    if (errors <= 20) $display("[%0d] ERROR: %s", cycle, msg);
  endtask

  task automatic check(input bit cond, input string msg);
    checks++;
    if (!cond) fail(msg);
  endtask

  task automatic finish_test();
    string reason;
    finished = 1;
    if (u_l2.errors != 0) fail($sformatf("L2 master: %0d errors", u_l2.errors));
    if (u_ref.errors != 0) fail($sformatf("reference model: %0d errors", u_ref.errors));
    if (u_mon.errors != 0) fail($sformatf("DRAM monitor: %0d errors", u_mon.errors));
    if (u_dram.proto_errors != 0) fail("DRAM model saw a protocol error");
    if (u_mram.proto_errors != 0) fail("MRAM model saw a protocol error");
    if (mck_errors != 0) fail($sformatf("MRAM checker: %0d errors, first: %s", mck_errors, mck_first));
    if (u_apb.errors != 0) fail("APB access without PREADY");
    if (u_direct.u_l2.errors != 0) fail("direct harness L2 master errors");
`ifndef FJ_TB_NO_DUT
    if (hold_errors() != 0) fail($sformatf("%0d channel hold errors", hold_errors()));
`endif
    reason = "";
    if (errors != 0) reason = first_error;
    else if (checks == 0) reason = "no check ran";
    if (reason == "") $display("TEST %s PASS", test_name);
    else $display("TEST %s FAIL: %s", test_name, reason);
    $display("checks %0d, reads compared %0d, records %0d, DRAM-side write checks %0d", checks,
             u_ref.reads_checked, u_mon.records, u_mon.write_checks);
    if (REDO_EN != 0)
      $display("MRAM checks: %0d superblock decodes, %0d lines compared, %0d write guards, %0d pool accounts; AW by source %0d %0d %0d %0d, AR %0d %0d %0d %0d",
               mck_decodes, mck_lines, mck_guards, fr_checks, u_mram.n_aw[0], u_mram.n_aw[1], u_mram.n_aw[2],
               u_mram.n_aw[3], u_mram.n_ar[0], u_mram.n_ar[1], u_mram.n_ar[2], u_mram.n_ar[3]);
    if (reason == "") $finish;
    else $fatal(1);
  endtask

  // Reset: every valid and ready output low once the reset has been seen
  int rst_low_cycles;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog && !finished) begin
      fail($sformatf("watchdog after %0d cycles", cycle));
      finish_test();
    end
    if (REDO_EN == 0 && (m_awvalid === 1'b1 || m_wvalid === 1'b1 || m_arvalid === 1'b1))
      fail("MRAM port active in the undo-only build");
`ifndef FJ_TB_NO_DUT
    if (!rst_n) begin
      rst_low_cycles++;
      if (rst_low_cycles >= 2 && strict_reset) begin
        reset_checks++;
        if ({s_awready, s_wready, s_bvalid, s_arready, s_rvalid, d_awvalid, d_wvalid, d_bready, d_arvalid,
             d_rready, m_awvalid, m_wvalid, m_bready, m_arvalid, m_rready, hint_ready, quiesce_req, pready,
             irq} !== 19'd0)
          fail($sformatf(
               "outputs not low during reset: %b (s_awready .. irq)",
               {
                 s_awready,
                 s_wready,
                 s_bvalid,
                 s_arready,
                 s_rvalid,
                 d_awvalid,
                 d_wvalid,
                 d_bready,
                 d_arvalid,
                 d_rready,
                 m_awvalid,
                 m_wvalid,
                 m_bready,
                 m_arvalid,
                 m_rready,
                 hint_ready,
                 quiesce_req,
                 pready,
                 irq
               }
               ));
      end
    end else begin
      rst_low_cycles = 0;
    end
`endif
  end

  task automatic do_reset(input int cycles);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  bit tests_go;

  `include "fj_test_lib.svh"
  `include "redo_lib.svh"
  `include "fj_tests.svh"

  initial begin
    rst_n = 1'b0;
    cycle = 0;
    checks = 0;
    errors = 0;
    reset_checks = 0;
    rst_low_cycles = 0;
    finished = 0;
    tests_go = 0;
    mram_block_sb = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("WATCHDOG=%d", watchdog)) watchdog = 400000;
    if (!$test$plusargs("STRICT_READY")) u_mon.ready_grace = 1;
    strict_reset = $test$plusargs("STRICT_RESET");
    seed_models();
`ifdef FJ_TB_NO_DUT
    u_l2.max_out = 1;
    u_mon.ready_checks = -1;
`endif
    do_reset(10);
    if (!test_known(test_name)) begin
      fail({"unknown test ", test_name});
      finish_test();
    end
    tests_go = 1;
  end

endmodule
