// =============================================================================
// tb_icpt.sv : unit testbench for the write interceptor
// =============================================================================


module tb_icpt;
  import fj_cpr_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int S_ID_W = 6;
  localparam int NUM_LINES = 128;
  localparam int PROT_LINES = 64;
  localparam int NW = 6000;
  localparam int NR = 3000;
  localparam int NIDS = 16;
  localparam int QD = 64;
  localparam int ECC_LINE = 63;
  localparam int BAD_LINE0 = 60;
  localparam int BAD_LINE1 = 120;
  localparam logic [35:0] BASE = 36'h0_1234_5000;
  localparam int WATCHDOG = 600000;

  localparam int MODE_RANDOM = 0;
  localparam int MODE_LAT = 1;
  localparam int MODE_THRU = 2;
  localparam int MODE_DRAIN = 3;
  localparam int MODE_ECC = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  int cyc = 0;
  int errors = 0;

  // ---------------------------------------------------------------------------
  // DUT signals
  // ---------------------------------------------------------------------------
  logic awvalid = 0, awready;
  logic [S_ID_W-1:0] awid = 0;
  logic [      35:0] awaddr = 0;
  logic [       7:0] awlen = 0;
  logic [       2:0] awsize = 0;
  logic [       1:0] awburst = 0;
  logic wvalid = 0, wready;
  logic [127:0] wdata = 0;
  logic [ 15:0] wstrb = 0;
  logic         wlast = 0;
  logic bvalid, bready = 0;
  logic [S_ID_W-1:0] bid;
  logic [       1:0] bresp;
  logic arvalid = 0, arready;
  logic [S_ID_W-1:0] arid = 0;
  logic [      35:0] araddr = 0;
  logic [       7:0] arlen = 0;
  logic [       2:0] arsize = 0;
  logic [       1:0] arburst = 0;
  logic rvalid, rready = 0;
  logic [S_ID_W-1:0] rid;
  logic [     127:0] rdata;
  logic [       1:0] rresp;
  logic              rlast;
  logic hint_valid = 0, hint_ready;
  pa_t hint_addr = 0;
  logic claim_valid = 0, claim_ready;
  logic   [2:0] claim_tag = 0;
  line_t        claim_line = 0;
  logic   [7:0] claim_granted;
  logic         claim_drop_valid = 0;
  logic   [2:0] claim_drop_tag = 0;
  cfg_t         cfg;
  logic         enable = 1;
  logic         block = 0;
  epoch_t       epoch;
  logic         advance = 0;
  logic dec_valid, dec_ready = 0;
  dec_req_t dec;
  logic     mark_pend;
  logic     rel_valid[3];
  ent_t     rel_ent  [3];
  logic [19:0] read_open = '0;
  int          open_until[20];
  int          open_checks = 0;  // trie releases given an open read
  logic dram_aw_valid, dram_aw_ready;
  mem_a_t dram_aw;
  logic dram_w_valid, dram_w_ready;
  mem_w_t dram_w;
  logic   dram_b_valid;
  mem_b_t dram_b;
  logic dram_ar_valid, dram_ar_ready;
  mem_a_t dram_ar;
  logic   dram_r_valid;
  mem_r_t dram_r;
  logic idle, cnt_write, cnt_hint, ecc_corr, ecc_uncorr;
  logic scrub_tick = 0;

  fj_icpt #(
      .S_ID_W(S_ID_W)
  ) u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_s_axi_awvalid   (awvalid),
      .o_s_axi_awready   (awready),
      .i_s_axi_awid      (awid),
      .i_s_axi_awaddr    (awaddr),
      .i_s_axi_awlen     (awlen),
      .i_s_axi_awsize    (awsize),
      .i_s_axi_awburst   (awburst),
      .i_s_axi_wvalid    (wvalid),
      .o_s_axi_wready    (wready),
      .i_s_axi_wdata     (wdata),
      .i_s_axi_wstrb     (wstrb),
      .i_s_axi_wlast     (wlast),
      .o_s_axi_bvalid    (bvalid),
      .i_s_axi_bready    (bready),
      .o_s_axi_bid       (bid),
      .o_s_axi_bresp     (bresp),
      .i_s_axi_arvalid   (arvalid),
      .o_s_axi_arready   (arready),
      .i_s_axi_arid      (arid),
      .i_s_axi_araddr    (araddr),
      .i_s_axi_arlen     (arlen),
      .i_s_axi_arsize    (arsize),
      .i_s_axi_arburst   (arburst),
      .o_s_axi_rvalid    (rvalid),
      .i_s_axi_rready    (rready),
      .o_s_axi_rid       (rid),
      .o_s_axi_rdata     (rdata),
      .o_s_axi_rresp     (rresp),
      .o_s_axi_rlast     (rlast),
      .i_hint_valid      (hint_valid),
      .o_hint_ready      (hint_ready),
      .i_hint_addr       (hint_addr),
      .i_claim_valid     (claim_valid),
      .o_claim_ready     (claim_ready),
      .i_claim_tag       (claim_tag),
      .i_claim_line      (claim_line),
      .o_claim_granted   (claim_granted),
      .i_claim_drop_valid(claim_drop_valid),
      .i_claim_drop_tag  (claim_drop_tag),
      .i_cfg             (cfg),
      .i_enable          (enable),
      .i_block           (block),
      .i_epoch           (epoch),
      .i_advance         (advance),
      .o_dec_valid       (dec_valid),
      .i_dec_ready       (dec_ready),
      .o_dec             (dec),
      .o_mark_pend       (mark_pend),
      .i_rel_flt_valid   (rel_valid[0]),
      .i_rel_flt_ent     (rel_ent[0]),
      .i_rel_trie_valid  (rel_valid[1]),
      .i_rel_trie_ent    (rel_ent[1]),
      .i_rel_undo_valid  (rel_valid[2]),
      .i_rel_undo_ent    (rel_ent[2]),
      .i_read_open       (read_open),
      .o_dram_aw_valid   (dram_aw_valid),
      .i_dram_aw_ready   (dram_aw_ready),
      .o_dram_aw         (dram_aw),
      .o_dram_w_valid    (dram_w_valid),
      .i_dram_w_ready    (dram_w_ready),
      .o_dram_w          (dram_w),
      .i_dram_b_valid    (dram_b_valid),
      .i_dram_b          (dram_b),
      .o_dram_ar_valid   (dram_ar_valid),
      .i_dram_ar_ready   (dram_ar_ready),
      .o_dram_ar         (dram_ar),
      .i_dram_r_valid    (dram_r_valid),
      .i_dram_r          (dram_r),
      .o_idle            (idle),
      .o_cnt_write       (cnt_write),
      .o_cnt_hint        (cnt_hint),
      .i_scrub_tick      (scrub_tick),
      .o_ecc_corr        (ecc_corr),
      .o_ecc_uncorr      (ecc_uncorr)
  );

  // ---------------------------------------------------------------------------
  // DRAM models
  // ---------------------------------------------------------------------------
  logic        dram_random = 0;
  int unsigned dram_latency = 20;
  int unsigned dram_ready_pct = 100;
  logic        land_valid;
  int land_line, land_start, land_beats;
  logic [  7:0] land_id;
  logic [127:0] land_data[4];
  logic [ 15:0] land_strb[4];

  icpt_dram_model #(
      .NUM_LINES(NUM_LINES),
      .BASE     (BASE),
      .BAD_LINE0(BAD_LINE0),
      .BAD_LINE1(BAD_LINE1)
  ) u_dram (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_random    (dram_random),
      .i_latency   (dram_latency),
      .i_ready_pct (dram_ready_pct),
      .i_aw_valid  (dram_aw_valid),
      .o_aw_ready  (dram_aw_ready),
      .i_aw        (dram_aw),
      .i_w_valid   (dram_w_valid),
      .o_w_ready   (dram_w_ready),
      .i_w         (dram_w),
      .o_b_valid   (dram_b_valid),
      .o_b         (dram_b),
      .i_ar_valid  (dram_ar_valid),
      .o_ar_ready  (dram_ar_ready),
      .i_ar        (dram_ar),
      .o_r_valid   (dram_r_valid),
      .o_r         (dram_r),
      .o_land_valid(land_valid),
      .o_land_line (land_line),
      .o_land_start(land_start),
      .o_land_beats(land_beats),
      .o_land_id   (land_id),
      .o_land_data (land_data),
      .o_land_strb (land_strb)
  );

  // Reference path: the same traffic straight into an identical model
  logic d_aw_valid = 0, d_aw_ready;
  mem_a_t d_aw;
  logic d_w_valid = 0, d_w_ready;
  mem_w_t d_w;
  logic   d_b_valid;
  mem_b_t d_b;
  logic d_ar_ready, d_r_valid;
  mem_r_t d_r;
  logic   d_land_valid;
  int d_land_line, d_land_start, d_land_beats;
  logic   [  7:0] d_land_id;
  logic   [127:0] d_land_data[4];
  logic   [ 15:0] d_land_strb[4];
  mem_a_t         d_ar_none;

  assign d_ar_none = '0;

  icpt_dram_model #(
      .NUM_LINES(NUM_LINES),
      .BASE     (BASE),
      .BAD_LINE0(BAD_LINE0),
      .BAD_LINE1(BAD_LINE1)
  ) u_direct (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_random    (1'b0),
      .i_latency   (dram_latency),
      .i_ready_pct (100),
      .i_aw_valid  (d_aw_valid),
      .o_aw_ready  (d_aw_ready),
      .i_aw        (d_aw),
      .i_w_valid   (d_w_valid),
      .o_w_ready   (d_w_ready),
      .i_w         (d_w),
      .o_b_valid   (d_b_valid),
      .o_b         (d_b),
      .i_ar_valid  (1'b0),
      .o_ar_ready  (d_ar_ready),
      .i_ar        (d_ar_none),
      .o_r_valid   (d_r_valid),
      .o_r         (d_r),
      .o_land_valid(d_land_valid),
      .o_land_line (d_land_line),
      .o_land_start(d_land_start),
      .o_land_beats(d_land_beats),
      .o_land_id   (d_land_id),
      .o_land_data (d_land_data),
      .o_land_strb (d_land_strb)
  );

  // ---------------------------------------------------------------------------
  // Knobs
  // ---------------------------------------------------------------------------
  int mode = MODE_RANDOM;
  int rel_min = 0, rel_max = 0;
  int dec_ready_pct = 100, bready_pct = 100, rready_pct = 100;
  int aw_pct = 0, w_pct = 100, ar_pct = 0, hint_pct = 0, claim_pct = 0;
  int illegal_pct = 0, block_pct = 0, advance_pct = 0, wrap_pct = 0;
  int hot_pct = 50;
  int w_target = 0, r_target = 0;

  // ---------------------------------------------------------------------------
  // Transaction records
  // ---------------------------------------------------------------------------
  logic [35:0] w_addr [NW];
  int          w_len  [NW];
  logic [ 2:0] w_size [NW];
  logic [ 1:0] w_burst[NW];
  int          w_id   [NW];
  bit w_legal[NW], w_bad[NW], w_prot[NW], w_released[NW], w_landed[NW];
  int w_ent[NW], w_awcyc[NW], w_bcyc[NW];
  int           w_ecc_pos[NW];
  logic [127:0] w_data   [NW] [16];
  logic [ 15:0] w_strb   [NW] [16];
  int w_gen = 0, w_aw_done = 0, w_w_txn = 0, w_w_beat = 0, w_b_done = 0;

  logic [35:0] r_addr [NR];
  int          r_len  [NR];
  logic [ 2:0] r_size [NR];
  logic [ 1:0] r_burst[NR];
  int          r_id   [NR];
  bit r_legal[NR], r_bad[NR];
  logic [127:0] r_exp[NR][4];
  int r_gen = 0, r_ar_done = 0, r_r_done = 0, r_beat[NR];

  logic [7:0] ref_mem[NUM_LINES*64];

  // Per-line queue of accepted legal writes not yet landed, in AW order
  int lq[NUM_LINES][QD];
  int lq_head[NUM_LINES], lq_tail[NUM_LINES];
  // Per-ID queues of B and R owed to the L2
  int bq[NIDS][QD];
  int bq_head[NIDS], bq_tail[NIDS];
  int rq[NIDS][QD];
  int rq_head[NIDS], rq_tail[NIDS];

  // Decided entries, hints and claims
  int ent_txn[20];
  bit hint_live[4], hint_rel[4];
  int hint_line_of[4], hint_cyc[4];
  int claim_state[8];
  int claim_line_of[8], claim_cyc[8], claim_drop_at[8];
  bit mark_owed = 0;
  int marks_seen = 0, hints_decided = 0, claims_granted = 0, illegal_w = 0, illegal_r = 0;
  int wr_out = 0, wr_out_max = 0, rd_out = 0, rd_out_max = 0;
  int cnt_write_seen = 0, cnt_write_exp = 0, ecc_uncorr_seen = 0;

  // Release queues per port
  int relq_ent[3][256], relq_due[3][256];
  int relq_head[3], relq_tail[3];

  // Fast path figures
  int lat_dut[64], lat_dir[64];
  int lat_n = 0, lat_state = 0, lat_txn = 0, lat_dir_aw = 0;
  bit d_b_seen = 0, ecc_next = 0;
  int thru_first_b = -1, thru_last_b = -1, thru_b_count = 0, thru_start_txn = 0;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic int line_of(logic [35:0] addr);
    return int'((addr - BASE) >> 6);
  endfunction

  function automatic bit prot_line(int line);
    return line < PROT_LINES;
  endfunction

  function automatic bit legal_burst(logic [35:0] addr, int len, logic [2:0] size,
                                     logic [1:0] burst);
    if (size != 3'd4) return 0;
    if (burst == 2'b01) return (int'(addr[5:4]) + len) <= 3;
    if (burst == 2'b10) return (len == 1 || len == 3) && addr[3:0] == 4'h0;
    return 0;
  endfunction

  // Beat i of a burst lands at this 16-byte position of the line
  function automatic int beat_position(logic [35:0] addr, int len, logic [1:0] burst, int i);
    int start, n, lo;
    start = int'(addr[5:4]);
    if (burst == 2'b10) begin
      n  = len + 1;
      lo = (start / n) * n;
      return lo + ((start - lo + i) % n);
    end
    return start + i;
  endfunction

  function automatic int pick_line();
    if (($urandom % 100) < hot_pct) return int'($urandom % 4) * 7;
    return int'($urandom % NUM_LINES);
  endfunction

  task automatic fail(input string msg);
    errors++;
    if (errors < 20) $display("ERROR cycle %0d: %s", cyc, msg);
  endtask

  // ---------------------------------------------------------------------------
  // Generators
  // ---------------------------------------------------------------------------
  task automatic gen_write(input int t);
    int line, kind, start;
    line = (mode == MODE_THRU) ? (t % 32) : pick_line();
    if (mode == MODE_LAT) line = 1 + (t % 40);
    if (mode == MODE_ECC) line = ecc_next ? ECC_LINE : 100 + (t % 8);
    while (line == ECC_LINE && mode != MODE_ECC) line = pick_line();
    w_size[t]  = 3'd4;
    w_burst[t] = 2'b01;
    start      = 0;
    w_len[t]   = 3;
    kind       = int'($urandom % 100);
    if (mode == MODE_RANDOM && kind < illegal_pct) begin
      case ($urandom % 4)
        0: begin
          w_burst[t] = 2'b00;
          w_len[t]   = int'($urandom % 4);
        end
        1: begin
          start = 2 + int'($urandom % 2);
          w_len[t] = 2 + int'($urandom % 6);
        end
        2: begin
          w_size[t] = 3'd3;
          w_len[t]  = int'($urandom % 4);
        end
        default: begin
          w_burst[t] = 2'b10;
          w_len[t]   = 2;
        end
      endcase
    end else if (mode == MODE_RANDOM && kind < illegal_pct + wrap_pct) begin
      w_burst[t] = 2'b10;
      w_len[t]   = ($urandom % 2) ? 3 : 1;
      start      = int'($urandom % 4);
    end else if (mode == MODE_RANDOM) begin
      start    = int'($urandom % 4);
      w_len[t] = int'($urandom % (4 - start));
    end
    w_addr[t] = BASE + 36'(line * 64 + start * 16);
    if (mode == MODE_RANDOM && w_burst[t] == 2'b01 && ($urandom % 4) == 0) begin
      w_addr[t][3:0] = 4'($urandom);
    end
    w_id[t]    = (mode == MODE_RANDOM) ? int'($urandom % NIDS) : t % 4;
    w_legal[t] = legal_burst(w_addr[t], w_len[t], w_size[t], w_burst[t]);
    w_bad[t]   = (line == BAD_LINE0 || line == BAD_LINE1);
    w_ecc_pos[t] = -1;
    for (int i = 0; i < 16; i++) begin
      w_data[t][i] = {$urandom, $urandom, $urandom, $urandom};
      w_strb[t][i] = (($urandom % 3) == 0) ? 16'($urandom) : 16'hFFFF;
    end
    if (w_burst[t] == 2'b01) w_strb[t][0] = w_strb[t][0] & (16'hFFFF << w_addr[t][3:0]);
  endtask

  task automatic gen_read(input int t);
    int line, start;
    line = pick_line();
    while (line == ECC_LINE) line = pick_line();
    r_size[t]  = 3'd4;
    r_burst[t] = 2'b01;
    start      = int'($urandom % 4);
    r_len[t]   = int'($urandom % (4 - start));
    case ($urandom % 10)
      0: begin
        r_burst[t] = 2'b00;
        r_len[t]   = int'($urandom % 3);
      end
      1: begin
        r_len[t] = 4 + int'($urandom % 4);
      end
      2: begin
        r_burst[t] = 2'b10;
        r_len[t] = ($urandom % 2) ? 3 : 1;
        start = 0;
      end
      3: begin
        r_burst[t] = 2'b10;
        r_len[t] = 1;
        start = int'($urandom % 4);
      end
      default: ;
    endcase
    r_addr[t]  = BASE + 36'(line * 64 + start * 16);
    r_id[t]    = int'($urandom % NIDS);
    r_legal[t] = legal_burst(r_addr[t], r_len[t], r_size[t], r_burst[t]);
    r_bad[t]   = (line == BAD_LINE0 || line == BAD_LINE1);
  endtask

  // ---------------------------------------------------------------------------
  // Monitor and reference model
  // ---------------------------------------------------------------------------
  bit aw_hs = 0, w_hs = 0, ar_hs = 0, hint_hs = 0, claim_hs = 0;

  always @(posedge clk) begin
    aw_hs    = awvalid && awready;
    w_hs     = wvalid && wready;
    ar_hs    = arvalid && arready;
    hint_hs  = hint_valid && hint_ready;
    claim_hs = claim_valid && claim_ready;
    if (rst_n) begin
      cyc++;

      // Writes landing in DRAM, in per-line AW order
      if (land_valid) begin
        int h, line;
        line = land_line;
        if (lq_head[line] == lq_tail[line]) begin
          fail($sformatf("write landed on line %0d with none expected", line));
        end else begin
          bit covered[4];
          h = lq[line][lq_head[line]%QD];
          lq_head[line]++;
          w_landed[h] = 1;
          for (int p = 0; p < 4; p++) covered[p] = 0;
          for (int i = 0; i <= w_len[h]; i++) begin
            int p;
            p = beat_position(w_addr[h], w_len[h], w_burst[h], i);
            covered[p] = 1;
            if (p == w_ecc_pos[h]) begin
              if (land_strb[p] != 16'h0)
                fail($sformatf("txn %0d: corrupted beat sent with strobes", h));
            end else begin
              if (land_strb[p] !== w_strb[h][i])
                fail($sformatf("txn %0d beat %0d: strobe mismatch", h, i));
              for (int b = 0; b < 16; b++) begin
                if (w_strb[h][i][b] && land_data[p][b*8+:8] !== w_data[h][i][b*8+:8]) begin
                  fail($sformatf(
                       "txn %0d beat %0d: data mismatch (write passed on line %0d?)", h, i, line));
                  break;
                end
              end
            end
          end
          for (int p = 0; p < 4; p++) begin
            if (covered[p] != (p >= land_start && p < land_start + land_beats)) begin
              fail($sformatf("txn %0d: DRAM burst covers the wrong beats", h));
            end
          end
          for (int c = 0; c < 8; c++) begin
            if (claim_state[c] != 0 && claim_line_of[c] == line && claim_cyc[c] < w_awcyc[h]) begin
              fail($sformatf("txn %0d landed under claim %0d", h, c));
            end
          end
        end
      end

      // A write released by the trie waits for its own old-line read
      if (dram_aw_valid && dram_aw.id < 16) begin
        if (read_open[dram_aw.id]) fail($sformatf("entry %0d reached DRAM with its read open", dram_aw.id));
      end

      // DRAM AW: only released writes whose older entries are gone
      if (dram_aw_valid && dram_aw_ready) begin
        int line, h;
        line = line_of(dram_aw.addr);
        if (lq_head[line] == lq_tail[line]) begin
          fail("DRAM AW with no write expected on its line");
        end else begin
          h = lq[line][lq_head[line]%QD];
          if (w_prot[h] && !w_released[h])
            fail($sformatf("txn %0d reached DRAM before its release", h));
          if (w_prot[h] && int'(dram_aw.id) != w_ent[h])
            fail($sformatf("txn %0d: DRAM id is not its entry", h));
          for (int k = 0; k < 4; k++) begin
            if (hint_live[k] && !hint_rel[k] && hint_line_of[k] == line && hint_cyc[k] < w_awcyc[h]) begin
              fail($sformatf("txn %0d passed an unreleased hint", h));
            end
          end
        end
      end

      // Releases take effect from the next cycle
      for (int p = 0; p < 3; p++) begin
        if (rel_valid[p]) begin
          if (rel_ent[p] < 16) w_released[ent_txn[rel_ent[p]]] = 1;
          else hint_rel[rel_ent[p]-16] = 1;
        end
      end

      // Marks
      if (dec_valid && dec_ready && dec.kind == DEC_MARK) begin
        if (!mark_owed) fail("mark with no advance");
        if (dec.epoch != epoch) fail("mark carries the wrong epoch");
        mark_owed = 0;
        marks_seen++;
      end
      if (dec_valid && dec.kind != DEC_MARK && !((awvalid && awready) || (hint_valid && hint_ready))) begin
        fail("decision without a handshake");
      end

      // AW
      if (awvalid && awready) begin
        int t, line;
        t = w_aw_done;
        line = line_of(w_addr[t]);
        if (block) fail("AW accepted while blocked");
        if (mark_owed) fail("AW accepted ahead of a pending mark");
        w_awcyc[t]    = cyc;
        w_prot[t]     = w_legal[t] && enable && prot_line(line);
        w_released[t] = 0;
        w_landed[t]   = 0;
        if (!w_legal[t]) illegal_w++;
        if (w_prot[t]) begin
          cnt_write_exp++;
          if (!(dec_valid && dec_ready && dec.kind == DEC_WRITE && dec.line == pa_line(
                  w_addr[t]
              ) && dec.epoch == epoch && dec.ent < 16)) begin
            fail($sformatf("txn %0d: no matching write decision", t));
          end else begin
            w_ent[t] = int'(dec.ent);
            ent_txn[dec.ent] = t;
            begin
              int p, d;
              p = (mode == MODE_RANDOM) ? int'($urandom % 3) : 0;
              d = rel_min + ((rel_max > rel_min) ? int'($urandom % (rel_max - rel_min + 1)) : 0);
              if (mode == MODE_ECC && line == ECC_LINE) d = 60;
              relq_ent[p][relq_tail[p]%256] = int'(dec.ent);
              relq_due[p][relq_tail[p]%256] = cyc + d;
              relq_tail[p]++;
            end
          end
        end else if (dec_valid && dec.kind == DEC_WRITE) begin
          fail($sformatf("txn %0d: decision for an unprotected or illegal write", t));
        end
        if (w_legal[t]) begin
          lq[line][lq_tail[line]%QD] = t;
          lq_tail[line]++;
          if (!w_bad[t]) begin
            for (int i = 0; i <= w_len[t]; i++) begin
              int p;
              p = beat_position(w_addr[t], w_len[t], w_burst[t], i);
              if (p != w_ecc_pos[t]) begin
                for (int b = 0; b < 16; b++) begin
                  if (w_strb[t][i][b]) ref_mem[line*64+p*16+b] = w_data[t][i][b*8+:8];
                end
              end
            end
          end
        end
        bq[w_id[t]][bq_tail[w_id[t]]%QD] = t;
        bq_tail[w_id[t]]++;
        wr_out++;
        if (wr_out > wr_out_max) wr_out_max = wr_out;
        if (wr_out > 16) fail("more than 16 writes held");
        w_aw_done++;
      end

      // Hints
      if (hint_valid && hint_ready) begin
        int line;
        line = line_of(hint_addr);
        if (block) fail("hint accepted while blocked");
        if (mark_owed) fail("hint accepted ahead of a pending mark");
        if (!(enable && prot_line(line)) && dec_valid && dec.kind == DEC_HINT) begin
          fail("decision for an unprotected hint or with logging off");
        end
        if (enable && prot_line(line)) begin
          if (!(dec_valid && dec_ready && dec.kind == DEC_HINT && dec.line == pa_line(
                  hint_addr
              ) && dec.ent >= 16 && dec.ent < 20 && dec.epoch == epoch)) begin
            fail("hint without a matching decision");
          end else begin
            int k, p, d;
            k = int'(dec.ent) - 16;
            hint_live[k] = 1;
            hint_rel[k] = 0;
            hint_line_of[k] = line;
            hint_cyc[k] = cyc;
            hints_decided++;
            p = int'($urandom % 3);
            d = rel_min + ((rel_max > rel_min) ? int'($urandom % (rel_max - rel_min + 1)) : 0);
            relq_ent[p][relq_tail[p]%256] = int'(dec.ent);
            relq_due[p][relq_tail[p]%256] = cyc + d;
            relq_tail[p]++;
          end
        end
      end

      if (advance && enable) mark_owed = 1;
      if (!enable) mark_owed = 0;

      // W progress
      if (wvalid && wready) begin
        if (wlast != (w_w_beat == w_len[w_w_txn])) fail("testbench W sequencing");
        if (w_w_beat == w_len[w_w_txn]) begin
          w_w_txn++;
          w_w_beat = 0;
        end else begin
          w_w_beat++;
        end
      end

      // B
      if (bvalid && bready) begin
        int id, h;
        logic [1:0] exp;
        id = int'(bid);
        if (id >= NIDS || bq_head[id] == bq_tail[id]) begin
          fail($sformatf("B for id %0d with none owed", id));
        end else begin
          h = bq[id][bq_head[id]%QD];
          bq_head[id]++;
          exp = (!w_legal[h] || w_bad[h] || w_ecc_pos[h] >= 0) ? AXI_SLVERR : AXI_OKAY;
          if (bresp !== exp) fail($sformatf("txn %0d: BRESP %0d, expected %0d", h, bresp, exp));
          if (w_legal[h] && !w_landed[h]) fail($sformatf("txn %0d: B before the write landed", h));
          w_bcyc[h] = cyc;
          w_b_done++;
          wr_out--;
          if (mode == MODE_THRU && h >= thru_start_txn) begin
            if (thru_first_b < 0) thru_first_b = cyc;
            thru_last_b = cyc;
            thru_b_count++;
          end
        end
      end

      // AR, after any same-cycle AW so that the AW counts as older
      if (arvalid && arready) begin
        int t, line;
        t = r_ar_done;
        line = line_of(r_addr[t]);
        if (block) fail("AR accepted while blocked");
        if (!r_legal[t]) illegal_r++;
        for (int i = 0; i <= r_len[t] && i < 4; i++) begin
          int p;
          p = beat_position(r_addr[t], r_len[t], r_burst[t], i);
          for (int b = 0; b < 16; b++)
          r_exp[t][i][b*8+:8] = (p < 4) ? ref_mem[line*64+p*16+b] : 8'h00;
        end
        r_beat[t] = 0;
        rq[r_id[t]][rq_tail[r_id[t]]%QD] = t;
        rq_tail[r_id[t]]++;
        rd_out++;
        if (rd_out > rd_out_max) rd_out_max = rd_out;
        // The last beat of a read leaves its table entry for the R output register
        if (rd_out > 33) fail("more than 32 reads held");
        r_ar_done++;
      end

      // R
      if (rvalid && rready) begin
        int id, j, k;
        id = int'(rid);
        if (id >= NIDS || rq_head[id] == rq_tail[id]) begin
          fail($sformatf("R for id %0d with none owed", id));
        end else begin
          j = rq[id][rq_head[id]%QD];
          k = r_beat[j];
          if (rlast != (k == r_len[j])) fail($sformatf("read %0d: RLAST wrong at beat %0d", j, k));
          if (!r_legal[j]) begin
            if (rresp != AXI_SLVERR || rdata !== '0)
              fail($sformatf("read %0d: illegal burst not SLVERR zero", j));
          end else if (r_bad[j]) begin
            if (rresp != AXI_SLVERR) fail($sformatf("read %0d: DRAM error not passed", j));
          end else begin
            if (rresp !== AXI_OKAY) fail($sformatf("read %0d: RRESP %0d", j, rresp));
            if (rdata !== r_exp[j][k])
              fail($sformatf("read %0d beat %0d: data not consistent with older writes", j, k));
          end
          r_beat[j] = k + 1;
          if (rlast || k == r_len[j]) begin
            rq_head[id]++;
            r_r_done++;
            rd_out--;
          end
        end
      end

      // Claims
      if (claim_valid && claim_ready) begin
        claim_state[claim_tag] = 1;
        claim_line_of[claim_tag] = int'(claim_line - pa_line(BASE));
        claim_cyc[claim_tag] = cyc;
      end
      for (int c = 0; c < 8; c++) begin
        if (claim_state[c] == 1 && claim_granted[c]) begin
          int line;
          line = claim_line_of[c];
          if (lq_head[line] != lq_tail[line] && w_awcyc[lq[line][lq_head[line] % QD]] <= claim_cyc[c]) begin
            fail($sformatf("claim %0d granted with an older write outstanding", c));
          end
          claim_state[c]   = 2;
          claim_drop_at[c] = cyc + 5 + int'($urandom % 40);
          claims_granted++;
        end else if (claim_state[c] == 0 && claim_granted[c]) begin
          fail($sformatf("claim %0d granted while not held", c));
        end
      end
      if (claim_drop_valid) claim_state[claim_drop_tag] = 0;

      if (cnt_write) cnt_write_seen++;
      if (ecc_uncorr) ecc_uncorr_seen++;

      // Latency figures
      if (mode == MODE_LAT) begin
        if (d_aw_valid && d_aw_ready) lat_dir_aw = cyc;
        if (d_b_valid && lat_n < 64) begin
          lat_dir[lat_n] = cyc - lat_dir_aw;
          d_b_seen = 1;
        end
        if ((awvalid && !awready) || (wvalid && !wready)) fail("fast path stalled the L2");
        if (bvalid && bready && lat_n < 64) lat_dut[lat_n] = cyc - w_awcyc[lat_txn];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------
  int lat_wait = 0;

  always @(negedge clk) begin
    if (rst_n) begin
      // AW
      if (aw_hs) awvalid = 0;
      if (!awvalid && w_gen < w_target && w_gen < NW) begin
        bit go;
        go = (mode == MODE_LAT) ? (lat_state == 0 && lat_wait == 0) : (($urandom % 100) < aw_pct);
        if (mode == MODE_ECC) go = 1;
        if (go) begin
          gen_write(w_gen);
          awvalid = 1;
          awid    = S_ID_W'(w_id[w_gen]);
          awaddr  = w_addr[w_gen];
          awlen   = 8'(w_len[w_gen]);
          awsize  = w_size[w_gen];
          awburst = w_burst[w_gen];
          if (mode == MODE_LAT) begin
            lat_txn = w_gen;
            lat_state = 1;
            d_aw_valid = 1;
            d_aw.addr = w_addr[w_gen] & ~36'hF;
            d_aw.len = 8'(w_len[w_gen]);
            d_aw.id = '0;
          end
          w_gen++;
        end
      end
      if (lat_state == 2) d_aw_valid = 0;

      // W in AW order, possibly ahead of the AW handshake
      if (w_hs) wvalid = 0;
      if (!wvalid && w_w_txn < w_gen && (($urandom % 100) < w_pct || mode == MODE_LAT)) begin
        wvalid = 1;
        wdata  = w_data[w_w_txn][w_w_beat];
        wstrb  = w_strb[w_w_txn][w_w_beat];
        wlast  = (w_w_beat == w_len[w_w_txn]);
      end
      d_w_valid = (mode == MODE_LAT) && wvalid;
      d_w.data  = wdata;
      d_w.strb  = wstrb;
      d_w.last  = wlast;
      if (mode == MODE_LAT && awvalid) lat_state = 2;

      // AR
      if (ar_hs) arvalid = 0;
      if (!arvalid && r_gen < r_target && r_gen < NR && ($urandom % 100) < ar_pct) begin
        gen_read(r_gen);
        arvalid = 1;
        arid    = S_ID_W'(r_id[r_gen]);
        araddr  = r_addr[r_gen];
        arlen   = 8'(r_len[r_gen]);
        arsize  = r_size[r_gen];
        arburst = r_burst[r_gen];
        r_gen++;
      end

      bready = ($urandom % 100) < bready_pct;
      rready = ($urandom % 100) < rready_pct;
      dec_ready = ($urandom % 100) < dec_ready_pct;

      // Hints
      if (hint_hs) hint_valid = 0;
      if (!hint_valid && ($urandom % 1000) < hint_pct) begin
        hint_valid = 1;
        hint_addr  = BASE + 36'(pick_line() * 64);
      end

      // Claims and drops
      if (claim_hs) claim_valid = 0;
      if (!claim_valid && ($urandom % 1000) < claim_pct) begin
        int c;
        c = int'($urandom % 8);
        if (claim_state[c] == 0) begin
          claim_valid = 1;
          claim_tag   = 3'(c);
          claim_line  = pa_line(BASE) + line_t'(pick_line());
        end
      end
      claim_drop_valid = 0;
      for (int c = 0; c < 8; c++) begin
        if (!claim_drop_valid && claim_state[c] == 2 && claim_drop_at[c] <= cyc) begin
          claim_drop_valid = 1;
          claim_drop_tag   = 3'(c);
        end
      end

      // Releases. A trie release leaves the entry's old-line read open for
      // a random time, as when the writer read the line before the trie
      // found it logged.
      for (int p = 0; p < 3; p++) begin
        rel_valid[p] = 0;
        if (relq_head[p] != relq_tail[p] && relq_due[p][relq_head[p]%256] <= cyc) begin
          rel_valid[p] = 1;
          rel_ent[p]   = 5'(relq_ent[p][relq_head[p]%256]);
          relq_head[p]++;
          if (p == 1 && mode == MODE_RANDOM && ($urandom % 2) == 0) begin
            open_until[rel_ent[p]] = cyc + 1 + int'($urandom % 48);
            open_checks++;
          end
        end
      end
      for (int e = 0; e < 20; e++) read_open[e] = (cyc < open_until[e]);

      // Interval advance, the epoch changes after the advance cycle. Like the
      // scheduler, no advance is made while the previous mark is pending.
      if (advance) begin
        advance = 0;
        epoch.gin = epoch.gin + 1;
        epoch.stamp = epoch.stamp + 1;
      end else if (!mark_pend && !mark_owed && ($urandom % 1000) < advance_pct) begin
        advance = 1;
      end

      if (block) block = ($urandom % 4) != 0;
      else block = ($urandom % 1000) < block_pct;

      scrub_tick = (mode == MODE_RANDOM) && (($urandom % 16) == 0);

      // Latency sequencing: one write at a time with a gap
      if (mode == MODE_LAT) begin
        if (lat_wait > 0) lat_wait--;
        if (lat_state == 2 && !awvalid && w_b_done == w_gen && d_b_seen) begin
          lat_n++;
          lat_state = 0;
          lat_wait  = 30;
          d_b_seen  = 0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  task automatic wait_drained(input int limit);
    int n;
    n = 0;
    while ((w_gen < w_target || r_gen < r_target || w_b_done < w_gen || r_r_done < r_gen || awvalid || arvalid || wvalid ||
            claim_state[0] + claim_state[1] + claim_state[2] + claim_state[3] + claim_state[4] +
            claim_state[5] + claim_state[6] + claim_state[7] != 0) && n < limit) begin
      @(posedge clk);
      n++;
    end
    if (n >= limit) fail("traffic did not drain");
    @(negedge clk);
  endtask

  initial begin
    int seed, added_max, added_sum, scale;
    real per_line;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("scale=%d", scale)) scale = 1;
    void'($urandom(seed));
    cfg = '0;
    cfg.region[0].base = page_t'(BASE >> 12);
    cfg.region[0].pages = 24'd1;
    cfg.region[2].base = page_t'(24'hFF_0000);
    cfg.region[2].pages = 24'd16;
    epoch = '0;
    for (int i = 0; i < NUM_LINES * 64; i++) ref_mem[i] = 8'h00;
    for (int i = 0; i < NUM_LINES; i++) begin
      lq_head[i] = 0;
      lq_tail[i] = 0;
    end
    for (int i = 0; i < NIDS; i++) begin
      bq_head[i] = 0;
      bq_tail[i] = 0;
      rq_head[i] = 0;
      rq_tail[i] = 0;
    end
    for (int p = 0; p < 3; p++) begin
      relq_head[p] = 0;
      relq_tail[p] = 0;
      rel_valid[p] = 0;
      rel_ent[p]   = 0;
    end
    for (int c = 0; c < 8; c++) claim_state[c] = 0;
    for (int e = 0; e < 20; e++) open_until[e] = 0;
    for (int k = 0; k < 4; k++) begin
      hint_live[k] = 0;
      hint_rel[k]  = 0;
    end

    repeat (5) @(posedge clk);
    if (awready || wready || arready || hint_ready || claim_ready || dec_valid || bvalid || rvalid ||
        dram_aw_valid || dram_w_valid || dram_ar_valid) begin
      fail("ready or valid high during reset");
    end
    @(negedge clk);
    rst_n = 1;
    repeat (3) @(posedge clk);
    if (awready || arready || hint_ready || claim_ready) fail("ready high before RAM init done");
    repeat (200) @(posedge clk);

    // Fast path: ideal filter, fixed DRAM latency, one write at a time
    mode = MODE_LAT;
    rel_min = 0;
    rel_max = 0;
    w_target = 32;
    wait_drained(20000);
    added_max = -100;
    added_sum = 0;
    for (int i = 0; i < lat_n && i < 32; i++) begin
      if (lat_dut[i] - lat_dir[i] > added_max) added_max = lat_dut[i] - lat_dir[i];
      added_sum += lat_dut[i] - lat_dir[i];
    end
    $display(
        "FAST PATH: %0d writes, direct AW-to-B %0d cycles, interceptor %0d cycles, added max %0d mean %0.2f",
        lat_n, lat_dir[0], lat_dut[0], added_max, real'(added_sum) / lat_n);
    if (lat_n != 32) fail("latency phase incomplete");
    if (added_max > 2) fail("fast path adds more than 2 cycles");

    // Fast path throughput: back-to-back full-line writes
    mode = MODE_THRU;
    aw_pct = 100;
    w_pct = 100;
    thru_start_txn = w_gen + 16;
    w_target = w_gen + 16 + 128;
    wait_drained(20000);
    per_line = real'(thru_last_b - thru_first_b) / ((thru_b_count > 1) ? thru_b_count - 1 : 1);
    $display("FAST PATH: %0d back-to-back lines, %0.2f cycles per line", thru_b_count, per_line);
    if (per_line > 4.05) fail("fast path slower than one line every 4 cycles");

    // Random traffic with every feature
    mode = MODE_RANDOM;
    dram_random = 1;
    dram_ready_pct = 70;
    dram_latency = 4;
    rel_min = 1;
    rel_max = 40;
    dec_ready_pct = 85;
    bready_pct = 75;
    rready_pct = 75;
    aw_pct = 40;
    w_pct = 80;
    ar_pct = 30;
    hint_pct = 60;
    claim_pct = 40;
    illegal_pct = 8;
    wrap_pct = 15;
    block_pct = 3;
    advance_pct = 6;
    w_target = w_gen + 2500 / scale;
    r_target = r_gen + 1500 / scale;
    wait_drained(300000);

    // Full tables: slow releases and a stalled B and R channel
    rel_min = 150;
    rel_max = 300;
    bready_pct = 20;
    rready_pct = 10;
    ar_pct = 60;
    aw_pct = 80;
    hint_pct = 0;
    claim_pct = 0;
    block_pct = 0;
    advance_pct = 0;
    w_target = w_gen + 600 / scale + 100;
    r_target = r_gen + 600 / scale + 100;
    wait_drained(300000);
    if (wr_out_max != 16) fail($sformatf("write table never filled (max %0d)", wr_out_max));
    if (rd_out_max < 32) fail($sformatf("read table never filled (max %0d)", rd_out_max));

    // Logging off: no decisions, no marks
    enable = 0;
    rel_min = 1;
    rel_max = 10;
    bready_pct = 90;
    rready_pct = 90;
    advance_pct = 20;
    hint_pct = 100;
    w_target = w_gen + 300 / scale;
    r_target = r_gen + 100 / scale;
    wait_drained(100000);
    enable = 1;
    advance_pct = 0;
    hint_pct = 0;
    ar_pct = 0;

    // Uncorrectable error in the write buffer
    mode = MODE_ECC;
    dram_random = 0;
    dram_latency = 8;
    bready_pct = 100;
    rel_min = 0;
    rel_max = 0;
    for (int n = 0; n < 4; n++) begin
      int t, f, a;
      ecc_next = 1;
      w_target = w_gen + 1;
      while (w_gen < w_target) @(negedge clk);
      t = w_gen - 1;
      while (w_w_txn <= t) @(negedge clk);
      ecc_next = 0;
      w_target = w_gen + 1;
      while (w_gen < w_target) @(negedge clk);
      f = w_gen - 1;
      while (!(w_awcyc[f] > 0 && w_landed[f])) @(negedge clk);
      repeat (4) @(negedge clk);
      if (w_landed[t]) fail("ECC target write released too early for the test");
      w_ecc_pos[t] = beat_position(w_addr[t], w_len[t], w_burst[t], 1);
      for (int i = 0; i < 16; i++) begin
        ref_mem[ECC_LINE*64+w_ecc_pos[t]*16+i] = u_dram.mem[ECC_LINE*64+w_ecc_pos[t]*16+i];
      end
      a = w_ent[t] * 4 + w_ecc_pos[t];
      u_dut.u_wbuf.u_ram.flip_bit(6'(a), 8'd3);
      u_dut.u_wbuf.u_ram.flip_bit(6'(a), 8'd77);
      wait_drained(5000);
    end

    // Final drain and memory compare
    mode = MODE_DRAIN;
    wait_drained(50000);
    repeat (20) @(posedge clk);
    if (!idle) fail("o_idle low after drain");
    for (int l = 0; l < NUM_LINES; l++) begin
      for (int b = 0; b < 64; b++) begin
        if (u_dram.mem[l*64+b] !== ref_mem[l*64+b]) begin
          fail(
              $sformatf(
              "DRAM line %0d byte %0d is %h, expected %h", l, b, u_dram.mem[l*64+b], ref_mem[l*64+b]
              ));
          break;
        end
      end
    end
    if (cnt_write_seen != cnt_write_exp) fail("write counter pulses do not match protected writes");
    if (ecc_uncorr_seen == 0) fail("no uncorrectable ECC event seen");
    if (open_checks == 0) fail("no trie release was given an open read");

    $display(
        "writes %0d (illegal %0d), reads %0d (illegal %0d), hints decided %0d, claims granted %0d, marks %0d",
        w_b_done, illegal_w, r_r_done, illegal_r, hints_decided, claims_granted, marks_seen);
    $display("max held: writes %0d, reads %0d; ECC uncorrectable events %0d", wr_out_max,
             rd_out_max, ecc_uncorr_seen);
    if (errors != 0) $fatal(1, "FAIL tb_icpt: %0d errors", errors);
    $display("PASS tb_icpt");
    $finish;
  end

  initial begin
    #(WATCHDOG * 10);
    $fatal(1, "FAIL tb_icpt: watchdog at cycle %0d", cyc);
  end

endmodule
