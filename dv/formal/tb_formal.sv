// =============================================================================
// tb_formal.sv : random stimulus for the formal wrappers
// =============================================================================

module tb_formal;
  import fj_cpr_pkg::*;

  localparam int unsigned CYCLES = 20000;
  localparam int unsigned RESET_EVERY = 997;
  localparam int unsigned MP_CLIENTS = 2;
  localparam int unsigned MP_ADDR_W = 16;
  localparam int unsigned WIN_W = MP_ADDR_W - 12;

  logic clk;
  logic rst_n;
  int   cycle;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Wrappers
  // ---------------------------------------------------------------------------
  logic       fifo_valid;
  logic [3:0] fifo_data;
  logic       fifo_ready;
  logic       fifo_pick;

  fj_fifo_fv #(
      .WIDTH(4),
      .DEPTH(4)
  ) u_fifo4 (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(fifo_valid),
      .i_data (fifo_data),
      .i_ready(fifo_ready),
      .i_pick (fifo_pick)
  );

  fj_fifo_fv #(
      .WIDTH(4),
      .DEPTH(3)
  ) u_fifo3 (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(fifo_valid),
      .i_data (fifo_data),
      .i_ready(fifo_ready),
      .i_pick (fifo_pick)
  );

  fj_skid_fv #(
      .WIDTH(4)
  ) u_skid (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(fifo_valid),
      .i_data (fifo_data),
      .i_ready(fifo_ready),
      .i_pick (fifo_pick)
  );

  logic [3:0] arb_req;
  logic       arb_take;

  fj_rr_arb_fv #(
      .N(4)
  ) u_arb (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_req  (arb_req),
      .i_take (arb_take)
  );

  logic   [MP_CLIENTS-1:0]                             mp_aw_valid;
  logic   [MP_CLIENTS-1:0][  MP_ADDR_W-1:0]            mp_aw_addr;
  logic   [MP_CLIENTS-1:0]                             mp_w_valid;
  logic   [MP_CLIENTS-1:0]                             mp_ar_valid;
  mem_a_t [MP_CLIENTS-1:0]                             mp_ar;
  logic                                                mp_awready;
  logic                                                mp_wready;
  logic                                                mp_bvalid;
  logic   [    M_ID_W-1:0]                             mp_bid;
  logic   [           1:0]                             mp_bresp;
  logic                                                mp_arready;
  logic                                                mp_rvalid;
  logic   [    M_ID_W-1:0]                             mp_rid;
  logic   [           3:0]                             mp_rdata;
  logic   [           1:0]                             mp_rresp;
  logic                                                mp_rlast;
  logic   [MP_CLIENTS-1:0]                             mp_guard_en;
  logic   [MP_CLIENTS-1:0][NUM_REGIONS-1:0][WIN_W-1:0] mp_guard_base;
  logic   [MP_CLIENTS-1:0][NUM_REGIONS-1:0][  WIN_W:0] mp_guard_pages;
  logic   [           3:0]                             mp_pick;
  logic   [MP_CLIENTS-1:0]                             mp_aw_bg;
  logic   [MP_CLIENTS-1:0]                             mp_ar_bg;
  logic                                                mp_hold;

  fj_mem_port_fv #(
      .N_CLIENTS(MP_CLIENTS),
      .ADDR_W   (MP_ADDR_W)
  ) u_mem_port (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_aw_valid   (mp_aw_valid),
      .i_aw_addr    (mp_aw_addr),
      .i_w_valid    (mp_w_valid),
      .i_ar_valid   (mp_ar_valid),
      .i_ar         (mp_ar),
      .i_m_awready  (mp_awready),
      .i_m_wready   (mp_wready),
      .i_m_bvalid   (mp_bvalid),
      .i_m_bid      (mp_bid),
      .i_m_bresp    (mp_bresp),
      .i_m_arready  (mp_arready),
      .i_m_rvalid   (mp_rvalid),
      .i_m_rid      (mp_rid),
      .i_m_rdata    (mp_rdata),
      .i_m_rresp    (mp_rresp),
      .i_m_rlast    (mp_rlast),
      .i_guard_en   (mp_guard_en),
      .i_guard_base (mp_guard_base),
      .i_guard_pages(mp_guard_pages),
      .i_pick       (mp_pick),
      .i_aw_bg      (mp_aw_bg),
      .i_ar_bg      (mp_ar_bg),
      .i_hold       (mp_hold)
  );

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  // Requests are driven after the clock edge, in the same way for every
  // wrapper, with a reset pulse now and then.
  always @(posedge clk) begin
    cycle <= cycle + 1;
    rst_n <= !(cycle < 2 || (cycle % RESET_EVERY) == 0);

    fifo_valid <= ($urandom_range(3) != 0);
    fifo_data <= 4'($urandom);
    fifo_ready <= ($urandom_range(2) != 0);
    fifo_pick <= ($urandom_range(3) == 0);

    arb_req <= 4'($urandom);
    arb_take <= ($urandom_range(3) != 0);

    for (int c = 0; c < MP_CLIENTS; c++) begin
      mp_aw_valid[c] <= ($urandom_range(2) == 0);
      mp_aw_addr[c] <= {4'($urandom), 8'($urandom_range(252)), 4'($urandom)};
      mp_w_valid[c] <= ($urandom_range(3) != 0);
      mp_ar_valid[c] <= ($urandom_range(3) == 0);
      mp_ar[c] <= '{
          addr: PA_W'($urandom_range(200) << 4),
          len: 8'($urandom_range(3)),
          id: IID_W'($urandom)
      };
    end
    mp_awready <= ($urandom_range(2) != 0);
    mp_wready  <= ($urandom_range(3) != 0);
    mp_bvalid  <= ($urandom_range(4) == 0);
    mp_bid     <= M_ID_W'($urandom);
    mp_bresp   <= 2'($urandom);
    mp_arready <= ($urandom_range(1) != 0);
    mp_rvalid  <= ($urandom_range(3) == 0);
    mp_rid     <= M_ID_W'($urandom);
    mp_rdata   <= 4'($urandom);
    mp_rresp   <= 2'($urandom);
    mp_rlast   <= 1'($urandom);
    mp_hold    <= ($urandom_range(3) == 0);

    // Windows and the picked ordinal are taken during reset only
    if (!rst_n) begin
      mp_pick <= 4'($urandom);
      mp_aw_bg <= MP_CLIENTS'($urandom);
      mp_ar_bg <= MP_CLIENTS'($urandom);
      for (int c = 0; c < MP_CLIENTS; c++) begin
        mp_guard_en[c] <= 1'($urandom);
        for (int k = 0; k < NUM_REGIONS; k++) begin
          mp_guard_base[c][k]  <= WIN_W'($urandom);
          mp_guard_pages[c][k] <= (WIN_W + 1)'($urandom_range(6));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Coverage
  // ---------------------------------------------------------------------------
  // Every property must have been exercised, or the run fails.
  int fifo_items;
  int skid_items;
  int arb_long_waits;
  int mp_w_beats;
  int mp_guard_errors;
  int mp_order_pairs;
  int mp_bg_starts;

  always @(posedge clk) begin
    if (rst_n) begin
      fifo_items <= fifo_items + int'(u_fifo3.track_leave);
      skid_items <= skid_items + int'(u_skid.track_leave);
      arb_long_waits <= arb_long_waits + int'(u_arb.wait_r[3] == 3'd3 && u_arb.grant_taken[3]);
      mp_w_beats <= mp_w_beats + int'(u_mem_port.m_w_fire);
      mp_guard_errors <= mp_guard_errors + int'(u_mem_port.c_b_valid != '0 && !mp_bvalid);
      mp_order_pairs  <= mp_order_pairs +
          int'(u_mem_port.pick_aw_seen_r && u_mem_port.pick_w_seen_r && u_mem_port.m_w_fire);
      mp_bg_starts <= mp_bg_starts + int'(u_mem_port.bg_aw_start);
    end
  end

  initial begin
    cycle = 0;
    fifo_items = 0;
    skid_items = 0;
    arb_long_waits = 0;
    mp_w_beats = 0;
    mp_guard_errors = 0;
    mp_order_pairs = 0;
    mp_bg_starts = 0;
    wait (cycle == CYCLES);
    $display("tracked items: fifo %0d skid %0d, arbiter waits of 3: %0d", fifo_items, skid_items,
             arb_long_waits);
    $display("memory port: W beats %0d, guard errors %0d, cycles with an ordinal pair %0d, background AW starts %0d",
             mp_w_beats, mp_guard_errors, mp_order_pairs, mp_bg_starts);
    if (fifo_items == 0 || skid_items == 0 || arb_long_waits == 0 || mp_w_beats == 0 ||
        mp_guard_errors == 0 || mp_order_pairs == 0 || mp_bg_starts == 0)
      $display("FAIL: a property was never exercised");
    else $display("PASS");
    $finish;
  end

endmodule
