// =============================================================================
// fj_mem_port_fv.sv : formal properties of fj_mem_port
// =============================================================================

module fj_mem_port_fv
  import fj_cpr_pkg::*;
#(
    parameter  int unsigned N_CLIENTS = 2,
    parameter  int unsigned ADDR_W    = 16,
    localparam int unsigned SEQ_W     = 3,
    localparam int unsigned BEAT_W    = 2,
    localparam int unsigned ORD_W     = 4,
    localparam int unsigned WIN_W     = ADDR_W - 12
) (
    input logic                                               i_clk,
    input logic                                               i_rst_n,
    input logic   [N_CLIENTS-1:0]                             i_aw_valid,
    input logic   [N_CLIENTS-1:0][     ADDR_W-1:0]            i_aw_addr,
    input logic   [N_CLIENTS-1:0]                             i_w_valid,
    input logic   [N_CLIENTS-1:0]                             i_ar_valid,
    input mem_a_t [N_CLIENTS-1:0]                             i_ar,
    input logic                                               i_m_awready,
    input logic                                               i_m_wready,
    input logic                                               i_m_bvalid,
    input logic   [   M_ID_W-1:0]                             i_m_bid,
    input logic   [          1:0]                             i_m_bresp,
    input logic                                               i_m_arready,
    input logic                                               i_m_rvalid,
    input logic   [   M_ID_W-1:0]                             i_m_rid,
    input logic   [          3:0]                             i_m_rdata,
    input logic   [          1:0]                             i_m_rresp,
    input logic                                               i_m_rlast,
    input logic   [N_CLIENTS-1:0]                             i_guard_en,
    input logic   [N_CLIENTS-1:0][NUM_REGIONS-1:0][WIN_W-1:0] i_guard_base,
    input logic   [N_CLIENTS-1:0][NUM_REGIONS-1:0][  WIN_W:0] i_guard_pages,
    input logic   [    ORD_W-1:0]                             i_pick,
    input logic   [N_CLIENTS-1:0]                             i_aw_bg,
    input logic   [N_CLIENTS-1:0]                             i_ar_bg,
    input logic                                               i_hold
);

  localparam int unsigned TAG_W = SRC_W + SEQ_W + 2 * BEAT_W;
  localparam int unsigned OUTSTANDING = 6;
  localparam int unsigned PAGE_LSB = 12;
  localparam int unsigned BEAT_LSB = 4;
  localparam int unsigned BG_READ_BEATS = 8;
  localparam int unsigned CNT_W = 12;

  typedef struct packed {
    logic [SRC_W-1:0]  client;
    logic [SEQ_W-1:0]  seq;
    logic [BEAT_W-1:0] beat;
    logic [BEAT_W-1:0] len;
  } tag_t;

  typedef struct packed {
    logic [SRC_W-1:0] client;
    logic [SEQ_W-1:0] seq;
  } burst_t;

  // Burst length of every client and sequence number, 0 to 2
  function automatic logic [BEAT_W-1:0] burst_len(input int unsigned client,
                                                  input logic [SEQ_W-1:0] seq);
    return BEAT_W'((int'(seq) + client) % 3);
  endfunction

  // ---------------------------------------------------------------------------
  // Configuration held from reset
  // ---------------------------------------------------------------------------
  // Windows are drawn from the pages that the narrowed address can reach.
  logic    [N_CLIENTS-1:0]                  guard_en_r;
  region_t [N_CLIENTS-1:0][NUM_REGIONS-1:0] guard_win_r;
  logic    [    ORD_W-1:0]                  pick_r;
  logic    [N_CLIENTS-1:0]                  aw_bg_r;
  logic    [N_CLIENTS-1:0]                  ar_bg_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      guard_en_r <= i_guard_en;
      for (int c = 0; c < N_CLIENTS; c++) begin
        for (int k = 0; k < NUM_REGIONS; k++) begin
          guard_win_r[c][k].base  <= PAGE_W'(i_guard_base[c][k]);
          guard_win_r[c][k].pages <= 24'(i_guard_pages[c][k]);
        end
      end
      pick_r  <= i_pick;
      aw_bg_r <= i_aw_bg;
      ar_bg_r <= i_ar_bg;
    end
  end

  // Background bursts are one or two beats
  function automatic logic [BEAT_W-1:0] client_len(input int unsigned client,
                                                   input logic [SEQ_W-1:0] seq);
    logic [BEAT_W-1:0] len;
    len = burst_len(client, seq);
    if (aw_bg_r[client] && len > 1) len = 1;
    return len;
  endfunction

  // Outside every window of a client
  function automatic logic outside(input int unsigned client, input logic [ADDR_W-1:0] addr);
    logic [PAGE_W+1:0] page;
    logic              in_window;
    page = (PAGE_W + 2)'(addr[ADDR_W-1:PAGE_LSB]);
    in_window = 1'b0;
    for (int k = 0; k < NUM_REGIONS; k++) begin
      if (page >= (PAGE_W + 2)'(guard_win_r[client][k].base) &&
          page < (PAGE_W + 2)'(guard_win_r[client][k].base) + (PAGE_W + 2)'(guard_win_r[client][k].pages))
        in_window = 1'b1;
    end
    return guard_en_r[client] && !in_window;
  endfunction

  // ---------------------------------------------------------------------------
  // Port under test
  // ---------------------------------------------------------------------------
  logic   [N_CLIENTS-1:0] c_aw_valid;
  logic   [N_CLIENTS-1:0] c_aw_ready;
  logic   [N_CLIENTS-1:0] c_aw_sel;
  mem_a_t [N_CLIENTS-1:0] c_aw;
  mem_a_t [N_CLIENTS-1:0] c_ar;
  logic   [N_CLIENTS-1:0] c_w_valid;
  logic   [N_CLIENTS-1:0] c_w_ready;
  mem_w_t [N_CLIENTS-1:0] c_w;
  logic   [N_CLIENTS-1:0] c_b_valid;
  mem_b_t                 c_b;
  logic   [N_CLIENTS-1:0] c_ar_valid;
  logic   [N_CLIENTS-1:0] c_ar_ready;
  logic   [N_CLIENTS-1:0] c_r_valid;
  mem_r_t                 c_r;
  logic                   m_awvalid;
  logic   [   M_ID_W-1:0] m_awid;
  logic   [   ADDR_W-1:0] m_awaddr;
  logic   [          7:0] m_awlen;
  logic   [          2:0] m_awsize;
  logic   [          1:0] m_awburst;
  logic                   m_wvalid;
  beat_t                  m_wdata;
  strb_t                  m_wstrb;
  logic                   m_wlast;
  logic                   m_bready;
  logic                   m_arvalid;
  logic   [   M_ID_W-1:0] m_arid;
  logic   [   ADDR_W-1:0] m_araddr;
  logic   [          7:0] m_arlen;
  logic   [          2:0] m_arsize;
  logic   [          1:0] m_arburst;
  logic                   m_rready;
  logic                   guard_hit;
  logic   [    SRC_W-1:0] guard_client;
  pa_t                    guard_addr;

  fj_mem_port #(
      .N_CLIENTS(N_CLIENTS),
      .ADDR_W   (ADDR_W)
  ) u_port (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_c_aw_valid  (c_aw_valid),
      .o_c_aw_ready  (c_aw_ready),
      .i_c_aw        (c_aw),
      .i_c_aw_bg     (aw_bg_r),
      .o_c_aw_sel    (c_aw_sel),
      .i_c_w_valid   (c_w_valid),
      .o_c_w_ready   (c_w_ready),
      .i_c_w         (c_w),
      .o_c_b_valid   (c_b_valid),
      .o_c_b         (c_b),
      .i_c_ar_valid  (c_ar_valid),
      .o_c_ar_ready  (c_ar_ready),
      .i_c_ar        (c_ar),
      .i_c_ar_bg     (ar_bg_r),
      .o_c_r_valid   (c_r_valid),
      .o_c_r         (c_r),
      .i_bg_aw_hold  (i_hold),
      .o_m_awvalid   (m_awvalid),
      .i_m_awready   (i_m_awready),
      .o_m_awid      (m_awid),
      .o_m_awaddr    (m_awaddr),
      .o_m_awlen     (m_awlen),
      .o_m_awsize    (m_awsize),
      .o_m_awburst   (m_awburst),
      .o_m_wvalid    (m_wvalid),
      .i_m_wready    (i_m_wready),
      .o_m_wdata     (m_wdata),
      .o_m_wstrb     (m_wstrb),
      .o_m_wlast     (m_wlast),
      .i_m_bvalid    (i_m_bvalid),
      .o_m_bready    (m_bready),
      .i_m_bid       (i_m_bid),
      .i_m_bresp     (i_m_bresp),
      .o_m_arvalid   (m_arvalid),
      .i_m_arready   (i_m_arready),
      .o_m_arid      (m_arid),
      .o_m_araddr    (m_araddr),
      .o_m_arlen     (m_arlen),
      .o_m_arsize    (m_arsize),
      .o_m_arburst   (m_arburst),
      .i_m_rvalid    (i_m_rvalid),
      .o_m_rready    (m_rready),
      .i_m_rid       (i_m_rid),
      .i_m_rdata     (beat_t'(i_m_rdata)),
      .i_m_rresp     (i_m_rresp),
      .i_m_rlast     (i_m_rlast),
      .i_guard_en    (guard_en_r),
      .i_guard_win   (guard_win_r),
      .o_guard_hit   (guard_hit),
      .o_guard_client(guard_client),
      .o_guard_addr  (guard_addr)
  );

  // ---------------------------------------------------------------------------
  // Client models
  // ---------------------------------------------------------------------------
  // Every client issues numbered bursts, holds each request until it is
  // taken, and tags its W beats with client, burst, beat and length. A client
  // keeps at most OUTSTANDING bursts between AW and the end of W, so that
  // burst numbers do not wrap.
  logic [N_CLIENTS-1:0]                 c_aw_fire;
  logic [N_CLIENTS-1:0]                 c_w_fire;
  logic [N_CLIENTS-1:0]                 c_w_last_fire;
  logic [N_CLIENTS-1:0]                 c_ar_fire;
  logic [N_CLIENTS-1:0]                 c_w_blocked;
  logic [N_CLIENTS-1:0]                 c_w_aw_done;
  logic [N_CLIENTS-1:0]                 c_aw_outside;
  logic [N_CLIENTS-1:0][     SEQ_W-1:0] aw_seq_r;
  logic [N_CLIENTS-1:0][     SEQ_W-1:0] w_seq_r;
  logic [N_CLIENTS-1:0][    BEAT_W-1:0] w_beat_r;
  logic [N_CLIENTS-1:0][    ADDR_W-1:0] aw_addr_r;
  logic [N_CLIENTS-1:0][(1<<SEQ_W)-1:0] blocked_r;
  logic [N_CLIENTS-1:0][(1<<SEQ_W)-1:0] err_due_r;
  tag_t [N_CLIENTS-1:0]                 c_tag;

  for (genvar c = 0; c < N_CLIENTS; c++) begin : g_client
    logic [SEQ_W-1:0] in_flight;
    logic             room;

    assign in_flight        = aw_seq_r[c] - w_seq_r[c];
    assign room             = int'(in_flight) < OUTSTANDING;

    assign c_aw_fire[c]     = c_aw_valid[c] && c_aw_ready[c];
    assign c_w_fire[c]      = c_w_valid[c] && c_w_ready[c];
    assign c_w_last_fire[c] = c_w_fire[c] && c_w[c].last;
    assign c_ar_fire[c]     = c_ar_valid[c] && c_ar_ready[c];

    assign c_aw[c].addr     = PA_W'(aw_addr_r[c]);
    assign c_aw[c].len      = 8'(client_len(c, aw_seq_r[c]));
    assign c_aw[c].id       = IID_W'(aw_seq_r[c]);
    assign c_aw_outside[c]  = outside(c, aw_addr_r[c]);

    assign c_tag[c].client  = SRC_W'(c);
    assign c_tag[c].seq     = w_seq_r[c];
    assign c_tag[c].beat    = w_beat_r[c];
    assign c_tag[c].len     = client_len(c, w_seq_r[c]);
    assign c_w[c].data      = DATA_W'(c_tag[c]);
    assign c_w[c].strb      = STRB_W'(c_tag[c]);
    assign c_w[c].last      = (w_beat_r[c] == c_tag[c].len);

    // The burst being written has had its AW taken, or is the AW on offer
    assign c_w_aw_done[c]   = (in_flight != '0);
    assign c_w_blocked[c]   = c_w_aw_done[c] ? blocked_r[c][w_seq_r[c]] : c_aw_outside[c];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        c_aw_valid[c] <= 1'b0;
        c_w_valid[c]  <= 1'b0;
        c_ar_valid[c] <= 1'b0;
        aw_seq_r[c]   <= '0;
        w_seq_r[c]    <= '0;
        w_beat_r[c]   <= '0;
        blocked_r[c]  <= '0;
        err_due_r[c]  <= '0;
      end else begin
        if (!c_aw_valid[c] || c_aw_fire[c]) begin
          c_aw_valid[c] <= i_aw_valid[c] && room && !(c_aw_fire[c] && int'(in_flight) == OUTSTANDING - 1);
          aw_addr_r[c] <= i_aw_addr[c];
        end
        if (c_aw_fire[c]) begin
          aw_seq_r[c]               <= aw_seq_r[c] + 1'b1;
          blocked_r[c][aw_seq_r[c]] <= c_aw_outside[c];
        end

        if (!c_w_valid[c] || c_w_fire[c]) c_w_valid[c] <= i_w_valid[c];
        if (c_w_fire[c]) begin
          if (c_w[c].last) begin
            w_beat_r[c] <= '0;
            w_seq_r[c]  <= w_seq_r[c] + 1'b1;
          end else begin
            w_beat_r[c] <= w_beat_r[c] + 1'b1;
          end
        end

        if (!c_ar_valid[c] || c_ar_fire[c]) begin
          c_ar_valid[c] <= i_ar_valid[c];
          c_ar[c]       <= i_ar[c];
        end

        // Guard errors still to be answered, by burst number
        if (c_w_last_fire[c] && c_w_blocked[c]) err_due_r[c][w_seq_r[c]] <= 1'b1;
        if (c_b_valid[c] && !i_m_bvalid) err_due_r[c][c_b.id[SEQ_W-1:0]] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Master side
  // ---------------------------------------------------------------------------
  logic                    m_aw_fire;
  logic                    m_w_fire;
  logic                    m_ar_fire;
  tag_t                    m_tag;
  burst_t                  m_aw_burst;
  burst_t                  m_w_burst;
  logic                    burst_open_r;
  tag_t                    burst_tag_r;
  logic        [ORD_W-1:0] aw_count_r;
  logic        [ORD_W-1:0] w_count_r;
  logic signed [  ORD_W:0] lead_r;
  logic                    pick_aw_seen_r;
  logic                    pick_w_seen_r;
  burst_t                  pick_aw_r;
  burst_t                  pick_w_r;

  assign m_aw_fire  = m_awvalid && i_m_awready;
  assign m_w_fire   = m_wvalid && i_m_wready;
  assign m_ar_fire  = m_arvalid && i_m_arready;
  assign m_tag      = tag_t'(m_wdata[TAG_W-1:0]);
  assign m_aw_burst = {m_awid[M_ID_W-1-:SRC_W], m_awid[SEQ_W-1:0]};
  assign m_w_burst  = {m_tag.client, m_tag.seq};

  // Open burst and ordinal numbers of master AWs and W bursts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      burst_open_r   <= 1'b0;
      aw_count_r     <= '0;
      w_count_r      <= '0;
      lead_r         <= '0;
      pick_aw_seen_r <= 1'b0;
      pick_w_seen_r  <= 1'b0;
    end else begin
      if (m_w_fire) begin
        burst_open_r <= !m_wlast;
        burst_tag_r  <= m_tag;
        if (m_wlast) w_count_r <= w_count_r + 1'b1;
      end
      if (m_aw_fire) aw_count_r <= aw_count_r + 1'b1;
      lead_r <= lead_r + (ORD_W + 1)'(m_aw_fire) - (ORD_W + 1)'(m_w_fire && m_wlast);
      if (m_aw_fire && aw_count_r == pick_r && !pick_aw_seen_r) begin
        pick_aw_seen_r <= 1'b1;
        pick_aw_r      <= m_aw_burst;
      end
      if (m_w_fire && !burst_open_r && w_count_r == pick_r && !pick_w_seen_r) begin
        pick_w_seen_r <= 1'b1;
        pick_w_r      <= m_w_burst;
      end
    end
  end

  // Per-cycle correspondences
  logic [N_CLIENTS-1:0] aw_match;
  logic [N_CLIENTS-1:0] w_match;
  logic [N_CLIENTS-1:0] ar_match;
  logic [N_CLIENTS-1:0] b_expect;
  logic [N_CLIENTS-1:0] r_expect;
  logic [N_CLIENTS-1:0] aw_lost;
  logic [N_CLIENTS-1:0] w_lost;
  logic [N_CLIENTS-1:0] err_bad;
  logic                 m_aw_outside;

  for (genvar c = 0; c < N_CLIENTS; c++) begin : g_match
    assign aw_match[c] = c_aw_fire[c] && !c_aw_outside[c] &&
        m_awid == {SRC_W'(c), c_aw[c].id} && m_awaddr == aw_addr_r[c] && m_awlen == c_aw[c].len;
    assign w_match[c] = c_w_fire[c] && !c_w_blocked[c] &&
        m_wdata == c_w[c].data && m_wstrb == c_w[c].strb && m_wlast == c_w[c].last;
    assign ar_match[c] = c_ar_fire[c] &&
        m_arid == {SRC_W'(c), c_ar[c].id} && m_araddr == c_ar[c].addr[ADDR_W-1:0] && m_arlen == c_ar[c].len;
    assign b_expect[c] = i_m_bvalid && (i_m_bid[M_ID_W-1-:SRC_W] == SRC_W'(c));
    assign r_expect[c] = i_m_rvalid && (i_m_rid[M_ID_W-1-:SRC_W] == SRC_W'(c));
    assign aw_lost[c] = c_aw_fire[c] && (m_aw_fire == c_aw_outside[c]);
    assign w_lost[c] = c_w_fire[c] && (m_w_fire == c_w_blocked[c]);
    assign err_bad[c] = c_b_valid[c] && !i_m_bvalid &&
        (c_b.resp != AXI_SLVERR || c_b.id[IID_W-1:SEQ_W] != '0 || !err_due_r[c][c_b.id[SEQ_W-1:0]]);
  end

  assign m_aw_outside = outside(int'(m_awid[M_ID_W-1-:SRC_W]), m_awaddr);

  // Responses are routed from the second cycle after reset
  logic live_r;

  always_ff @(posedge i_clk) live_r <= i_rst_n;

  // Master handshake history
  logic aw_stall_r;
  logic w_stall_r;
  logic [M_ID_W+ADDR_W+7:0] aw_prev_r;
  logic [TAG_W:0] w_prev_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_stall_r <= 1'b0;
      w_stall_r  <= 1'b0;
    end else begin
      aw_stall_r <= m_awvalid && !i_m_awready;
      w_stall_r  <= m_wvalid && !i_m_wready;
    end
    aw_prev_r <= {m_awid, m_awaddr, m_awlen};
    w_prev_r  <= {m_tag, m_wlast};
  end

  // ---------------------------------------------------------------------------
  // Traffic classes
  // ---------------------------------------------------------------------------
  // Read beats in flight are counted per class from the master handshakes.
  // A legal slave returns R only for an ID in use and a class with beats
  // outstanding, which the proof assumes and the random twin tracks.
  logic                   m_aw_bg;
  logic                   m_ar_bg;
  logic                   r_bg;
  logic                   r_legal;
  logic                   legal_r;
  logic                   ar_stall_r;
  logic                   hold_prev_r;
  logic                   hold_prev2_r;
  logic                   wp_aw_prev_r;
  logic                   wp_active_prev_r;
  logic                   bg_aw_start;
  logic                   bg_ar_start;
  logic [      CNT_W-1:0] bg_out_r;
  logic [      CNT_W-1:0] wp_out_r;
  logic [      CNT_W-1:0] ar_beats;
  logic [(1<<M_ID_W)-1:0] id_used_r;

  assign m_aw_bg = aw_bg_r[m_awid[M_ID_W-1-:SRC_W]];
  assign m_ar_bg = ar_bg_r[m_arid[M_ID_W-1-:SRC_W]];
  assign r_bg = ar_bg_r[i_m_rid[M_ID_W-1-:SRC_W]];
  assign r_legal     = !i_m_rvalid || (id_used_r[i_m_rid] && (r_bg ? (bg_out_r != '0) : (wp_out_r != '0)));
  assign bg_aw_start = m_awvalid && m_aw_bg && !aw_stall_r;
  assign bg_ar_start = m_arvalid && m_ar_bg && !ar_stall_r;
  assign ar_beats = CNT_W'(m_arlen) + 1'b1;

  // Background read age of each client as the port defines it: cycles with
  // a background request up since the client's last handshake. A start whose
  // client is past its due age may ignore the read limit.
  localparam int unsigned BG_BEAT_AGE = 16;
  localparam int unsigned AGE_W = 13;

  logic [N_CLIENTS-1:0][AGE_W-1:0] ar_age_r;
  logic                            ar_start_due;
  logic [            AGE_W-1:0]    ar_due_age;

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < N_CLIENTS; c++) begin
      if (!i_rst_n || c_ar_fire[c]) ar_age_r[c] <= '0;
      else if (c_ar_valid[c] && ar_bg_r[c] && ar_age_r[c] != '1) ar_age_r[c] <= ar_age_r[c] + 1'b1;
    end
  end

  assign ar_due_age   = AGE_W'(BG_BEAT_AGE) * ((ar_beats < 2) ? AGE_W'(2) : AGE_W'(ar_beats));
  assign ar_start_due = ar_age_r[m_arid[M_ID_W-1-:SRC_W]] > ar_due_age;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      legal_r          <= 1'b1;
      ar_stall_r       <= 1'b0;
      hold_prev_r      <= 1'b0;
      hold_prev2_r     <= 1'b0;
      wp_aw_prev_r     <= 1'b0;
      wp_active_prev_r <= 1'b0;
      bg_out_r         <= '0;
      wp_out_r         <= '0;
      id_used_r        <= '0;
    end else begin
      legal_r          <= legal_r && r_legal;
      ar_stall_r       <= m_arvalid && !i_m_arready;
      hold_prev_r      <= i_hold;
      hold_prev2_r     <= hold_prev_r;
      wp_aw_prev_r     <= (c_aw_valid & ~aw_bg_r) != '0;
      wp_active_prev_r <= (wp_out_r != '0) || ((c_ar_valid & ~ar_bg_r) != '0);
      if (m_ar_fire) id_used_r[m_arid] <= 1'b1;
      bg_out_r <= bg_out_r + ((m_ar_fire && m_ar_bg) ? ar_beats : '0) - CNT_W'(i_m_rvalid && r_bg);
      wp_out_r <= wp_out_r + ((m_ar_fire && !m_ar_bg) ? ar_beats : '0) - CNT_W'(i_m_rvalid && !r_bg);
    end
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

  // Client requests stay in_window their 4 KB page
  for (genvar c = 0; c < N_CLIENTS; c++) begin : g_assume
    always_comb begin
      assume (9'(i_aw_addr[c][PAGE_LSB-1:BEAT_LSB]) + 9'd2 <= 9'd255);
      assume (9'(i_ar[c].addr[PAGE_LSB-1:BEAT_LSB]) + 9'(i_ar[c].len) <= 9'd255);
    end
  end

  always_comb begin
    if (i_rst_n) assume (r_legal);
  end

  // Background writes start with the hold low in the two cycles before, with
  // no write-path AW waiting and with no write data owed
  a_bg_aw_hold :
  assert property (@(posedge i_clk) !i_rst_n || !bg_aw_start || (!hold_prev_r && !hold_prev2_r));
  a_bg_aw_alone :
  assert property (@(posedge i_clk) !i_rst_n || !bg_aw_start || (!wp_aw_prev_r && lead_r == 0 && !burst_open_r));
  a_bg_aw_len :
  assert property (@(posedge i_clk) !i_rst_n || !(m_awvalid && m_aw_bg) || (m_awlen <= 8'd1));

  // A background read started behind write-path reads keeps at most
  // BG_READ_BEATS background beats outstanding
  a_bg_ar_limit :
  assert property (@(posedge i_clk) !i_rst_n || !legal_r || !(bg_ar_start && wp_active_prev_r) || ar_start_due ||
      ({1'b0, bg_out_r} + {1'b0, ar_beats} <= (CNT_W + 1)'(BG_READ_BEATS)));

  // One handshake per client channel and cycle, each matched on the master
  a_aw_one :
  assert property (@(posedge i_clk) !i_rst_n || ((c_aw_fire & (c_aw_fire - 1'b1)) == '0));
  a_aw_pass :
  assert property (@(posedge i_clk) !i_rst_n || !m_aw_fire || (aw_match != '0));
  a_aw_kept :
  assert property (@(posedge i_clk) !i_rst_n || (aw_lost == '0));
  a_w_pass :
  assert property (@(posedge i_clk) !i_rst_n || !m_w_fire || (w_match != '0));
  a_w_kept :
  assert property (@(posedge i_clk) !i_rst_n || (w_lost == '0));
  a_w_has_aw :
  assert property (@(posedge i_clk) !i_rst_n || ((c_w_fire & ~c_w_aw_done & ~c_aw_valid) == '0));
  a_ar_pass :
  assert property (@(posedge i_clk) !i_rst_n || (m_ar_fire == (c_ar_fire != '0)) && (!m_ar_fire || ar_match != '0));

  // Guard
  a_guard_out :
  assert property (@(posedge i_clk) !i_rst_n || !m_awvalid || !m_aw_outside);
  a_guard_error :
  assert property (@(posedge i_clk) !i_rst_n || (err_bad == '0));

  // One burst at a time on W, beats in order, last on the final beat
  a_w_burst :
  assert property (@(posedge i_clk) !i_rst_n || !m_w_fire ||
      (burst_open_r ? (m_w_burst == {burst_tag_r.client, burst_tag_r.seq} &&
                       m_tag.beat == burst_tag_r.beat + 1'b1)
                    : (m_tag.beat == '0)));
  a_w_last :
  assert property (@(posedge i_clk) !i_rst_n || !m_w_fire || (m_wlast == (m_tag.beat == m_tag.len)));

  // W bursts follow the AW order; a W burst ahead of its AW needs that AW on offer
  a_w_order :
  assert property (@(posedge i_clk) !i_rst_n || !(pick_aw_seen_r && pick_w_seen_r) || (pick_aw_r == pick_w_r));
  a_w_ahead :
  assert property (@(posedge i_clk) !i_rst_n || !m_w_fire || burst_open_r || (lead_r > 0) ||
      (m_awvalid && m_aw_burst == m_w_burst && lead_r == 0));

  // Master handshakes held until taken
  a_aw_held :
  assert property (@(posedge i_clk) !i_rst_n || !aw_stall_r || (m_awvalid && aw_prev_r == {m_awid, m_awaddr, m_awlen}));
  a_w_held :
  assert property (@(posedge i_clk) !i_rst_n || !w_stall_r || (m_wvalid && w_prev_r == {m_tag, m_wlast}));

  // Response routing
  a_b_route :
  assert property (@(posedge i_clk) !i_rst_n || !live_r || !i_m_bvalid ||
      (c_b_valid == b_expect && c_b.id == i_m_bid[IID_W-1:0] && c_b.resp == i_m_bresp));
  a_b_one :
  assert property (@(posedge i_clk) !i_rst_n || ((c_b_valid & (c_b_valid - 1'b1)) == '0));
  a_r_route :
  assert property (@(posedge i_clk) !i_rst_n || !live_r || !i_m_rvalid ||
      (c_r_valid == r_expect && c_r.id == i_m_rid[IID_W-1:0] && c_r.data == beat_t'(i_m_rdata) && c_r.last == i_m_rlast));

  c_guard_error :
  cover property (@(posedge i_clk) i_rst_n && c_b_valid[N_CLIENTS-1] && !i_m_bvalid);
  c_w_before_aw :
  cover property (@(posedge i_clk) i_rst_n && m_w_fire && m_wlast && lead_r == 0 && m_tag.len != '0);
  c_order_pair :
  cover property (@(posedge i_clk) i_rst_n && pick_aw_seen_r && pick_w_seen_r && pick_r == 4'd2);
  c_bg_aw_start :
  cover property (@(posedge i_clk) i_rst_n && bg_aw_start && lead_r == 0 && aw_count_r != '0);
  c_bg_ar_limited :
  cover property (@(posedge i_clk) i_rst_n && bg_ar_start && wp_active_prev_r && bg_out_r != '0);
`else
  for (genvar c = 0; c < N_CLIENTS; c++) begin : g_assume
    m_aw_page :
    assume property (@(posedge i_clk) disable iff (!i_rst_n)
        i_aw_valid[c] |-> (9'(i_aw_addr[c][PAGE_LSB-1:BEAT_LSB]) + 9'd2 <= 9'd255));
  end

  a_aw_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) m_aw_fire |-> (aw_match != '0))
  else $error("fj_mem_port_fv: master AW matches no client AW");

  a_aw_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (c_aw_fire != '0) |-> (aw_lost == '0))
  else $error("fj_mem_port_fv: client AW lost or guarded AW passed");

  a_w_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) m_w_fire |-> (w_match != '0))
  else $error("fj_mem_port_fv: master W matches no client W");

  a_w_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (c_w_fire != '0) |-> (w_lost == '0))
  else $error("fj_mem_port_fv: client W lost or guarded W passed");

  a_guard_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) m_awvalid |-> !m_aw_outside)
  else $error("fj_mem_port_fv: AW outside its windows on the master");

  a_guard_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (c_b_valid != '0 && !i_m_bvalid) |-> (err_bad == '0))
  else $error("fj_mem_port_fv: guard error without a dropped burst");

  a_w_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (m_w_fire && !m_wlast) |=> (!m_w_fire || (m_w_burst == $past(
      m_w_burst
  ) && m_tag.beat == $past(
      m_tag.beat
  ) + 1'b1)))
  else $error("fj_mem_port_fv: W bursts interleaved");

  a_w_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pick_aw_seen_r && pick_w_seen_r) |-> (pick_aw_r == pick_w_r))
  else $error("fj_mem_port_fv: W burst %0d out of AW order", pick_r);

  a_w_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (m_w_fire && !burst_open_r && lead_r <= 0) |-> (m_awvalid && m_aw_burst == m_w_burst && lead_r == 0))
  else $error("fj_mem_port_fv: W burst ahead of any AW");

  a_aw_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (m_awvalid && !i_m_awready) |=> (m_awvalid && $stable(
      {m_awid, m_awaddr, m_awlen}
  )))
  else $error("fj_mem_port_fv: AW changed before ready");

  a_w_has_aw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (c_w_fire & ~c_w_aw_done & ~c_aw_valid) == '0)
  else $error("fj_mem_port_fv: W taken before its AW was offered");

  a_ar_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) m_ar_fire |-> (ar_match != '0))
  else $error("fj_mem_port_fv: master AR matches no client AR");

  a_w_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) m_w_fire |-> (m_wlast == (m_tag.beat == m_tag.len)))
  else $error("fj_mem_port_fv: WLAST not on the final beat");

  a_w_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (m_wvalid && !i_m_wready) |=> (m_wvalid && $stable(
      {m_tag, m_wlast}
  )))
  else $error("fj_mem_port_fv: W changed before ready");

  a_b_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(c_b_valid))
  else $error("fj_mem_port_fv: B to two clients");

  a_b_route :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (live_r && i_m_bvalid) |-> (c_b_valid == b_expect && c_b.id == i_m_bid[IID_W-1:0] && c_b.resp == i_m_bresp))
  else $error("fj_mem_port_fv: B routed to the wrong client");

  a_r_route :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (live_r && i_m_rvalid) |-> (c_r_valid == r_expect))
  else $error("fj_mem_port_fv: R routed to the wrong client");

  a_bg_aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bg_aw_start |-> (!hold_prev_r && !hold_prev2_r))
  else $error("fj_mem_port_fv: background AW started under the hold");

  a_bg_aw_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      bg_aw_start |-> (!wp_aw_prev_r && lead_r == 0 && !burst_open_r))
  else $error("fj_mem_port_fv: background AW started behind write-path traffic");

  a_bg_aw_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (m_awvalid && m_aw_bg) |-> (m_awlen <= 8'd1))
  else $error("fj_mem_port_fv: background AW longer than two beats");

  a_bg_ar_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (legal_r && bg_ar_start && wp_active_prev_r && !ar_start_due) |->
      ({1'b0, bg_out_r} + {1'b0, ar_beats} <= (CNT_W + 1)'(BG_READ_BEATS)))
  else $error("fj_mem_port_fv: background AR over the beat limit");
`endif

endmodule
