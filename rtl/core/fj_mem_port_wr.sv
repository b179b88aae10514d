// =============================================================================
// fj_mem_port_wr.sv : AW select, W order, B routing and region guard
// =============================================================================

module fj_mem_port_wr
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

    // Background write hold
    input logic i_bg_aw_hold,

    // AXI4 master AW, W and B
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
    input  logic  [M_ID_W-1:0] i_m_bid,
    input  logic  [       1:0] i_m_bresp,

    // Region guard
    input  logic    [N_CLIENTS-1:0]                  i_guard_en,
    input  region_t [N_CLIENTS-1:0][NUM_REGIONS-1:0] i_guard_win,
    output logic                                     o_guard_hit,
    output logic    [    SRC_W-1:0]                  o_guard_client,
    output pa_t                                      o_guard_addr
);

  localparam int unsigned W_ORDER_DEPTH = 8;
  localparam int unsigned ERR_B_DEPTH = 2;
  localparam int unsigned PAGE_LSB = 12;
  localparam int unsigned BEAT_LSB = 4;
  localparam logic [SRC_W-1:0] PARK_CLIENT = '0;

  localparam int unsigned ORDER_CNT_W = $clog2(W_ORDER_DEPTH + 1);

  typedef struct packed {
    logic [SRC_W-1:0] client;
    logic             drop;
    logic             bg;
    iid_t             id;
  } w_order_t;

  typedef struct packed {
    logic [SRC_W-1:0] client;
    iid_t             id;
  } err_b_t;

  // ---------------------------------------------------------------------------
  // Run flag
  // ---------------------------------------------------------------------------
  // Every valid and ready output is gated by this flop, so nothing moves in
  // reset or in the first cycle after it.
  logic run_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) run_r <= 1'b0;
    else run_r <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Region guard
  // ---------------------------------------------------------------------------
  logic [N_CLIENTS-1:0] guard_block;

  for (genvar c = 0; c < N_CLIENTS; c++) begin : g_guard
    logic [       PAGE_W:0] page;
    logic                   page_cross;
    logic [NUM_REGIONS-1:0] hit;

    assign page = (PAGE_W + 1)'(i_c_aw[c].addr[ADDR_W-1:PAGE_LSB]);
    assign page_cross = ({1'b0, i_c_aw[c].addr[PAGE_LSB-1:BEAT_LSB]} + {1'b0, i_c_aw[c].len}) > 9'd255;

    for (genvar k = 0; k < NUM_REGIONS; k++) begin : g_window
      logic [PAGE_W:0] offset;
      assign offset = page - {1'b0, i_guard_win[c][k].base};
      assign hit[k] = !offset[PAGE_W] && (offset[PAGE_W-1:0] < i_guard_win[c][k].pages);
    end

    // A burst past its 4 KB page is blocked as well
    assign guard_block[c] = i_guard_en[c] && ((hit == '0) || page_cross);
  end

  // ---------------------------------------------------------------------------
  // AW select
  // ---------------------------------------------------------------------------
  // The client on the master AW is chosen one cycle ahead, so a client input
  // reaches the master only through the payload multiplexer. With nothing else
  // waiting the select rests on client 0, whose AW then goes out in the cycle
  // it is raised. A guarded client is presented once its guard result is
  // registered, and a presented AW is held until the master takes it, even if
  // the windows change. Write-path AWs go first. A background AW is chosen only
  // while no write-path AW asks, W is empty by the next cycle, and the hold was
  // low in this cycle and the one before.
  logic                   aw_sel_valid;
  logic                   aw_sel_bg;
  logic                   aw_checked_r;
  logic                   aw_block_r;
  logic                   aw_bg_ok_r;
  logic                   aw_shown_r;
  logic                   bg_hold_r;
  logic   [    SRC_W-1:0] aw_sel_r;
  logic   [N_CLIENTS-1:0] aw_wp_req;
  logic   [N_CLIENTS-1:0] aw_bg_req;
  logic   [N_CLIENTS-1:0] aw_cand;
  logic                   aw_pick_any;
  logic   [    SRC_W-1:0] aw_pick;
  logic                   aw_pick_bg;
  logic                   aw_bg_allow;
  logic                   aw_class_ok;
  logic                   aw_guarded;
  logic                   aw_go;
  logic                   aw_blocked;
  logic                   aw_take;
  logic                   aw_lock;
  logic                   aw_stay;
  logic                   w_order_room;
  logic                   head_valid;
  logic                   w_free;
  mem_a_t                 aw_sel_a;

  assign aw_sel_valid = i_c_aw_valid[aw_sel_r];
  assign aw_sel_bg = i_c_aw_bg[aw_sel_r];
  assign aw_sel_a = i_c_aw[aw_sel_r];
  assign aw_guarded = i_guard_en[aw_sel_r];

  // The hold reaches only the select registers. An L2 AW that arrives at the
  // slave in the cycle a background AW is shown is covered by the client,
  // which sends that burst's first beat with its AW, so the burst has left W
  // before the L2 burst can reach the master.
  assign aw_class_ok = !aw_sel_bg || aw_shown_r || aw_bg_ok_r;
  assign aw_go        = run_r && aw_sel_valid && w_order_room && (aw_checked_r || !aw_guarded) &&
      aw_class_ok;
  assign aw_blocked = aw_guarded && aw_block_r;
  assign aw_take = aw_go && (aw_blocked || i_m_awready);
  assign o_m_awvalid = aw_go && !aw_blocked;

  always_comb begin
    o_c_aw_ready           = '0;
    o_c_aw_ready[aw_sel_r] = aw_take;
  end

  // A background AW is only a request until the select names its client, so
  // the client may withdraw or replace it in any cycle in which o_c_aw_sel is
  // low. That lets a client put a write-path AW ahead of a background one that
  // the hold keeps back.
  always_comb begin
    o_c_aw_sel           = '0;
    o_c_aw_sel[aw_sel_r] = 1'b1;
  end

  assign o_m_awid    = {aw_sel_r, aw_sel_a.id};
  assign o_m_awaddr  = aw_sel_a.addr[ADDR_W-1:0];
  assign o_m_awlen   = aw_sel_a.len;
  assign o_m_awsize  = AXI_SIZE_16;
  assign o_m_awburst = AXI_INCR;

  assign aw_lock = o_m_awvalid && !i_m_awready;
  assign aw_stay = aw_sel_valid && !aw_sel_bg && !aw_take;

  // Candidates, write path first
  assign aw_bg_allow = !i_bg_aw_hold && !bg_hold_r && !aw_go && w_free;
  assign aw_wp_req = i_c_aw_valid & ~i_c_aw_bg;
  assign aw_bg_req = i_c_aw_valid & i_c_aw_bg;

  always_comb begin
    aw_cand = aw_wp_req;
    aw_cand[aw_sel_r] = 1'b0;
    aw_pick_bg = 1'b0;
    if (aw_cand == '0 && aw_bg_allow) begin
      aw_cand    = aw_bg_req;
      aw_pick_bg = 1'b1;
    end
  end

  // Round robin from the current client, which comes last
  always_comb begin
    aw_pick_any = 1'b0;
    aw_pick     = aw_sel_r;
    for (int unsigned step = N_CLIENTS; step > 0; step--) begin
      int unsigned c;
      c = int'(aw_sel_r) + step;
      if (c >= N_CLIENTS) c = c - N_CLIENTS;
      if (aw_cand[c]) begin
        aw_pick_any = 1'b1;
        aw_pick     = SRC_W'(c);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_sel_r     <= PARK_CLIENT;
      aw_checked_r <= 1'b0;
      aw_block_r   <= 1'b0;
      aw_bg_ok_r   <= 1'b0;
    end else if (!aw_lock) begin
      if (aw_stay) begin
        aw_checked_r <= 1'b1;
        aw_block_r   <= guard_block[aw_sel_r];
        aw_bg_ok_r   <= 1'b0;
      end else if (aw_pick_any) begin
        aw_sel_r     <= aw_pick;
        aw_checked_r <= 1'b1;
        aw_block_r   <= guard_block[aw_pick];
        aw_bg_ok_r   <= aw_pick_bg;
      end else begin
        aw_sel_r     <= PARK_CLIENT;
        aw_checked_r <= 1'b0;
        aw_bg_ok_r   <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_shown_r <= 1'b0;
      bg_hold_r  <= 1'b0;
    end else begin
      aw_shown_r <= aw_lock;
      bg_hold_r  <= i_bg_aw_hold;
    end
  end

  // ---------------------------------------------------------------------------
  // W order
  // ---------------------------------------------------------------------------
  // With no older burst queued, the client whose AW is on the master may send
  // W at once. If its last beat leaves before the AW is taken, the AW is not
  // queued, and early_done_r stops its next burst from following early.
  logic                       early_done_r;
  logic                       order_push;
  logic     [ORDER_CNT_W-1:0] order_count;
  w_order_t                   head;
  w_order_t                   order_in;
  logic                       owner_valid;
  logic     [      SRC_W-1:0] owner;
  logic                       owner_drop;
  mem_w_t                     owner_w;
  logic                       err_room;
  logic                       w_take;
  logic                       w_last_take;
  logic                       early_last;

  fj_fifo #(
      .WIDTH($bits(w_order_t)),
      .DEPTH(W_ORDER_DEPTH)
  ) u_w_order (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(order_push),
      .o_ready(w_order_room),
      .i_data (order_in),
      .o_valid(head_valid),
      .i_ready(head_valid && w_last_take),
      .o_data (head),
      .o_count(order_count)
  );

  assign owner_valid = run_r && (head_valid || (o_m_awvalid && !early_done_r));
  assign owner = head_valid ? head.client : aw_sel_r;
  assign owner_drop = head_valid && head.drop;
  assign owner_w = i_c_w[owner];
  assign w_take = owner_valid && i_c_w_valid[owner] && (owner_drop ? err_room : i_m_wready);
  assign w_last_take = w_take && owner_w.last;
  assign early_last = !head_valid && w_last_take;

  assign order_in.client = aw_sel_r;
  assign order_in.drop = aw_blocked;
  assign order_in.bg = aw_sel_bg;
  assign order_in.id = aw_sel_a.id;
  assign order_push = aw_take && !early_done_r && !early_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) early_done_r <= 1'b0;
    else if (aw_take) early_done_r <= 1'b0;
    else if (early_last) early_done_r <= 1'b1;
  end

  // W is free for a background burst shown in the next cycle if nothing is
  // queued, or if the one burst queued is background and sends its last beat
  // now. The new burst can then send W with its AW, and background bursts
  // follow each other every two cycles while the L2 is quiet.
  assign w_free = !head_valid || (order_count == ORDER_CNT_W'(1) && head.bg && w_last_take);

  assign o_m_wvalid = owner_valid && !owner_drop && i_c_w_valid[owner];
  assign o_m_wdata = owner_w.data;
  assign o_m_wstrb = owner_w.strb;
  assign o_m_wlast = owner_w.last;

  always_comb begin
    o_c_w_ready = '0;
    o_c_w_ready[owner] = owner_valid && (owner_drop ? err_room : i_m_wready);
  end

  // ---------------------------------------------------------------------------
  // B routing and guard errors
  // ---------------------------------------------------------------------------
  // Master B always has the shared client bus. A guard error waits for a
  // cycle without one.
  logic   err_valid;
  err_b_t err_head;
  err_b_t err_in;
  logic   err_send;

  assign err_in.client = head.client;
  assign err_in.id = head.id;

  // Occupancy is not needed, o_ready covers it
  /* verilator lint_off PINCONNECTEMPTY */
  fj_fifo #(
      .WIDTH($bits(err_b_t)),
      .DEPTH(ERR_B_DEPTH)
  ) u_err_b (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(owner_drop && w_last_take),
      .o_ready(err_room),
      .i_data (err_in),
      .o_valid(err_valid),
      .i_ready(err_send),
      .o_data (err_head),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign err_send = run_r && err_valid && !i_m_bvalid;

  logic [SRC_W-1:0] b_client;

  assign b_client   = i_m_bid[M_ID_W-1-:SRC_W];
  assign o_c_b.id   = i_m_bvalid ? i_m_bid[IID_W-1:0] : err_head.id;
  assign o_c_b.resp = i_m_bvalid ? i_m_bresp : AXI_SLVERR;

  for (genvar c = 0; c < N_CLIENTS; c++) begin : g_b_route
    assign o_c_b_valid[c] = (run_r && i_m_bvalid && (b_client == c)) ||
        (err_send && (err_head.client == c));
  end

  // Guard report
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_guard_hit    <= 1'b0;
      o_guard_client <= '0;
      o_guard_addr   <= '0;
    end else begin
      o_guard_hit <= aw_take && aw_blocked;
      if (aw_take && aw_blocked) begin
        o_guard_client <= aw_sel_r;
        o_guard_addr   <= PA_W'(aw_sel_a.addr[ADDR_W-1:0]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FJ_ASSERT
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_m_awvalid && !i_m_awready) |=> (o_m_awvalid && $stable(
      {o_m_awid, o_m_awaddr, o_m_awlen}
  )))
  else $error("fj_mem_port: AW changed before ready");

  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_m_wvalid && !i_m_wready) |=> (o_m_wvalid && $stable(
      {o_m_wdata, o_m_wstrb, o_m_wlast}
  )))
  else $error("fj_mem_port: W changed before ready");

  a_guard_checked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(aw_take && i_guard_en[aw_sel_r] && !aw_checked_r))
  else $error("fj_mem_port: guarded AW taken before its guard result");

  a_order_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(order_push && !w_order_room))
  else $error("fj_mem_port: W order FIFO overflow");

  localparam logic [7:0] BG_AW_LEN = 8'd1;
  localparam int unsigned WP_WAIT_MAX = 8;

  // Traffic classes. Helper registers hold the state of the cycle before, in
  // which the select was made.
  logic aw_wp_asked_r;
  logic bg_hold_q_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_wp_asked_r <= 1'b0;
      bg_hold_q_r   <= 1'b0;
    end else begin
      aw_wp_asked_r <= (aw_wp_req != '0);
      bg_hold_q_r   <= bg_hold_r;
    end
  end

  a_bg_aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_m_awvalid && aw_sel_bg && !aw_shown_r) |-> (!bg_hold_r && !bg_hold_q_r))
  else $error("fj_mem_port: background AW started under the hold");

  a_bg_aw_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_m_awvalid && aw_sel_bg && !aw_shown_r) |-> (!aw_wp_asked_r && !head_valid))
  else $error("fj_mem_port: background AW started behind write-path traffic");

  // Wait of a client's write-path AW. Cycles in which the master AW is
  // stalled or the W order is full are not counted, because no AW can be
  // taken in them.
  logic aw_stalled;

  assign aw_stalled = (o_m_awvalid && !i_m_awready) || !w_order_room;

  for (genvar c = 0; c < N_CLIENTS; c++) begin : g_aw_wait
    logic [7:0] wait_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || o_c_aw_ready[c] || !aw_wp_req[c]) wait_r <= '0;
      else if (!aw_stalled && wait_r != '1) wait_r <= wait_r + 1'b1;
    end

    a_wp_aw_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_r <= 8'(WP_WAIT_MAX))
    else $error("fj_mem_port: client %0d write-path AW waited over %0d cycles", c, WP_WAIT_MAX);
  end

  for (genvar c = 0; c < N_CLIENTS; c++) begin : g_client_checks
    a_bg_aw_len :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_c_aw_valid[c] && i_c_aw_bg[c]) |-> (i_c_aw[c].len <= BG_AW_LEN))
    else $error("fj_mem_port: client %0d background AW longer than two beats", c);

    a_client_aw_class_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_c_aw_valid[c] && !o_c_aw_ready[c]) |=> (($past(
        i_c_aw_bg[c]
    ) && !o_c_aw_sel[c]) || $stable(
        i_c_aw_bg[c]
    )))
    else $error("fj_mem_port: client %0d changed AW class before ready", c);

    a_aw_no_4k_cross :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_c_aw_valid[c] |-> ({1'b0, i_c_aw[c].addr[PAGE_LSB-1:BEAT_LSB]} + {1'b0, i_c_aw[c].len}) <= 9'd255)
    else $error("fj_mem_port: client %0d AW crosses 4 KB", c);

    a_client_aw_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_c_aw_valid[c] && !o_c_aw_ready[c]) |=> (($past(
        i_c_aw_bg[c]
    ) && !o_c_aw_sel[c]) || (i_c_aw_valid[c] && $stable(
        i_c_aw[c]
    ))))
    else $error("fj_mem_port: client %0d dropped AW before ready", c);
  end

  // W beats on the master against the lengths of the master AWs, in order.
  // A burst whose last beat leaves before its AW is taken is not queued.
  logic [7:0] check_len_q   [$];
  logic [8:0] check_beats;
  logic       check_early_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_len_q.delete();
      check_beats   <= '0;
      check_early_r <= 1'b0;
    end else begin
      logic        [7:0] expected;
      logic              aw_done;
      int unsigned       done_bursts;
      done_bursts = 0;
      aw_done     = o_m_awvalid && i_m_awready;
      if (o_m_wvalid && i_m_wready) begin
        if (check_len_q.size() > 0) expected = check_len_q[0];
        else begin
          a_w_early_needs_aw :
          assert (o_m_awvalid && !check_early_r)
          else $error("fj_mem_port: W beat with no AW presented or accepted");
          expected = o_m_awlen;
        end
        a_w_len :
        assert (o_m_wlast == (check_beats == {1'b0, expected}))
        else $error("fj_mem_port: wlast at beat %0d for len %0d", check_beats, expected);
        if (o_m_wlast) begin
          check_beats <= '0;
          done_bursts = 1;
        end else begin
          check_beats <= check_beats + 1'b1;
        end
      end
      if (aw_done && !check_early_r) check_len_q.push_back(o_m_awlen);
      if (aw_done) check_early_r <= 1'b0;
      if (done_bursts == 1) begin
        if (check_len_q.size() > 0) void'(check_len_q.pop_front());
        else check_early_r <= 1'b1;
      end
    end
  end
`endif

endmodule
