// =============================================================================
// fj_mem_port_rd.sv : AR select, read share and R routing
// =============================================================================

module fj_mem_port_rd
  import fj_cpr_pkg::*;
#(
    parameter int unsigned N_CLIENTS = 4,
    parameter int unsigned ADDR_W    = 36
) (
    input logic i_clk,
    input logic i_rst_n,

    // Clients
    input  logic   [N_CLIENTS-1:0] i_c_ar_valid,
    output logic   [N_CLIENTS-1:0] o_c_ar_ready,
    input  mem_a_t [N_CLIENTS-1:0] i_c_ar,
    input  logic   [N_CLIENTS-1:0] i_c_ar_bg,
    output logic   [N_CLIENTS-1:0] o_c_r_valid,
    output mem_r_t                 o_c_r,

    // AXI4 master AR and R
    output logic               o_m_arvalid,
    input  logic               i_m_arready,
    output logic  [M_ID_W-1:0] o_m_arid,
    output logic  [ADDR_W-1:0] o_m_araddr,
    output logic  [       7:0] o_m_arlen,
    output logic  [       2:0] o_m_arsize,
    output logic  [       1:0] o_m_arburst,
    input  logic               i_m_rvalid,
    input  logic  [M_ID_W-1:0] i_m_rid,
    input  beat_t              i_m_rdata,
    input  logic  [       1:0] i_m_rresp,
    input  logic               i_m_rlast
);

  localparam logic [SRC_W-1:0] PARK_CLIENT = '0;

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
  // AR select
  // ---------------------------------------------------------------------------
  // Chosen one cycle ahead and resting on client 0, as for AW. The select is
  // open for a client chosen with its own request, whose class and beat limit
  // were checked then, and for a write-path request of client 0 at rest. The
  // ready of any other client is therefore driven from flops and i_m_arready
  // alone, and no client valid or class reaches it.
  logic                   ar_sel_valid;
  logic                   ar_sel_bg;
  logic                   ar_sel_open;
  logic                   ar_picked_r;
  logic   [    SRC_W-1:0] ar_sel_r;
  logic   [N_CLIENTS-1:0] ar_wp_req;
  logic   [N_CLIENTS-1:0] ar_bg_req;
  logic   [N_CLIENTS-1:0] ar_bg_fit;
  logic   [N_CLIENTS-1:0] ar_cand;
  logic                   ar_pick_any;
  logic   [    SRC_W-1:0] ar_pick;
  logic                   ar_take;
  logic                   ar_lock;
  logic   [          8:0] ar_sel_beats;
  mem_a_t                 ar_sel_a;

  assign ar_sel_valid = i_c_ar_valid[ar_sel_r];
  assign ar_sel_bg    = i_c_ar_bg[ar_sel_r];
  assign ar_sel_a     = i_c_ar[ar_sel_r];
  assign ar_sel_beats = {1'b0, ar_sel_a.len} + 9'd1;
  assign ar_sel_open  = ar_picked_r || (ar_sel_r == PARK_CLIENT && !i_c_ar_bg[PARK_CLIENT]);
  assign o_m_arvalid  = run_r && ar_sel_valid && ar_sel_open;
  assign ar_take      = o_m_arvalid && i_m_arready;
  assign ar_lock      = o_m_arvalid && !i_m_arready;

  always_comb begin
    o_c_ar_ready = '0;
    o_c_ar_ready[ar_sel_r] = run_r && ar_picked_r && i_m_arready;
    o_c_ar_ready[PARK_CLIENT] = (ar_sel_r == PARK_CLIENT) && ar_take;
  end

  assign o_m_arid    = {ar_sel_r, ar_sel_a.id};
  assign o_m_araddr  = ar_sel_a.addr[ADDR_W-1:0];
  assign o_m_arlen   = ar_sel_a.len;
  assign o_m_arsize  = AXI_SIZE_16;
  assign o_m_arburst = AXI_INCR;

  // ---------------------------------------------------------------------------
  // Read classes in flight
  // ---------------------------------------------------------------------------
  // The class of every master ID is recorded at AR and read back for each R
  // beat, so the DRAM may return different IDs in any order. R beats are
  // counted one cycle late, which keeps the input off the counter adders and
  // only overstates what is outstanding.
  localparam int unsigned CNT_W = 16;
  localparam int unsigned N_IDS = 1 << M_ID_W;
  localparam logic [CNT_W-1:0] BG_READ_BEATS = CNT_W'(8);

  logic [ N_IDS-1:0] id_bg_r;
  logic              r_seen_r;
  logic [M_ID_W-1:0] r_seen_id_r;
  logic              r_seen_bg;
  logic [ CNT_W-1:0] bg_out_r;
  logic [ CNT_W-1:0] wp_out_r;
  logic [ CNT_W-1:0] bg_out_next;
  logic [ CNT_W-1:0] wp_out_next;
  logic [ CNT_W-1:0] bg_out_after;
  logic              wp_active;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      id_bg_r     <= '0;
      r_seen_r    <= 1'b0;
      r_seen_id_r <= '0;
    end else begin
      if (ar_take) id_bg_r[o_m_arid] <= ar_sel_bg;
      r_seen_r    <= run_r && i_m_rvalid;
      r_seen_id_r <= i_m_rid;
    end
  end

  assign r_seen_bg = id_bg_r[r_seen_id_r];

  always_comb begin
    bg_out_next = bg_out_r;
    wp_out_next = wp_out_r;
    if (ar_take && ar_sel_bg) bg_out_next = bg_out_next + CNT_W'(ar_sel_beats);
    if (ar_take && !ar_sel_bg) wp_out_next = wp_out_next + CNT_W'(ar_sel_beats);
    if (r_seen_r && r_seen_bg) bg_out_next = bg_out_next - 1'b1;
    if (r_seen_r && !r_seen_bg) wp_out_next = wp_out_next - 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bg_out_r <= '0;
      wp_out_r <= '0;
    end else begin
      bg_out_r <= bg_out_next;
      wp_out_r <= wp_out_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Background read share
  // ---------------------------------------------------------------------------
  // Credit rises by one for each write-path beat issued while a background
  // read waits, and falls by five for each background beat, so background is
  // owed two beats for every ten. At ten or more a waiting background read
  // goes first.
  localparam int unsigned SHARE_W = 6;
  localparam logic [SHARE_W-1:0] SHARE_DUE = SHARE_W'(10);
  localparam logic [SHARE_W-1:0] SHARE_MAX = SHARE_W'(40);
  localparam int unsigned SHARE_BG_COST = 5;

  logic [SHARE_W-1:0] share_r;
  logic [SHARE_W-1:0] share_after;
  logic [       11:0] share_sum;
  logic [       11:0] share_cost;
  logic               bg_first;

  // Credit as it will be once the AR on the master is taken
  assign share_sum  = 12'(share_r) + 12'(ar_sel_beats);
  assign share_cost = 12'(ar_sel_beats) * 12'(SHARE_BG_COST);

  always_comb begin
    share_after = share_r;
    if (o_m_arvalid && !ar_sel_bg && (ar_bg_req != '0)) begin
      share_after = (share_sum > 12'(SHARE_MAX)) ? SHARE_MAX : SHARE_W'(share_sum);
    end
    if (o_m_arvalid && ar_sel_bg) begin
      share_after = (12'(share_r) < share_cost) ? '0 : share_r - SHARE_W'(share_cost);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) share_r <= '0;
    else if (ar_take) share_r <= share_after;
  end

  assign bg_first = (share_after >= SHARE_DUE);

  // ---------------------------------------------------------------------------
  // Background age
  // ---------------------------------------------------------------------------
  // A client's age counts the cycles in which it offers a background AR and
  // restarts when any AR of the client is taken. A read of B beats is due
  // once the age reaches BG_BEAT_AGE x max(B, 2), and it is then taken as
  // write-path traffic for that burst, beat limit or not. Background reads
  // therefore take at most one beat in BG_BEAT_AGE cycles of a write path
  // that never pauses. The due flag is registered, and the request it was
  // set for stays on offer until it is taken.
  localparam int unsigned BG_BEAT_AGE = 16;
  localparam int unsigned RD_AGE_MAX = 256 * BG_BEAT_AGE;
  localparam int unsigned RD_AGE_W = $clog2(RD_AGE_MAX + 1);
  localparam int unsigned BEAT_AGE_LSB = $clog2(BG_BEAT_AGE);

  logic [N_CLIENTS-1:0] ar_due_r;

  for (genvar c = 0; c < N_CLIENTS; c++) begin : g_bg_age
    logic [RD_AGE_W-1:0] age_r;
    logic [RD_AGE_W-1:0] age_next;
    logic [         8:0] due_beats;
    logic                due_r;

    assign age_next = o_c_ar_ready[c] ? '0 :
        (ar_bg_req[c] && age_r != RD_AGE_W'(RD_AGE_MAX)) ? age_r + 1'b1 : age_r;
    assign due_beats = (i_c_ar[c].len == '0) ? 9'd2 : {1'b0, i_c_ar[c].len} + 9'd1;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        age_r <= '0;
        due_r <= 1'b0;
      end else begin
        age_r <= age_next;
        due_r <= ar_bg_req[c] && !o_c_ar_ready[c] && (age_next[RD_AGE_W-1:BEAT_AGE_LSB] >= due_beats);
      end
    end

    assign ar_due_r[c] = due_r;
  end

  // ---------------------------------------------------------------------------
  // Next AR client
  // ---------------------------------------------------------------------------
  // Counts are taken as they will be once the AR on the master is taken,
  // because the select moves only then. A background read fits if no
  // write-path read waits or is outstanding, or if background beats
  // outstanding stay within BG_READ_BEATS with it.
  assign wp_active    = (wp_out_r != '0) || (ar_wp_req != '0);
  assign bg_out_after = (o_m_arvalid && ar_sel_bg) ? bg_out_r + CNT_W'(ar_sel_beats) : bg_out_r;

  assign ar_wp_req = i_c_ar_valid & ~i_c_ar_bg;
  assign ar_bg_req = i_c_ar_valid & i_c_ar_bg;

  for (genvar c = 0; c < N_CLIENTS; c++) begin : g_ar_fit
    logic [CNT_W:0] total;
    assign total = {1'b0, bg_out_after} + (CNT_W + 1)'({1'b0, i_c_ar[c].len}) + 1'b1;
    assign ar_bg_fit[c] = ar_bg_req[c] && (!wp_active || (total <= {1'b0, BG_READ_BEATS}));
  end

  // The request on the master is not a candidate, its next one may be. A due
  // background read goes first.
  logic [N_CLIENTS-1:0] ar_due_cand;

  always_comb begin
    logic [N_CLIENTS-1:0] wp_cand;
    logic [N_CLIENTS-1:0] bg_cand;
    wp_cand     = ar_wp_req;
    bg_cand     = ar_bg_fit;
    ar_due_cand = ar_bg_req & ar_due_r;
    if (o_m_arvalid) begin
      wp_cand[ar_sel_r]     = 1'b0;
      bg_cand[ar_sel_r]     = 1'b0;
      ar_due_cand[ar_sel_r] = 1'b0;
    end
    if (ar_due_cand != '0) ar_cand = ar_due_cand;
    else if (bg_first && bg_cand != '0) ar_cand = bg_cand;
    else if (wp_cand != '0) ar_cand = wp_cand;
    else ar_cand = bg_cand;
  end

  always_comb begin
    ar_pick_any = 1'b0;
    ar_pick     = ar_sel_r;
    for (int unsigned step = N_CLIENTS; step > 0; step--) begin
      int unsigned c;
      c = int'(ar_sel_r) + step;
      if (c >= N_CLIENTS) c = c - N_CLIENTS;
      if (ar_cand[c]) begin
        ar_pick_any = 1'b1;
        ar_pick     = SRC_W'(c);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_sel_r    <= PARK_CLIENT;
      ar_picked_r <= 1'b0;
    end else if (!ar_lock) begin
      ar_picked_r <= ar_pick_any;
      ar_sel_r    <= ar_pick_any ? ar_pick : PARK_CLIENT;
    end
  end

  // ---------------------------------------------------------------------------
  // R routing
  // ---------------------------------------------------------------------------
  logic [SRC_W-1:0] r_client;

  assign r_client   = i_m_rid[M_ID_W-1-:SRC_W];
  assign o_c_r.id   = i_m_rid[IID_W-1:0];
  assign o_c_r.data = i_m_rdata;
  assign o_c_r.resp = i_m_rresp;
  assign o_c_r.last = i_m_rlast;

  for (genvar c = 0; c < N_CLIENTS; c++) begin : g_r_route
    assign o_c_r_valid[c] = run_r && i_m_rvalid && (r_client == c);
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FJ_ASSERT
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_m_arvalid && !i_m_arready) |=> (o_m_arvalid && $stable(
      {o_m_arid, o_m_araddr, o_m_arlen}
  )))
  else $error("fj_mem_port: AR changed before ready");

  localparam int unsigned PAGE_LSB = 12;
  localparam int unsigned BEAT_LSB = 4;
  localparam logic [CNT_W-1:0] CNT_MAX = '1;

  // Traffic classes. Helper registers hold the state of the cycle before, in
  // which the select was made.
  logic ar_shown_r;
  logic wp_active_r;
  logic ar_due_sel_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_shown_r   <= 1'b0;
      wp_active_r  <= 1'b0;
      ar_due_sel_r <= 1'b0;
    end else begin
      ar_shown_r  <= ar_lock;
      wp_active_r <= wp_active;
      if (!ar_lock) ar_due_sel_r <= (ar_due_cand != '0);
    end
  end

  a_bg_ar_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_m_arvalid && ar_sel_bg && !ar_shown_r && wp_active_r && !ar_due_sel_r) |->
      ({1'b0, bg_out_r} + (CNT_W + 1)'(ar_sel_beats) <= {1'b0, BG_READ_BEATS}))
  else $error("fj_mem_port: background AR over the beat limit");

  a_read_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      r_seen_r |-> (r_seen_bg ? (bg_out_r != '0) : (wp_out_r != '0)))
  else $error("fj_mem_port: R beat of a class with no read outstanding");

  a_read_count_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ar_take |-> ({1'b0, ar_sel_bg ? bg_out_r : wp_out_r} + (CNT_W + 1)'(ar_sel_beats) <= {1'b0, CNT_MAX}))
  else $error("fj_mem_port: read beat count overflow");

  // Background wait, not counted while the master AR is stalled
  localparam int unsigned BG_WAIT_SLACK = 8;

  for (genvar c = 0; c < N_CLIENTS; c++) begin : g_bg_wait
    logic [12:0] wait_r;
    logic [12:0] wait_max;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || o_c_ar_ready[c]) wait_r <= '0;
      else if (ar_bg_req[c] && !ar_lock && wait_r != '1) wait_r <= wait_r + 1'b1;
    end

    assign wait_max = 13'(BG_BEAT_AGE) * ((i_c_ar[c].len == '0) ? 13'd2 : 13'(i_c_ar[c].len) + 13'd1) +
        13'(BG_WAIT_SLACK);

    a_bg_ar_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !ar_bg_req[c] || wait_r <= wait_max)
    else $error("fj_mem_port: client %0d background AR waited over %0d cycles", c, wait_max);
  end

  for (genvar c = 0; c < N_CLIENTS; c++) begin : g_client_checks
    a_client_ar_class_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_c_ar_valid[c] && !o_c_ar_ready[c]) |=> $stable(
        i_c_ar_bg[c]
    ))
    else $error("fj_mem_port: client %0d changed AR class before ready", c);

    a_ar_no_4k_cross :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_c_ar_valid[c] |-> ({1'b0, i_c_ar[c].addr[PAGE_LSB-1:BEAT_LSB]} + {1'b0, i_c_ar[c].len}) <= 9'd255)
    else $error("fj_mem_port: client %0d AR crosses 4 KB", c);

    a_client_ar_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_c_ar_valid[c] && !o_c_ar_ready[c]) |=> (i_c_ar_valid[c] && $stable(
        i_c_ar[c]
    )))
    else $error("fj_mem_port: client %0d dropped AR before ready", c);
  end
`endif

endmodule
