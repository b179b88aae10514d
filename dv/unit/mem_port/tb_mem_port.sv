// =============================================================================
// tb_mem_port.sv : unit testbench for the memory master port
// =============================================================================

module tb_mem_port;
  import fj_cpr_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 100000;
  localparam int unsigned NC = 4;
  localparam int unsigned AW = 36;
  localparam int unsigned NW = 120;
  localparam int unsigned NR = 120;
  localparam int unsigned MAXQ = 4096;
  localparam logic [23:0] WIN_BASE = 24'h00_0100;
  localparam logic [23:0] WIN_PAGES = 24'd16;
  localparam int unsigned RD_OPEN = 16;
  localparam int unsigned BG_READ_BEATS = 8;
  localparam int unsigned SHARE_WP_BEATS = 10;
  localparam int unsigned SHARE_BG_BEATS = 2;
  localparam int unsigned BG_BEAT_AGE = 16;

  logic clk;
  logic rst_n;
  int   errors;
  int   cycle;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL: watchdog after %0d cycles", cycle);
      $fatal(1);
    end
  end

  task automatic check(input logic ok, input string what);
    if (!ok) begin
      errors++;
      if (errors < 20) $display("ERROR @%0d: %s", cycle, what);
    end
  endtask

  // ===========================================================================
  // DUT
  // ===========================================================================
  logic    [    NC-1:0]                  c_aw_valid;
  logic    [    NC-1:0]                  c_aw_ready;
  mem_a_t  [    NC-1:0]                  c_aw;
  logic    [    NC-1:0]                  c_w_valid;
  logic    [    NC-1:0]                  c_w_ready;
  mem_w_t  [    NC-1:0]                  c_w;
  logic    [    NC-1:0]                  c_b_valid;
  mem_b_t                                c_b;
  logic    [    NC-1:0]                  c_ar_valid;
  logic    [    NC-1:0]                  c_ar_ready;
  mem_a_t  [    NC-1:0]                  c_ar;
  logic    [    NC-1:0]                  c_r_valid;
  mem_r_t                                c_r;
  logic    [    NC-1:0]                  c_aw_bg;
  logic    [    NC-1:0]                  c_ar_bg;
  logic                                  bg_aw_hold;
  logic    [    NC-1:0]                  c_aw_sel;
  logic                                  m_awvalid;
  logic                                  m_awready;
  logic    [M_ID_W-1:0]                  m_awid;
  logic    [    AW-1:0]                  m_awaddr;
  logic    [       7:0]                  m_awlen;
  logic    [       2:0]                  m_awsize;
  logic    [       1:0]                  m_awburst;
  logic                                  m_wvalid;
  logic                                  m_wready;
  beat_t                                 m_wdata;
  strb_t                                 m_wstrb;
  logic                                  m_wlast;
  logic                                  m_bvalid;
  logic                                  m_bready;
  logic    [M_ID_W-1:0]                  m_bid;
  logic    [       1:0]                  m_bresp;
  logic                                  m_arvalid;
  logic                                  m_arready;
  logic    [M_ID_W-1:0]                  m_arid;
  logic    [    AW-1:0]                  m_araddr;
  logic    [       7:0]                  m_arlen;
  logic    [       2:0]                  m_arsize;
  logic    [       1:0]                  m_arburst;
  logic                                  m_rvalid;
  logic                                  m_rready;
  logic    [M_ID_W-1:0]                  m_rid;
  beat_t                                 m_rdata;
  logic    [       1:0]                  m_rresp;
  logic                                  m_rlast;
  logic    [    NC-1:0]                  guard_en;
  region_t [    NC-1:0][NUM_REGIONS-1:0] guard_win;
  logic                                  guard_hit;
  logic    [ SRC_W-1:0]                  guard_client;
  pa_t                                   guard_addr;

  fj_mem_port #(
      .N_CLIENTS(NC),
      .ADDR_W   (AW)
  ) dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_c_aw_valid  (c_aw_valid),
      .o_c_aw_ready  (c_aw_ready),
      .i_c_aw        (c_aw),
      .i_c_aw_bg     (c_aw_bg),
      .o_c_aw_sel    (c_aw_sel),
      .i_c_w_valid   (c_w_valid),
      .o_c_w_ready   (c_w_ready),
      .i_c_w         (c_w),
      .o_c_b_valid   (c_b_valid),
      .o_c_b         (c_b),
      .i_c_ar_valid  (c_ar_valid),
      .o_c_ar_ready  (c_ar_ready),
      .i_c_ar        (c_ar),
      .i_c_ar_bg     (c_ar_bg),
      .o_c_r_valid   (c_r_valid),
      .o_c_r         (c_r),
      .i_bg_aw_hold  (bg_aw_hold),
      .o_m_awvalid   (m_awvalid),
      .i_m_awready   (m_awready),
      .o_m_awid      (m_awid),
      .o_m_awaddr    (m_awaddr),
      .o_m_awlen     (m_awlen),
      .o_m_awsize    (m_awsize),
      .o_m_awburst   (m_awburst),
      .o_m_wvalid    (m_wvalid),
      .i_m_wready    (m_wready),
      .o_m_wdata     (m_wdata),
      .o_m_wstrb     (m_wstrb),
      .o_m_wlast     (m_wlast),
      .i_m_bvalid    (m_bvalid),
      .o_m_bready    (m_bready),
      .i_m_bid       (m_bid),
      .i_m_bresp     (m_bresp),
      .o_m_arvalid   (m_arvalid),
      .i_m_arready   (m_arready),
      .o_m_arid      (m_arid),
      .o_m_araddr    (m_araddr),
      .o_m_arlen     (m_arlen),
      .o_m_arsize    (m_arsize),
      .o_m_arburst   (m_arburst),
      .i_m_rvalid    (m_rvalid),
      .o_m_rready    (m_rready),
      .i_m_rid       (m_rid),
      .i_m_rdata     (m_rdata),
      .i_m_rresp     (m_rresp),
      .i_m_rlast     (m_rlast),
      .i_guard_en    (guard_en),
      .i_guard_win   (guard_win),
      .o_guard_hit   (guard_hit),
      .o_guard_client(guard_client),
      .o_guard_addr  (guard_addr)
  );

  // ===========================================================================
  // Traffic plan
  // ===========================================================================
  // Write k of client c: beat data is a function of (c, k, beat), so the
  // slave can check every beat without a copy of the client state.
  pa_t        wr_addr       [NC][NW];
  logic [7:0] wr_len        [NC][NW];
  logic       wr_block      [NC][NW];
  logic       wr_bg         [NC][NW];
  logic       rd_bg         [NC][NR];
  pa_t        rd_addr       [NC][NR];
  logic [7:0] rd_len        [NC][NR];
  int         blocked_total;

  function automatic beat_t wr_beat(input int c, input int k, input int beat);
    return {32'(c), 32'(k), 32'(beat), 32'hA5A5_0000 ^ 32'(c * 977 + k * 31 + beat)};
  endfunction

  function automatic strb_t wr_strb(input int c, input int k, input int beat);
    return strb_t'(16'hFFFF ^ (16'(c + k + beat) << (beat % 3)));
  endfunction

  function automatic beat_t rd_beat(input logic [AW-1:0] addr, input int beat);
    return {addr[31:0], 32'(beat), ~addr[31:0], 32'h0BAD_F00D};
  endfunction

  // Clients 0 and 3 mix both read classes and mark background with iid[5],
  // so no iid is ever shared by two classes
  function automatic logic rd_mixed(input int c);
    return c == 0 || c == 3;
  endfunction

  function automatic iid_t rd_iid(input int c, input int k);
    return rd_mixed(c) ? {rd_bg[c][k], 5'(k % 32)} : iid_t'(k % 64);
  endfunction

  function automatic logic rd_class(input logic [M_ID_W-1:0] id);
    return rd_mixed(int'(id[M_ID_W-1-:SRC_W])) && id[IID_W-1];
  endfunction

  // Start anywhere in a page, never cross it
  task automatic random_addr(input logic [23:0] page, output pa_t addr, output logic [7:0] len);
    logic [7:0] slot;
    slot = 8'($urandom);
    len  = 8'($urandom_range(7));
    if (32'(slot) + 32'(len) > 255) len = 8'd255 - slot;
    addr = {page, slot, 4'h0};
  endtask

  task automatic make_plan();
    pa_t         addr;
    logic [23:0] page;
    logic [ 7:0] len;
    blocked_total = 0;
    for (int c = 0; c < NC; c++) begin
      for (int k = 0; k < NW; k++) begin
        wr_block[c][k] = 1'b0;
        page = WIN_BASE + 24'($urandom_range(WIN_PAGES - 1));
        // Client 2 is guarded and sometimes steps outside its window
        if (c == 2 && $urandom_range(4) == 0) begin
          page = ($urandom_range(1) == 0) ? WIN_BASE - 24'd1 : WIN_BASE + WIN_PAGES;
          wr_block[c][k] = 1'b1;
          blocked_total++;
        end
        random_addr(page, addr, len);
        // Half of client 2's writes are background bursts of one or two beats
        wr_bg[c][k] = (c == 2) && ($urandom_range(1) == 0);
        if (wr_bg[c][k]) begin
          len = 8'($urandom_range(1));
          if (addr[11:4] == 8'hFF) len = 8'd0;
        end
        wr_addr[c][k] = addr;
        wr_len[c][k]  = len;
      end
      for (int k = 0; k < NR; k++) begin
        random_addr(24'($urandom), addr, len);
        rd_addr[c][k] = addr;
        rd_len[c][k]  = len;
        rd_bg[c][k]   = rd_mixed(c) && ($urandom_range(1) == 0);
      end
    end
  endtask

  // ===========================================================================
  // Client models
  // ===========================================================================
  logic [NC-1:0] stop_clients;
  int            b_seen       [NC];
  int            r_bursts     [NC];
  int            aw_taken     [NC];
  int            ar_taken     [NC];
  logic          b_pending    [NC] [64];
  logic          b_err        [NC] [64];
  int            guard_next   [NC];
  int            guard_hits;

  for (genvar gc = 0; gc < NC; gc++) begin : g_client
    // AW
    initial begin
      c_aw_valid[gc] = 1'b0;
      c_aw[gc]       = '0;
      wait (rst_n);
      for (int k = 0; k < NW; k++) begin
        logic taken;
        repeat ($urandom_range(3)) @(negedge clk);
        @(negedge clk);
        c_aw_valid[gc]      = 1'b1;
        c_aw[gc].addr       = wr_addr[gc][k];
        c_aw[gc].len        = wr_len[gc][k];
        c_aw[gc].id         = iid_t'(k % 64);
        c_aw_bg[gc]         = wr_bg[gc][k];
        b_pending[gc][k%64] = 1'b1;
        b_err[gc][k%64]     = wr_block[gc][k];
        taken               = 1'b0;
        while (!taken) begin
          #1;
          taken = c_aw_ready[gc];
          @(negedge clk);
        end
        c_aw_valid[gc] = 1'b0;
        aw_taken[gc]++;
        // Keep fewer than 64 writes open so that an iid names one write
        while (aw_taken[gc] - b_seen[gc] > 32) @(negedge clk);
      end
    end

    // W, in the client's own AW order
    initial begin
      c_w_valid[gc] = 1'b0;
      c_w[gc]       = '0;
      wait (rst_n);
      for (int k = 0; k < NW; k++) begin
        for (int beat = 0; beat <= int'(wr_len[gc][k]); beat++) begin
          logic taken;
          repeat ($urandom_range(2)) @(negedge clk);
          c_w_valid[gc] = 1'b1;
          c_w[gc].data = wr_beat(gc, k, beat);
          c_w[gc].strb = wr_strb(gc, k, beat);
          c_w[gc].last = (beat == int'(wr_len[gc][k]));
          taken = 1'b0;
          while (!taken) begin
            #1;
            taken = c_w_ready[gc];
            @(negedge clk);
          end
          c_w_valid[gc] = 1'b0;
        end
      end
    end

    // AR
    initial begin
      c_ar_valid[gc] = 1'b0;
      c_ar[gc]       = '0;
      wait (rst_n);
      for (int k = 0; k < NR; k++) begin
        logic taken;
        repeat ($urandom_range(4)) @(negedge clk);
        c_ar_valid[gc] = 1'b1;
        c_ar[gc].addr  = rd_addr[gc][k];
        c_ar[gc].len   = rd_len[gc][k];
        c_ar[gc].id    = rd_iid(gc, k);
        c_ar_bg[gc]    = rd_bg[gc][k];
        taken = 1'b0;
        while (!taken) begin
          #1;
          taken = c_ar_ready[gc];
          @(negedge clk);
        end
        c_ar_valid[gc] = 1'b0;
        ar_taken[gc]++;
        while (ar_taken[gc] - r_bursts[gc] >= RD_OPEN) @(negedge clk);
      end
    end
  end

  // B, R and guard reports at the clients
  int r_beat[NC];

  always @(posedge clk) begin
    if (rst_n && !stop_clients[0]) begin
      for (int c = 0; c < NC; c++) begin
        if (c_b_valid[c]) begin
          check(b_pending[c][c_b.id], $sformatf("client %0d B for idle iid %0d", c, c_b.id));
          check(c_b.resp == (b_err[c][c_b.id] ? AXI_SLVERR : AXI_OKAY), $sformatf(
                "client %0d iid %0d resp %0d", c, c_b.id, c_b.resp));
          b_pending[c][c_b.id] = 1'b0;
          b_seen[c]++;
        end
        if (c_r_valid[c]) begin
          int k;
          k = r_bursts[c];
          check(k < NR && c_r.id == rd_iid(c, k), $sformatf("client %0d R id %0d", c, c_r.id));
          if (k < NR) begin
            check(c_r.data == rd_beat(rd_addr[c][k][AW-1:0] + AW'(r_beat[c] * 16), r_beat[c]),
                  $sformatf("client %0d R data burst %0d beat %0d", c, k, r_beat[c]));
            check(c_r.last == (r_beat[c] == int'(rd_len[c][k])), "R last");
          end
          if (c_r.last) begin
            r_bursts[c]++;
            r_beat[c] = 0;
          end else begin
            r_beat[c]++;
          end
        end
      end
      if (guard_hit) begin
        int c;
        int k;
        c = int'(guard_client);
        k = guard_next[c];
        while (k < NW && !wr_block[c][k]) k++;
        check(k < NW && guard_addr == wr_addr[c][k], $sformatf(
              "guard report client %0d addr %h", c, guard_addr));
        guard_next[c] = k + 1;
        guard_hits++;
      end
    end
  end

  // ===========================================================================
  // AXI slave model
  // ===========================================================================
  logic  [     M_ID_W-1:0] s_aw_id     [ $];
  logic  [         AW-1:0] s_aw_addr   [ $];
  logic  [            7:0] s_aw_len    [ $];
  beat_t                   s_w_data    [ $];
  strb_t                   s_w_strb    [ $];
  logic                    s_w_last    [ $];
  logic  [     M_ID_W-1:0] s_b_id      [ $];
  logic  [     M_ID_W-1:0] s_ar_id     [ $];
  logic  [         AW-1:0] s_ar_addr   [ $];
  logic  [            7:0] s_ar_len    [ $];
  int                      s_wr_next   [NC];
  int                      s_wbeat;
  int                      s_rbeat;
  int                      ready_rate;
  int                      writes_done;
  logic  [M_ID_W+AW+8-1:0] s_aw_hold;
  logic                    s_aw_held;
  logic  [DATA_W+STRB_W:0] s_w_hold;
  logic                    s_w_held;

  always @(negedge clk) begin
    if (!rst_n) begin
      m_awready = 1'b0;
      m_wready  = 1'b0;
      m_arready = 1'b0;
      m_bvalid  = 1'b0;
      m_rvalid  = 1'b0;
      m_bid     = '0;
      m_bresp   = '0;
      m_rid     = '0;
      m_rdata   = '0;
      m_rresp   = '0;
      m_rlast   = 1'b0;
    end else begin
      m_awready = ($urandom_range(99) < ready_rate);
      m_wready  = ($urandom_range(99) < ready_rate);
      m_arready = ($urandom_range(99) < ready_rate);
      m_bvalid  = (s_b_id.size() > 0) && ($urandom_range(3) != 0);
      if (m_bvalid) begin
        m_bid   = s_b_id[0];
        m_bresp = AXI_OKAY;
      end
      m_rvalid = (s_ar_id.size() > 0) && ($urandom_range(3) != 0);
      if (m_rvalid) begin
        m_rid   = s_ar_id[0];
        m_rdata = rd_beat(s_ar_addr[0] + AW'(s_rbeat * 16), s_rbeat);
        m_rresp = AXI_OKAY;
        m_rlast = (s_rbeat == int'(s_ar_len[0]));
      end
      #1;
      // Responses reach their client in the same cycle
      if (m_bvalid) begin
        check(m_bready, "bready low outside reset");
        check(c_b_valid == (NC'(1) << m_bid[M_ID_W-1-:SRC_W]) && c_b.id == m_bid[IID_W-1:0],
              "B not routed in the same cycle");
      end
      if (m_rvalid) begin
        check(m_rready, "rready low outside reset");
        check(c_r_valid == (NC'(1) << m_rid[M_ID_W-1-:SRC_W]) && c_r.id == m_rid[IID_W-1:0],
              "R not routed in the same cycle");
      end
      // Payload held while not taken
      if (s_aw_held) check(m_awvalid && {m_awid, m_awaddr, m_awlen} == s_aw_hold, "AW unstable");
      if (s_w_held) check(m_wvalid && {m_wdata, m_wstrb, m_wlast} == s_w_hold, "W unstable");
      if (m_awvalid) check(m_awsize == 3'd4 && m_awburst == AXI_INCR, "AW size or burst");
      if (m_arvalid) check(m_arsize == 3'd4 && m_arburst == AXI_INCR, "AR size or burst");
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      s_aw_id.delete();
      s_aw_addr.delete();
      s_aw_len.delete();
      s_w_data.delete();
      s_w_strb.delete();
      s_w_last.delete();
      s_b_id.delete();
      s_ar_id.delete();
      s_ar_addr.delete();
      s_ar_len.delete();
      s_wbeat   = 0;
      s_rbeat   = 0;
      s_aw_held = 1'b0;
      s_w_held  = 1'b0;
    end else begin
      s_aw_held = m_awvalid && !m_awready;
      s_aw_hold = {m_awid, m_awaddr, m_awlen};
      s_w_held  = m_wvalid && !m_wready;
      s_w_hold  = {m_wdata, m_wstrb, m_wlast};
      if (m_awvalid && m_awready) begin
        s_aw_id.push_back(m_awid);
        s_aw_addr.push_back(m_awaddr);
        s_aw_len.push_back(m_awlen);
      end
      if (m_wvalid && m_wready) begin
        s_w_data.push_back(m_wdata);
        s_w_strb.push_back(m_wstrb);
        s_w_last.push_back(m_wlast);
      end
      if (m_arvalid && m_arready) begin
        s_ar_id.push_back(m_arid);
        s_ar_addr.push_back(m_araddr);
        s_ar_len.push_back(m_arlen);
      end
      if (m_bvalid) void'(s_b_id.pop_front());
      if (m_rvalid) begin
        if (m_rlast) begin
          void'(s_ar_id.pop_front());
          void'(s_ar_addr.pop_front());
          void'(s_ar_len.pop_front());
          s_rbeat = 0;
        end else begin
          s_rbeat++;
        end
      end

      // Match W beats to AWs in order and check them against the plan
      while (!stop_clients[0] && s_aw_id.size() > 0 && s_w_data.size() > s_wbeat) begin
        int c;
        int k;
        logic [M_ID_W-1:0] id;
        id = s_aw_id[0];
        c  = int'(id[M_ID_W-1-:SRC_W]);
        k  = s_wr_next[c];
        while (k < NW && wr_block[c][k]) k++;
        if (k >= NW) begin
          check(1'b0, $sformatf("client %0d: more writes than planned", c));
          break;
        end
        if (s_wbeat == 0) begin
          check(
              s_aw_addr[0] == wr_addr[c][k][AW-1:0] && s_aw_len[0] == wr_len[c][k] &&
                id[IID_W-1:0] == iid_t'(k % 64),
              $sformatf("client %0d write %0d AW fields", c, k));
        end
        check(s_w_data[s_wbeat] == wr_beat(c, k, s_wbeat) && s_w_strb[s_wbeat] == wr_strb(
              c, k, s_wbeat), $sformatf("client %0d write %0d beat %0d data", c, k, s_wbeat));
        check(s_w_last[s_wbeat] == (s_wbeat == int'(s_aw_len[0])), "W last");
        if (s_wbeat == int'(s_aw_len[0])) begin
          for (int n = 0; n <= int'(s_aw_len[0]); n++) begin
            void'(s_w_data.pop_front());
            void'(s_w_strb.pop_front());
            void'(s_w_last.pop_front());
          end
          s_b_id.push_back(s_aw_id[0]);
          void'(s_aw_id.pop_front());
          void'(s_aw_addr.pop_front());
          void'(s_aw_len.pop_front());
          s_wr_next[c] = k + 1;
          s_wbeat = 0;
          writes_done++;
        end else begin
          s_wbeat++;
        end
      end
    end
  end

  // ===========================================================================
  // Traffic class checks
  // ===========================================================================
  // The hold toggles in runs of about eight cycles while the clients run.
  logic hold_on;

  always @(negedge clk) begin
    if (hold_on && $urandom_range(7) == 0) bg_aw_hold = !bg_aw_hold;
  end

  // Checks run on the settled inputs and outputs of each cycle, before its
  // rising edge. Counts of beats in flight are kept per class from the
  // master handshakes, with the class of each ID taken from the plan.
  logic mon_aw_shown;
  logic mon_ar_shown;
  logic mon_hold;
  logic mon_hold2;
  logic mon_wp_aw;
  logic mon_wp_active;
  int   mon_bg_out;
  int   mon_wp_out;
  int   mon_bg_aw;
  int   mon_bg_aw_quick;
  int   mon_bg_ar;
  int   mon_bg_ar_limited;
  int   mon_hold_low;
  int   mon_ar_age       [NC];
  int   mon_bg_ar_due;

  // Share phase figures
  logic share_on;
  int   share_wp_run;
  int   share_wp_run_max;
  int   share_bg_beats;
  int   share_wp_beats;
  int   share_both_issues;

  always @(negedge clk) begin
    #3;
    if (!rst_n) begin
      mon_aw_shown  = 1'b0;
      mon_ar_shown  = 1'b0;
      mon_hold      = 1'b0;
      mon_hold2     = 1'b0;
      mon_wp_aw     = 1'b0;
      mon_wp_active = 1'b0;
      mon_bg_out    = 0;
      mon_wp_out    = 0;
      mon_hold_low  = 0;
      for (int k = 0; k < NC; k++) mon_ar_age[k] = 0;
    end else begin
      int          c;
      logic        bg;
      logic        bg_wait;
      int unsigned beats;

      // Background AW starts
      if (m_awvalid && !mon_aw_shown) begin
        c = int'(m_awid[M_ID_W-1-:SRC_W]);
        if (c_aw_bg[c]) begin
          check(!mon_hold && !mon_hold2, "background AW started under the hold");
          check(!mon_wp_aw, "background AW started while a write-path AW waited");
          // The slave matches W to AW only while the client models run. No
          // write data may still be owed, so the burst can send W at once.
          check(stop_clients[0] || (s_aw_id.size() == 0 && s_w_data.size() == 0),
                "background AW started with write data still owed");
          check(m_awlen <= 8'd1, "background AW longer than two beats");
          mon_bg_aw++;
          if (mon_hold_low <= 3) mon_bg_aw_quick++;
        end
      end

      // Background AR starts
      beats = 32'(m_arlen) + 1;
      if (m_arvalid && !mon_ar_shown && rd_class(m_arid)) begin
        c = int'(m_arid[M_ID_W-1-:SRC_W]);
        mon_bg_ar++;
        if (mon_ar_age[c] > int'(BG_BEAT_AGE * ((beats < 2) ? 2 : beats))) begin
          mon_bg_ar_due++;
        end else if (mon_wp_active) begin
          check(mon_bg_out + int'(beats) <= BG_READ_BEATS, $sformatf(
                "background AR of %0d beats with %0d outstanding behind write-path reads",
                beats,
                mon_bg_out
                ));
          mon_bg_ar_limited++;
        end
      end

      // Share of read beats while both classes wait
      bg_wait = (c_ar_valid & c_ar_bg) != '0;
      if (share_on && m_arvalid && m_arready) begin
        if (rd_class(m_arid)) begin
          share_bg_beats += int'(beats);
          share_wp_run = 0;
        end else if (bg_wait) begin
          share_wp_beats += int'(beats);
          share_wp_run += int'(beats);
          share_both_issues++;
          if (share_wp_run > share_wp_run_max) share_wp_run_max = share_wp_run;
        end
      end

      // State of this cycle for the next
      for (int k = 0; k < NC; k++) begin
        if (c_ar_ready[k]) mon_ar_age[k] = 0;
        else if (c_ar_valid[k] && c_ar_bg[k]) mon_ar_age[k]++;
      end
      mon_aw_shown  = m_awvalid && !m_awready;
      mon_ar_shown  = m_arvalid && !m_arready;
      mon_hold2     = mon_hold;
      mon_hold      = bg_aw_hold;
      mon_hold_low  = bg_aw_hold ? 0 : mon_hold_low + 1;
      mon_wp_aw     = (c_aw_valid & ~c_aw_bg) != '0;
      mon_wp_active = ((c_ar_valid & ~c_ar_bg) != '0) || (mon_wp_out > 0);
      if (m_arvalid && m_arready) begin
        if (rd_class(m_arid)) mon_bg_out += int'(beats);
        else mon_wp_out += int'(beats);
      end
      if (m_rvalid) begin
        if (rd_class(m_rid)) mon_bg_out--;
        else mon_wp_out--;
      end
      check(mon_bg_out >= 0 && mon_wp_out >= 0, "R beat with no read of its class");
    end
  end

  // ===========================================================================
  // Read share phase
  // ===========================================================================
  // Clients 0 and 1 issue write-path reads of four beats and client 3
  // one-beat background reads, all back to back. The slave takes few ARs,
  // so that both classes wait at the port, and client 3 keeps at most six
  // reads open, so that its reads always fit the beat limit.
  int   share_done [NC];
  logic share_stop;

  always @(negedge clk) begin
    #3;
    if (share_on && m_rvalid && m_rlast) share_done[int'(m_rid[M_ID_W-1-:SRC_W])]++;
  end

  task automatic share_client(input int c, input logic bg, input int len, input int open_max,
                              input int count);
    int     sent;
    logic   taken;
    mem_a_t req;
    sent = 0;
    req  = '0;
    @(negedge clk);
    while (sent < count && !(bg && share_stop)) begin
      if (sent - share_done[c] < open_max) begin
        req.addr      = {24'h00_0400 + 24'(c), 8'((sent * 4) % 252), 4'h0};
        req.len       = 8'(len);
        req.id        = bg ? {1'b1, 5'(sent % 32)} : iid_t'(sent % 32);
        c_ar_valid[c] = 1'b1;
        c_ar[c]       = req;
        c_ar_bg[c]    = bg;
        taken         = 1'b0;
        while (!taken) begin
          #1;
          taken = c_ar_ready[c];
          @(negedge clk);
        end
        sent++;
      end else begin
        c_ar_valid[c] = 1'b0;
        @(negedge clk);
      end
    end
    c_ar_valid[c] = 1'b0;
    c_ar_bg[c]    = 1'b0;
  endtask

  task automatic share_phase();
    for (int c = 0; c < NC; c++) share_done[c] = 0;
    share_wp_run      = 0;
    share_wp_run_max  = 0;
    share_bg_beats    = 0;
    share_wp_beats    = 0;
    share_both_issues = 0;
    share_stop        = 1'b0;
    share_on          = 1'b1;
    ready_rate        = 15;
    fork
      begin
        fork
          share_client(0, 1'b0, 3, 8, 150);
          share_client(1, 1'b0, 3, 8, 150);
        join
        share_stop = 1'b1;
      end
      share_client(3, 1'b1, 0, 6, 100000);
    join
    share_on = 1'b0;
    while (s_ar_id.size() > 0) @(negedge clk);
    repeat (4) @(negedge clk);

    $display(
        "mem_port share: %0d background and %0d write-path beats while both waited, longest write-path run %0d",
        share_bg_beats, share_wp_beats, share_wp_run_max);
    check(share_both_issues >= 50, $sformatf(
          "only %0d write-path reads issued while background waited", share_both_issues));
    check(share_wp_run_max <= SHARE_WP_BEATS + 3, $sformatf(
          "%0d write-path beats in a row while background waited", share_wp_run_max));
    check(
        share_bg_beats * (SHARE_WP_BEATS + SHARE_BG_BEATS) + SHARE_WP_BEATS + SHARE_BG_BEATS >=
              SHARE_BG_BEATS * (share_bg_beats + share_wp_beats),
        $sformatf(
        "background got %0d of %0d read beats", share_bg_beats, share_bg_beats + share_wp_beats));
  endtask

  // ===========================================================================
  // Directed checks
  // ===========================================================================
  // A background AR waits for a select of its own, also on client 0 at rest
  task automatic test_bg_ar_staged();
    @(negedge clk);
    c_ar_valid[0] = 1'b1;
    c_ar[0]       = {24'h00_0500, 8'h00, 4'h0, 8'd1, 6'd33};
    c_ar_bg[0]    = 1'b1;
    #1;
    check(!m_arvalid && c_ar_ready == '0, "background AR on the master in the cycle it was raised");
    @(negedge clk);
    #1;
    check(m_arvalid && m_arid == {2'd0, 6'd33} && c_ar_ready == 4'b0001,
          "background AR not on the master one cycle after it was raised");
    @(negedge clk);
    c_ar_valid[0] = 1'b0;
    c_ar_bg[0]    = 1'b0;
  endtask

  // A background AW waits while the hold is high and for two cycles after it
  // falls, and a write-path AW raised with it goes first
  task automatic test_bg_aw_hold();
    bg_aw_hold = 1'b1;
    @(negedge clk);
    c_aw_valid[2] = 1'b1;
    c_aw[2]       = {WIN_BASE, 8'h40, 4'h0, 8'd1, 6'd44};
    c_aw_bg[2]    = 1'b1;
    c_w_valid[2]  = 1'b1;
    c_w[2]        = {128'h4444, 16'hFFFF, 1'b0};
    c_aw_valid[1] = 1'b1;
    c_aw[1]       = {WIN_BASE, 8'h50, 4'h0, 8'd0, 6'd45};
    c_aw_bg[1]    = 1'b0;
    c_w_valid[1]  = 1'b1;
    c_w[1]        = {128'h4545, 16'hFFFF, 1'b1};
    repeat (5) begin
      logic aw_done;
      logic w_done;
      #1;
      check(!(m_awvalid && m_awid[M_ID_W-1-:SRC_W] == 2'd2), "background AW under the hold");
      aw_done = c_aw_ready[1];
      w_done  = c_w_ready[1];
      @(negedge clk);
      if (aw_done) c_aw_valid[1] = 1'b0;
      if (w_done) c_w_valid[1] = 1'b0;
    end
    check(!c_aw_valid[1] && !c_w_valid[1], "write-path AW held behind a background AW");
    bg_aw_hold = 1'b0;
    repeat (2) begin
      #1;
      check(!m_awvalid, "background AW sooner than two cycles after the hold fell");
      @(negedge clk);
    end
    #1;
    check(
        m_awvalid && m_awid == {2'd2, 6'd44} && c_aw_ready == 4'b0100 && m_wvalid &&
          m_wdata == 128'h4444,
        "background AW not sent two cycles after the hold fell");
    @(negedge clk);
    c_aw_valid[2] = 1'b0;
    c_aw_bg[2]    = 1'b0;
    c_w[2]        = {128'h4646, 16'hFFFF, 1'b1};
    #1;
    check(m_wvalid && m_wlast && m_wdata == 128'h4646 && c_w_ready == 4'b0100,
          "second background beat not sent");
    @(negedge clk);
    c_w_valid[2] = 1'b0;
  endtask

  // A background AW that the hold keeps back is not selected, and its client
  // replaces it with a write-path AW, which goes out next
  task automatic test_bg_aw_replace();
    bg_aw_hold = 1'b1;
    @(negedge clk);
    c_aw_valid[2] = 1'b1;
    c_aw[2]       = {WIN_BASE, 8'h60, 4'h0, 8'd1, 6'd50};
    c_aw_bg[2]    = 1'b1;
    c_w_valid[2]  = 1'b1;
    c_w[2]        = {128'h5050, 16'hFFFF, 1'b0};
    repeat (4) begin
      #1;
      check(!m_awvalid && !m_wvalid && !c_aw_sel[2], "background AW selected under the hold");
      @(negedge clk);
    end
    c_aw[2]    = {WIN_BASE, 8'h70, 4'h0, 8'd0, 6'd51};
    c_aw_bg[2] = 1'b0;
    c_w[2]     = {128'h5151, 16'hFFFF, 1'b1};
    #1;
    check(!m_awvalid, "replaced AW on the master in the cycle it was raised");
    @(negedge clk);
    #1;
    check(
        c_aw_sel[2] && m_awvalid && m_awid == {2'd2, 6'd51} && c_aw_ready == 4'b0100 &&
          m_wvalid && m_wlast && m_wdata == 128'h5151,
        "write-path AW that replaced a background AW not sent");
    @(negedge clk);
    c_aw_valid[2] = 1'b0;
    c_w_valid[2]  = 1'b0;
    bg_aw_hold    = 1'b0;
    repeat (3) begin
      #1;
      check(!m_awvalid, "withdrawn background AW on the master");
      @(negedge clk);
    end
  endtask

  // Under a hold that never falls, clients 0 and 1 keep a write-path AW up in
  // every cycle and client 2 offers two-beat background bursts back to back.
  // The port has no write age, so no background burst may go and the write
  // path keeps every W beat. Once the hold falls the burst on offer goes.
  localparam int unsigned AGE_RUN = 3000;

  // Per-client state of the two age cases
  int   age_beat    [NC];
  int   age_sent    [NC];
  int   age_w_beats [NC];
  int   age_owed    [NC];
  logic age_aw_done [NC];
  logic age_w_done  [NC];
  int   age_waits   [4];

  task automatic test_bg_aw_starved();
    int bg_takes;
    bg_aw_hold = 1'b1;
    for (int c = 0; c < 3; c++) begin
      age_beat[c]    = 0;
      age_sent[c]    = 0;
      age_w_beats[c] = 0;
    end
    bg_takes = 0;
    @(negedge clk);
    for (int n = 0; n < AGE_RUN; n++) begin
      for (int c = 0; c < 3; c++) begin
        c_aw_valid[c] = 1'b1;
        c_aw_bg[c]    = (c == 2);
        c_aw[c]       = {WIN_BASE, 8'((age_sent[c] * 4) % 252), 4'h0, (c == 2) ? 8'd1 : 8'd3, 6'(age_sent[c] % 64)};
        c_w_valid[c]  = 1'b1;
        c_w[c]        = {128'(c * 65536 + age_beat[c]), 16'hFFFF, age_beat[c] == ((c == 2) ? 1 : 3)};
      end
      #1;
      for (int c = 0; c < 3; c++) begin
        age_aw_done[c] = c_aw_ready[c];
        age_w_done[c]  = c_w_ready[c];
      end
      if (age_aw_done[2]) bg_takes++;
      @(negedge clk);
      for (int c = 0; c < 3; c++) begin
        if (age_aw_done[c]) age_sent[c]++;
        if (age_w_done[c]) begin
          age_w_beats[c]++;
          age_beat[c] = (age_beat[c] == ((c == 2) ? 1 : 3)) ? 0 : age_beat[c] + 1;
        end
      end
    end

    // Each AW on offer stays until taken, then the data of every burst taken
    // is sent, with the hold low
    bg_aw_hold = 1'b0;
    for (int c = 0; c < 3; c++) age_owed[c] = age_sent[c] * ((c == 2) ? 2 : 4) - age_w_beats[c];
    while (age_owed[0] + age_owed[1] + age_owed[2] > 0 || c_aw_valid[2:0] != '0) begin
      for (int c = 0; c < 3; c++) begin
        c_w_valid[c] = (age_owed[c] > 0) || c_aw_valid[c];
        c_w[c]       = {128'(c * 65536 + age_beat[c]), 16'hFFFF, age_beat[c] == ((c == 2) ? 1 : 3)};
      end
      #1;
      for (int c = 0; c < 3; c++) begin
        age_aw_done[c] = c_aw_valid[c] && c_aw_ready[c];
        age_w_done[c]  = c_w_ready[c];
      end
      @(negedge clk);
      for (int c = 0; c < 3; c++) begin
        if (age_aw_done[c]) begin
          c_aw_valid[c] = 1'b0;
          age_owed[c] += (c == 2) ? 2 : 4;
        end
        if (age_w_done[c]) begin
          age_owed[c]--;
          age_beat[c] = (age_beat[c] == ((c == 2) ? 1 : 3)) ? 0 : age_beat[c] + 1;
        end
      end
    end
    for (int c = 0; c < 3; c++) begin
      c_w_valid[c] = 1'b0;
      c_aw_bg[c]   = 1'b0;
    end
    repeat (4) @(negedge clk);

    $display("mem_port background under a lasting hold: %0d background bursts in %0d cycles, W beats %0d, %0d and %0d",
             bg_takes, AGE_RUN, age_w_beats[0], age_w_beats[1], age_w_beats[2]);
    check(bg_takes == 0 && age_w_beats[2] == 0, $sformatf(
          "%0d background bursts and %0d W beats in %0d cycles under the hold", bg_takes, age_w_beats[2], AGE_RUN));
    check(age_w_beats[0] + age_w_beats[1] >= AGE_RUN - 8, $sformatf(
          "W channel idle for %0d of %0d cycles", AGE_RUN - age_w_beats[0] - age_w_beats[1], AGE_RUN));
  endtask

  // Clients 0 and 1 keep write-path reads waiting and outstanding, so a
  // background read of 32 beats never fits the beat limit. It goes once due,
  // after BG_BEAT_AGE cycles per beat.
  task automatic test_bg_ar_age();
    int n_waits;
    int offered;
    int wait_min;
    int wait_max;
    int bg_beats;
    int all_beats;
    for (int c = 0; c < NC; c++) age_sent[c] = 0;
    n_waits   = 0;
    offered   = 0;
    bg_beats  = 0;
    all_beats = 0;
    @(negedge clk);
    while (n_waits < 4) begin
      for (int c = 0; c < 2; c++) begin
        c_ar_valid[c] = 1'b1;
        c_ar_bg[c]    = 1'b0;
        c_ar[c]       = {24'h00_0600 + 24'(c), 8'((age_sent[c] * 4) % 252), 4'h0, 8'd3, 6'(age_sent[c] % 32)};
      end
      c_ar_valid[3] = 1'b1;
      c_ar_bg[3]    = 1'b1;
      c_ar[3]       = {24'h00_0700, 8'h00, 4'h0, 8'd31, 6'(32 + age_sent[3] % 32)};
      #1;
      for (int c = 0; c < NC; c++) age_aw_done[c] = c_ar_ready[c];
      if (m_arvalid && m_arready) all_beats += int'(m_arlen) + 1;
      if (age_aw_done[3]) begin
        age_waits[n_waits] = offered;
        n_waits++;
        bg_beats += 32;
      end
      check(offered <= 32 * BG_BEAT_AGE + 8, $sformatf(
            "background read of 32 beats waiting for %0d cycles", offered));
      @(negedge clk);
      offered = age_aw_done[3] ? 0 : offered + 1;
      for (int c = 0; c < NC; c++) if (age_aw_done[c]) age_sent[c]++;
      if (offered > 32 * BG_BEAT_AGE + 8) break;
    end
    // Requests on offer stay until taken
    c_ar_valid[3] = 1'b0;
    c_ar_bg[3]    = 1'b0;
    while (c_ar_valid != '0) begin
      #1;
      for (int c = 0; c < NC; c++) age_aw_done[c] = c_ar_ready[c];
      @(negedge clk);
      for (int c = 0; c < NC; c++) if (age_aw_done[c]) c_ar_valid[c] = 1'b0;
    end
    while (s_ar_id.size() > 0) @(negedge clk);
    repeat (4) @(negedge clk);

    wait_min = 32 * BG_BEAT_AGE * 2;
    wait_max = 0;
    for (int i = 0; i < n_waits; i++) begin
      if (age_waits[i] < wait_min) wait_min = age_waits[i];
      if (age_waits[i] > wait_max) wait_max = age_waits[i];
    end
    $display("mem_port read age: waits of %0d to %0d cycles for 32 beats, %0d of %0d read beats background",
             wait_min, wait_max, bg_beats, all_beats);
    check(n_waits == 4, "background read of 32 beats not taken");
    for (int i = 0; i < n_waits; i++) begin
      check(age_waits[i] >= 32 * BG_BEAT_AGE && age_waits[i] <= 32 * BG_BEAT_AGE + 8, $sformatf(
            "background read of 32 beats taken after %0d cycles", age_waits[i]));
    end
    check(bg_beats * BG_BEAT_AGE <= all_beats + 32 * BG_BEAT_AGE, $sformatf(
          "background took %0d of %0d read beats", bg_beats, all_beats));
  endtask

  // Client 0 reaches the master in the cycle it asks, with no register stage
  task automatic test_client0_direct();
    @(negedge clk);
    force c_aw_valid[0] = 1'b1;
    force c_aw[0] = {WIN_BASE, 8'h10, 4'h0, 8'd0, 6'd5};
    force c_w_valid[0] = 1'b1;
    force c_w[0] = {128'h1234, 16'hFFFF, 1'b1};
    #1;
    check(m_awvalid && m_awid == {2'd0, 6'd5} && m_awaddr == {WIN_BASE, 8'h10, 4'h0},
          "client 0 AW not on the master in the same cycle");
    check(m_wvalid && m_wdata == 128'h1234 && m_wlast,
          "client 0 W not on the master in the same cycle");
  endtask

  // The select is registered, so any other client reaches the master one
  // cycle after it asks, a guarded one with its guard result
  task automatic test_engine_staged();
    @(negedge clk);
    force c_ar_valid[3] = 1'b1;
    force c_ar[3] = {24'h00_0200, 8'h40, 4'h0, 8'd0, 6'd9};
    force c_aw_valid[2] = 1'b1;
    force c_aw[2] = {WIN_BASE, 8'h30, 4'h0, 8'd0, 6'd11};
    force c_w_valid[2] = 1'b1;
    force c_w[2] = {128'h2222, 16'hFFFF, 1'b1};
    #1;
    check(!m_arvalid && !m_awvalid && !m_wvalid && c_ar_ready == '0 && c_aw_ready == '0,
          "client request on the master in the cycle it was raised");
    @(negedge clk);
    #1;
    check(m_arvalid && m_arid == {2'd3, 6'd9} && c_ar_ready == 4'b1000,
          "client 3 AR not on the master one cycle after it was raised");
    check(m_awvalid && m_awid == {2'd2, 6'd11} && c_aw_ready == 4'b0100,
          "guarded AW not on the master one cycle after it was raised");
    check(m_wvalid && m_wdata == 128'h2222 && c_w_ready == 4'b0100, "W beat not sent with its AW");

    // A second AR right after the first waits for its own select, because
    // the ready of client 3 does not look at its request
    @(negedge clk);
    release c_aw_valid[2];
    release c_aw[2];
    release c_w_valid[2];
    release c_w[2];
    c_aw_valid[2] = 1'b0;
    c_w_valid[2]  = 1'b0;
    force c_ar[3] = {24'h00_0200, 8'h50, 4'h0, 8'd0, 6'd10};
    #1;
    check(!m_arvalid && c_ar_ready == '0, "client 3 AR taken without its own select");
    check(!m_awvalid && !m_wvalid, "guarded AW or W repeated");
    @(negedge clk);
    #1;
    check(m_arvalid && m_arid == {2'd3, 6'd10} && c_ar_ready == 4'b1000,
          "client 3 AR not taken one cycle after the first");
    @(negedge clk);
    release c_ar_valid[3];
    release c_ar[3];
    c_ar_valid[3] = 1'b0;
  endtask

  // Client 0 alone is taken every cycle, and against a second client the
  // two alternate with no idle master cycle. The client models have ended,
  // so the requests are driven directly.
  task automatic test_client0_stream();
    int taken[2];
    for (int k = 0; k < 4; k++) begin
      @(negedge clk);
      c_ar_valid[0] = 1'b1;
      c_ar[0] = {WIN_BASE, 8'(k * 16), 4'h0, 8'd0, 6'(20 + k)};
      #1;
      check(m_arvalid && m_arid == {2'd0, 6'(20 + k)} && c_ar_ready == 4'b0001, $sformatf(
            "client 0 AR %0d not taken in the cycle it was raised", k));
    end
    taken = '{0, 0};
    c_ar_valid[1] = 1'b1;
    c_ar[1] = {24'h00_0300, 8'h00, 4'h0, 8'd0, 6'd1};
    repeat (8) begin
      @(negedge clk);
      #1;
      check(m_arvalid && $onehot(c_ar_ready[1:0]), "master AR idle with two clients asking");
      if (c_ar_ready[0]) taken[0]++;
      if (c_ar_ready[1]) taken[1]++;
    end
    check(taken[0] == 4 && taken[1] == 4, $sformatf(
          "clients 0 and 1 took %0d and %0d of 8 AR cycles", taken[0], taken[1]));

    // Client 1 is next, and leaves once taken
    @(negedge clk);
    c_ar_valid[0] = 1'b0;
    #1;
    check(c_ar_ready == 4'b0010, "client 1 AR not taken after client 0 left");
    @(negedge clk);
    c_ar_valid[1] = 1'b0;
  endtask

  // The stalled client 0 request is withdrawn only under reset
  task automatic release_client0();
    release c_aw_valid[0];
    release c_aw[0];
    release c_w_valid[0];
    release c_w[0];
    // A released variable keeps its forced value until assigned
    c_aw_valid[0] = 1'b0;
    c_w_valid[0]  = 1'b0;
  endtask

  // Client 1 sends a one-beat burst while its AW is stalled on the master.
  // The beat may leave at once, but the W of its next burst must wait, since
  // that burst has no AW on the master yet.
  task automatic test_early_w_stops();
    int waited;
    force m_awready = 1'b0;
    force m_wready = 1'b1;
    @(negedge clk);
    force c_aw_valid[1] = 1'b1;
    force c_aw[1] = {WIN_BASE, 8'h20, 4'h0, 8'd0, 6'd7};
    force c_w_valid[1] = 1'b1;
    force c_w[1] = {128'h5151, 16'hFFFF, 1'b1};

    // First beat leaves before its AW
    waited = 0;
    #1;
    while (!c_w_ready[1] && waited < 20) begin
      @(negedge clk);
      #1;
      waited++;
    end
    check(c_w_ready[1] && m_wvalid && m_wlast && m_wdata == 128'h5151,
          "early W beat not sent while AW stalled");

    // Next burst held back
    @(negedge clk);
    force c_w[1] = {128'h6262, 16'hFFFF, 1'b1};
    repeat (8) begin
      #1;
      check(m_awvalid && m_awid[M_ID_W-1-:SRC_W] == 2'd1, "stalled AW withdrawn");
      check(!m_wvalid && !c_w_ready[1], "W of the next burst sent before its AW");
      @(negedge clk);
    end
  endtask

  task automatic release_early_w();
    release m_awready;
    release m_wready;
    release c_aw_valid[1];
    release c_aw[1];
    release c_w_valid[1];
    release c_w[1];
    c_aw_valid[1] = 1'b0;
    c_w_valid[1]  = 1'b0;
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    errors       = 0;
    cycle        = 0;
    rst_n        = 1'b0;
    ready_rate   = 60;
    writes_done  = 0;
    guard_hits   = 0;
    s_wbeat      = 0;
    s_rbeat      = 0;
    s_aw_held    = 1'b0;
    s_w_held     = 1'b0;
    stop_clients = '0;
    for (int c = 0; c < NC; c++) begin
      b_seen[c]     = 0;
      r_bursts[c]   = 0;
      r_beat[c]     = 0;
      aw_taken[c]   = 0;
      ar_taken[c]   = 0;
      guard_next[c] = 0;
      s_wr_next[c]  = 0;
      for (int i = 0; i < 64; i++) begin
        b_pending[c][i] = 1'b0;
        b_err[c][i]     = 1'b0;
      end
    end
    c_aw_bg = '0;
    c_ar_bg = '0;
    bg_aw_hold = 1'b0;
    hold_on = 1'b1;
    share_on = 1'b0;
    share_stop = 1'b0;
    mon_bg_aw = 0;
    mon_bg_aw_quick = 0;
    mon_bg_ar = 0;
    mon_bg_ar_limited = 0;
    mon_bg_ar_due = 0;
    guard_en = 4'b0100;
    guard_win = '0;
    guard_win[2][1].base = WIN_BASE;
    guard_win[2][1].pages = WIN_PAGES;
    guard_win[2][3].base = 24'hFF_0000;
    guard_win[2][3].pages = 24'd1;
    make_plan();

    // Nothing moves in reset
    repeat (3) begin
      @(negedge clk);
      #1;
      check(!m_bready && !m_rready && !m_awvalid && !m_wvalid && !m_arvalid,
            "master active in reset");
    end
    rst_n = 1'b1;
    #1;
    @(negedge clk);
    #1;
    check(m_bready && m_rready, "bready and rready high after reset");

    // Random traffic on all four clients
    fork
      begin
        while ((b_seen[0] + b_seen[1] + b_seen[2] + b_seen[3] < NC * NW ||
                r_bursts[0] + r_bursts[1] + r_bursts[2] + r_bursts[3] < NC * NR) &&
               cycle < WATCHDOG_CYCLES - 100) begin
          @(negedge clk);
          ready_rate = ((cycle / 1000) % 2 == 0) ? 60 : 95;
        end
      end
    join
    repeat (10) @(negedge clk);
    for (int c = 0; c < NC; c++) begin
      check(b_seen[c] == NW, $sformatf("client %0d got %0d of %0d B", c, b_seen[c], NW));
      check(r_bursts[c] == NR, $sformatf("client %0d got %0d of %0d R bursts", c, r_bursts[c], NR));
    end
    check(writes_done == NC * NW - blocked_total, $sformatf(
          "slave saw %0d writes, expected %0d", writes_done, NC * NW - blocked_total));
    check(guard_hits == blocked_total, $sformatf(
          "guard hits %0d, expected %0d", guard_hits, blocked_total));
    check(mon_bg_aw > 20 && mon_bg_aw_quick > 0 && mon_bg_ar_limited > 20, $sformatf(
          "too few background starts: %0d AW, %0d soon after the hold, %0d AR under the limit",
          mon_bg_aw,
          mon_bg_aw_quick,
          mon_bg_ar_limited
          ));
    $display("mem_port: %0d writes, %0d blocked, %0d reads, %0d background AW, %0d background AR, %0d AR due by age",
             writes_done, guard_hits, NC * NR, mon_bg_aw, mon_bg_ar, mon_bg_ar_due);

    // Read share, then the select timing with the slave always ready
    hold_on      = 1'b0;
    bg_aw_hold   = 1'b0;
    c_aw_bg      = '0;
    c_ar_bg      = '0;
    stop_clients = '1;
    share_phase();

    ready_rate = 100;
    test_engine_staged();
    test_client0_stream();
    test_bg_ar_staged();
    test_bg_aw_hold();
    test_bg_aw_replace();
    test_bg_aw_starved();
    test_bg_ar_age();

    // Client 0 direct path, slave stalled so nothing completes
    ready_rate = 0;
    repeat (2) @(negedge clk);
    test_client0_direct();

    // Reset with a request pending, then a request in the first cycle after it.
    // The clients withdraw only once the reset edge has passed, as synchronous
    // clients would.
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    release_client0();
    force c_aw_valid[1] = 1'b1;
    force c_ar_valid[3] = 1'b1;
    repeat (3) begin
      @(negedge clk);
      #1;
      check(
          !m_awvalid && !m_arvalid && !m_wvalid && !m_bready && !m_rready &&
            c_aw_ready == '0 && c_ar_ready == '0 && c_w_ready == '0,
          "handshake active in reset");
    end
    rst_n = 1'b1;
    ready_rate = 100;
    #1;
    check(c_aw_ready == '0 && c_ar_ready == '0 && !m_awvalid,
          "request taken in the first cycle after reset");
    @(negedge clk);
    #1;
    check(
        m_awvalid && m_arvalid && m_awid[M_ID_W-1-:SRC_W] == 2'd1 &&
          m_arid[M_ID_W-1-:SRC_W] == 2'd3,
        "request not presented after reset");
    release c_aw_valid[1];
    release c_ar_valid[3];
    c_aw_valid[1] = 1'b0;
    c_ar_valid[3] = 1'b0;

    // Early W after a clean reset, the stalled AW withdrawn under reset
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    test_early_w_stops();
    rst_n = 1'b0;
    @(negedge clk);
    release_early_w();
    repeat (2) @(negedge clk);

    if (errors == 0) begin
      $display("PASS: tb_mem_port");
      $finish;
    end else begin
      $display("FAIL: tb_mem_port, %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
