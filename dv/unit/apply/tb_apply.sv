// =============================================================================
// tb_apply.sv : unit testbench for the base apply engine
// =============================================================================

`timescale 1ns / 1ps

module tb_apply;
  import fj_cpr_pkg::*;

  localparam int MAX_P = 2048;
  localparam int MAX_INT = 64;
  localparam int MAX_LEAF = 64;
  localparam int POOL_LINES = 4096;
  localparam ma_t BASE_IMAGE = 30'h0001_0000;
  localparam ma_t ARENA_BASE = 30'h0008_0000;
  localparam int ARENA_PAGES = 16;
  localparam int INT_NODES = 16;
  localparam int SLOT_PAGES = 12;
  localparam ma_t POOL_BASE = 30'h0010_0000;
  localparam ma_t TAG_BASE = 30'h0014_0000;
  localparam int WATCHDOG = 3_000_000;

  // Root header CRC as written
  localparam int ROOT_GOOD = 0;
  localparam int ROOT_MARKED = 1;
  localparam int ROOT_CORRUPT = 2;

  // ---------------------------------------------------------------------------
  // Clock, reset and random numbers
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  int cyc;
  int errors;
  logic [31:0] rng_state;

  initial clk = 1'b0;
  always #5 clk = !clk;

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > WATCHDOG) begin
      $display("FAIL: watchdog at cycle %0d", cyc);
      $fatal(1);
    end
  end

  function automatic logic [31:0] rnd();
    logic [31:0] x;
    x = rng_state;
    x = x ^ (x << 13);
    x = x ^ (x >> 17);
    x = x ^ (x << 5);
    rng_state = x;
    return x;
  endfunction

  task automatic fail(input string msg);
    errors = errors + 1;
    $display("ERROR @%0d: %s", cyc, msg);
    if (errors > 20) begin
      $display("FAIL: too many errors");
      $fatal(1);
    end
  endtask

  // ---------------------------------------------------------------------------
  // DUT and MRAM model
  // ---------------------------------------------------------------------------
  cfg_t       cfg;
  logic       start;
  logic       return_only;
  chain_ent_t entry;
  logic       base_valid;
  logic       base_area;
  logic       done;
  logic       mram_err;
  logic       node_bad;
  logic       fold_valid;
  logic       fold_ready;
  fold_req_t  fold;
  logic       lost;
  line_t      lost_line;
  logic       ret_valid;
  logic       ret_ready;
  mptr_t      ret_ptr;
  logic       idle;

  logic       aw_valid;
  logic       aw_ready;
  mem_a_t     aw;
  logic       w_valid;
  logic       w_ready;
  mem_w_t     w;
  logic       b_valid;
  mem_b_t     b;
  logic       ar_valid;
  logic       ar_ready;
  mem_a_t     ar;
  logic       r_valid;
  mem_r_t     r;

  fj_apply u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_cfg          (cfg),
      .i_start        (start),
      .i_return_only  (return_only),
      .i_entry        (entry),
      .i_base_valid   (base_valid),
      .i_base_area    (base_area),
      .o_done         (done),
      .o_mram_err     (mram_err),
      .o_node_bad     (node_bad),
      .o_fold_valid   (fold_valid),
      .i_fold_ready   (fold_ready),
      .o_fold         (fold),
      .o_lost         (lost),
      .o_lost_line    (lost_line),
      .o_ret_valid    (ret_valid),
      .i_ret_ready    (ret_ready),
      .o_ret_ptr      (ret_ptr),
      .o_mram_aw_valid(aw_valid),
      .i_mram_aw_ready(aw_ready),
      .o_mram_aw      (aw),
      .o_mram_w_valid (w_valid),
      .i_mram_w_ready (w_ready),
      .o_mram_w       (w),
      .i_mram_b_valid (b_valid),
      .i_mram_b       (b),
      .o_mram_ar_valid(ar_valid),
      .i_mram_ar_ready(ar_ready),
      .o_mram_ar      (ar),
      .i_mram_r_valid (r_valid),
      .i_mram_r       (r),
      .o_idle         (idle)
  );

  tb_mram #(
      .MEM_BEATS(131072)
  ) u_mram (
      .clk     (clk),
      .rst_n   (rst_n),
      .aw_valid(aw_valid),
      .aw_ready(aw_ready),
      .aw      (aw),
      .w_valid (w_valid),
      .w_ready (w_ready),
      .w       (w),
      .b_valid (b_valid),
      .b       (b),
      .ar_valid(ar_valid),
      .ar_ready(ar_ready),
      .ar      (ar),
      .r_valid (r_valid),
      .r       (r)
  );

  // ---------------------------------------------------------------------------
  // CRC-32C over a byte stream, reflected, one bit at a time
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] crc_byte(logic [31:0] c, logic [7:0] d);
    c = c ^ 32'(d);
    for (int k = 0; k < 8; k++) c = c[0] ? ((c >> 1) ^ 32'h82F6_3B78) : (c >> 1);
    return c;
  endfunction

  function automatic logic [31:0] crc_beat(logic [31:0] c, logic [127:0] v);
    for (int i = 0; i < 16; i++) c = crc_byte(c, v[8*i+:8]);
    return c;
  endfunction

  // Tag for a line: CRC over the 64 data bytes and the tag with the CRC zero
  function automatic logic [127:0] make_tag(logic [511:0] data, line_t line, int ptr);
    logic [127:0] t;
    logic [31:0] c;
    t = '0;
    t[29:0] = line;
    t[55:32] = 24'(ptr);
    c = 32'hFFFF_FFFF;
    for (int k = 0; k < 4; k++) c = crc_beat(c, data[128*k+:128]);
    c = crc_beat(c, t);
    t[127:96] = c ^ 32'hFFFF_FFFF;
    return t;
  endfunction

  function automatic logic [127:0] rnd_beat();
    return {rnd(), rnd(), rnd(), rnd()};
  endfunction

  function automatic logic [511:0] peek_line(ma_t a);
    logic [511:0] v;
    for (int k = 0; k < 4; k++) v[128*k+:128] = u_mram.peek(a + ma_t'(16 * k));
    return v;
  endfunction

  task automatic poke_line(input ma_t a, input logic [511:0] v);
    for (int k = 0; k < 4; k++) u_mram.poke(a + ma_t'(16 * k), v[128*k+:128]);
  endtask

  // ---------------------------------------------------------------------------
  // Scenario model
  // ---------------------------------------------------------------------------
  int           n_pages;
  int           page_of    [MAX_P/64];
  int           p_lines;
  line_t        line_of    [MAX_P];
  int           ptr_of     [MAX_P];
  bit           in_trie    [MAX_P];
  bit           src_bad    [MAX_P];
  bit           exp_bad    [MAX_P];
  logic [511:0] exp_data   [MAX_P];
  logic [127:0] exp_tag    [MAX_P];
  bit           ptr_used   [POOL_LINES];
  bit           exp_ret    [POOL_LINES];
  int           got_ret    [POOL_LINES];

  int           int_ent    [MAX_INT][256];
  int           leaf_ptr   [MAX_LEAF][64];
  bit           leaf_valid [MAX_LEAF][64];
  int           n_int;
  int           n_leaf;
  bit           int_bad    [MAX_INT];
  bit           leaf_bad   [MAX_LEAF];
  bit           int_rerr   [MAX_INT];
  bit           leaf_rerr  [MAX_LEAF];
  bit           int_rerr_ret [MAX_INT];
  bit           leaf_rerr_ret[MAX_LEAF];
  int           gen;
  int           root_crc;
  bit           exp_node_bad;
  bit           exp_mram_err;

  // Observed folds and lost lines, in order
  line_t        fold_seen  [MAX_P];
  int           n_fold;
  line_t        lost_seen  [MAX_P];
  int           n_lost;
  int           n_ret;
  int           n_aw;
  int           fold_ready_pct;
  int           ret_ready_pct;

  function automatic ma_t arena_addr();
    return ARENA_BASE + ma_t'(2 * ARENA_PAGES * 4096);
  endfunction

  function automatic ma_t base_line_addr(int area, int j);
    return BASE_IMAGE + ma_t'((area * p_lines + j) * 64);
  endfunction

  function automatic ma_t base_tag_addr(int area, int j);
    return TAG_BASE + ma_t'((POOL_LINES + area * p_lines + j) * 16);
  endfunction

  region_t [NUM_REGIONS-1:0] regions;

  task automatic set_regions(input int kind);
    cfg = '0;
    cfg.mram_base_image = BASE_IMAGE;
    cfg.mram_arena_base = ARENA_BASE;
    cfg.mram_arena_pages = 18'(ARENA_PAGES);
    cfg.mram_pool_base = POOL_BASE;
    cfg.mram_pool_lines = 24'(POOL_LINES);
    cfg.mram_tag_base = TAG_BASE;
    cfg.meta_int_nodes = 24'(INT_NODES);
    cfg.meta_slot_pages = 24'(SLOT_PAGES);
    if (kind == 0) begin
      // Regions out of address order, across level 1 and level 2 nodes
      cfg.region[0].base = 24'h01_2345;
      cfg.region[0].pages = 24'd3;
      cfg.region[1].base = 24'h00_20FE;
      cfg.region[1].pages = 24'd4;
      cfg.region[3].base = 24'h3F_0000;
      cfg.region[3].pages = 24'd2;
    end else begin
      cfg.region[1].base = 24'h00_4000;
      cfg.region[1].pages = 24'd32;
    end
    n_pages = 0;
    regions = cfg.region;
    for (int k = 0; k < NUM_REGIONS; k++) begin
      for (int p = 0; p < int'(regions[k].pages); p++) begin
        page_of[n_pages] = int'(regions[k].base) + p;
        n_pages = n_pages + 1;
      end
    end
    p_lines = n_pages * 64;
    for (int j = 0; j < p_lines; j++) line_of[j] = line_t'({page_of[j/64], 6'(j % 64)});
  endtask

  function automatic int alloc_int();
    n_int = n_int + 1;
    for (int k = 0; k < 256; k++) int_ent[n_int-1][k] = 0;
    return n_int - 1;
  endfunction

  function automatic int alloc_leaf();
    n_leaf = n_leaf + 1;
    for (int k = 0; k < 64; k++) begin
      leaf_valid[n_leaf-1][k] = 1'b0;
      leaf_ptr[n_leaf-1][k] = 0;
    end
    return n_leaf - 1;
  endfunction

  // Build the trie of the entry: pages with a trie line get a path
  task automatic build_trie(input int pct, input int empty_pct);
    int pg;
    int n1;
    int n2;
    int lf;
    bit any;
    int p;
    n_int = 0;
    n_leaf = 1;
    void'(alloc_int());
    for (int k = 0; k < POOL_LINES; k++) ptr_used[k] = 1'b0;
    for (int i = 0; i < n_pages; i++) begin
      pg = page_of[i];
      any = 1'b0;
      for (int s = 0; s < 64; s++) begin
        in_trie[i*64+s] = (int'(rnd() % 100) < pct);
        any = any | in_trie[i*64+s];
      end
      if (any || int'(rnd() % 100) < empty_pct) begin
        if (int_ent[0][(pg>>16)&255] == 0) int_ent[0][(pg>>16)&255] = alloc_int();
        n1 = int_ent[0][(pg>>16)&255];
        if (int_ent[n1][(pg>>8)&255] == 0) int_ent[n1][(pg>>8)&255] = alloc_int();
        n2 = int_ent[n1][(pg>>8)&255];
        lf = alloc_leaf();
        int_ent[n2][pg&255] = lf;
        for (int s = 0; s < 64; s++) begin
          if (in_trie[i*64+s]) begin
            do p = 1 + int'(rnd() % (POOL_LINES - 1)); while (ptr_used[p]);
            ptr_used[p] = 1'b1;
            ptr_of[i*64+s] = p;
            leaf_valid[lf][s] = 1'b1;
            leaf_ptr[lf][s] = p;
          end
        end
      end
    end
  endtask

  // Sector CRC with the position word in place of the CRC field
  function automatic logic [31:0] sec_crc(logic [95:0] payload, int pool, int node, int sector);
    logic [127:0] v;
    v = {2'(pool), 24'(node), 6'(sector), payload};
    return crc_beat(32'hFFFF_FFFF, v) ^ 32'hFFFF_FFFF;
  endfunction

  // Write every node and header of the trie into the arena
  task automatic write_arena();
    logic [127:0] v;
    logic [127:0] hdr;
    logic [31:0] c;
    logic [47:0] ent[2];
    ma_t a;
    int prefix;
    int level;
    for (int n = 0; n < n_int; n++) begin
      a = arena_addr() + ma_t'(n * 1024);
      c = 32'hFFFF_FFFF;
      for (int s = 0; s < 64; s++) begin
        v[95:0] = {24'(int_ent[n][4*s+3]), 24'(int_ent[n][4*s+2]), 24'(int_ent[n][4*s+1]),
                   24'(int_ent[n][4*s])};
        v[127:96] = sec_crc(v[95:0], 1, n, s);
        u_mram.poke(a + ma_t'(16 * s), v);
        c = crc_beat(c, v);
      end
      // Level and prefix from where the node hangs
      level = 3;
      prefix = 0;
      for (int r = 0; r < 256; r++) begin
        if (int_ent[0][r] == n && n != 0) begin
          level = 2;
          prefix = r << 16;
        end
      end
      for (int m = 1; m < n_int; m++) begin
        for (int r = 0; r < 256; r++) begin
          if (int_ent[m][r] == n && n != 0 && level != 2 && m != n) begin
            level = 1;
            for (int q = 0; q < 256; q++) if (int_ent[0][q] == m) prefix = (q << 16) | (r << 8);
          end
        end
      end
      hdr = '0;
      hdr[1:0] = 2'(level);
      hdr[31:8] = 24'(prefix);
      hdr[55:32] = 24'(n);
      // A bad interior node carries another generation under a valid CRC
      hdr[79:64] = int_bad[n] ? 16'(gen ^ 32'h0100) : 16'(gen);
      hdr[127:96] = crc_beat(c, hdr) ^ 32'hFFFF_FFFF;
      // Marked root: CRC inverted. Corrupted root: CRC with bit 0 flipped.
      if (n == 0 && root_crc == ROOT_MARKED) hdr[127:96] = ~hdr[127:96];
      if (n == 0 && root_crc == ROOT_CORRUPT) hdr[96] = ~hdr[96];
      u_mram.poke(arena_addr() + ma_t'(SLOT_PAGES * 4096 + n * 16), hdr);
    end
    for (int n = 1; n < n_leaf; n++) begin
      a = arena_addr() + ma_t'(INT_NODES * 1024 + n * 512);
      c = 32'hFFFF_FFFF;
      for (int s = 0; s < 32; s++) begin
        for (int e = 0; e < 2; e++) begin
          ent[e] = '0;
          ent[e][0] = leaf_valid[n][2*s+e];
          ent[e][1] = rnd() % 2;
          ent[e][8:2] = 7'(rnd());
          ent[e][32:9] = 24'(leaf_ptr[n][2*s+e]);
        end
        v[95:0] = {ent[1], ent[0]};
        v[127:96] = sec_crc(v[95:0], 0, n, s);
        u_mram.poke(a + ma_t'(16 * s), v);
        c = crc_beat(c, v);
      end
      prefix = 0;
      for (int m = 1; m < n_int; m++) begin
        for (int r = 0; r < 256; r++) begin
          if (int_ent[m][r] == n) begin
            for (int q = 0; q < 256; q++) begin
              for (int t = 1; t < n_int; t++) begin
                if (int_ent[t][q] == m) begin
                  for (int u = 0; u < 256; u++) if (int_ent[0][u] == t) prefix = (u << 16) | (q << 8) | r;
                end
              end
            end
          end
        end
      end
      hdr = '0;
      hdr[31:8] = 24'(prefix);
      hdr[55:32] = 24'(n);
      hdr[79:64] = 16'(gen);
      hdr[127:96] = crc_beat(c, hdr) ^ 32'hFFFF_FFFF;
      if (leaf_bad[n]) hdr[127:96] = hdr[127:96] ^ 32'h0000_0010;
      u_mram.poke(arena_addr() + ma_t'(SLOT_PAGES * 4096 + (INT_NODES + n) * 16), hdr);
    end
  endtask

  // Source images: pool lines of the trie and the base area in use
  task automatic write_sources(input int area, input bit with_base);
    logic [511:0] d;
    for (int j = 0; j < p_lines; j++) begin
      src_bad[j] = 1'b0;
      if (in_trie[j]) begin
        d = {rnd_beat(), rnd_beat(), rnd_beat(), rnd_beat()};
        poke_line(POOL_BASE + ma_t'(ptr_of[j] * 64), d);
        u_mram.poke(TAG_BASE + ma_t'(ptr_of[j] * 16), make_tag(d, line_of[j], ptr_of[j]));
      end
      d = {rnd_beat(), rnd_beat(), rnd_beat(), rnd_beat()};
      poke_line(base_line_addr(area, j), d);
      if (with_base) u_mram.poke(base_tag_addr(area, j), make_tag(d, line_of[j], 0));
      else u_mram.poke(base_tag_addr(area, j), rnd_beat());
      poke_line(base_line_addr(1 - area, j), {rnd_beat(), rnd_beat(), rnd_beat(), rnd_beat()});
      u_mram.poke(base_tag_addr(1 - area, j), rnd_beat());
    end
  endtask

  // Page status from the trie as written, following the node checks, in the
  // copy walk or in the return walk
  task automatic page_path(input int pg, input bit ret_walk, output int status, output int lf);
    int n1;
    int n2;
    bit n1_rerr;
    bit n2_rerr;
    bit lf_rerr;
    status = 1;
    lf = 0;
    if (int_bad[0] || root_crc == ROOT_CORRUPT || (root_crc == ROOT_MARKED && !ret_walk)) begin
      status = 2;
      return;
    end
    n1 = int_ent[0][(pg>>16)&255];
    if (n1 == 0) begin
      status = 0;
      return;
    end
    n1_rerr = (n1 < n_int) && (ret_walk ? int_rerr_ret[n1] : int_rerr[n1]);
    if (n1 >= n_int || int_bad[n1] || n1_rerr) begin
      status = 2;
      return;
    end
    n2 = int_ent[n1][(pg>>8)&255];
    if (n2 == 0) begin
      status = 0;
      return;
    end
    n2_rerr = (n2 < n_int) && (ret_walk ? int_rerr_ret[n2] : int_rerr[n2]);
    if (n2 >= n_int || int_bad[n2] || n2_rerr) begin
      status = 2;
      return;
    end
    lf = int_ent[n2][pg&255];
    lf_rerr = (lf < n_leaf) && (ret_walk ? leaf_rerr_ret[lf] : leaf_rerr[lf]);
    if (lf == 0) status = 0;
    else if (lf >= n_leaf || leaf_bad[lf] || lf_rerr) status = 2;
  endtask

  // Expected destination image, folds and returns. Returns follow the
  // return walk, which reads every node again.
  task automatic expect_results(input int area, input bit with_base);
    int status;
    int lf;
    int ret_status;
    int ret_lf;
    int s;
    int p;
    ma_t src;
    ma_t stag;
    logic [127:0] t;
    logic [511:0] d;
    for (int k = 0; k < POOL_LINES; k++) exp_ret[k] = 1'b0;
    exp_node_bad = 1'b0;
    for (int j = 0; j < p_lines; j++) begin
      page_path(page_of[j/64], 1'b0, status, lf);
      page_path(page_of[j/64], 1'b1, ret_status, ret_lf);
      if (status == 2) exp_node_bad = 1'b1;
      s = j % 64;
      if (ret_status == 1 && leaf_valid[ret_lf][s] && leaf_ptr[ret_lf][s] >= 1 &&
          leaf_ptr[ret_lf][s] < POOL_LINES)
        exp_ret[leaf_ptr[ret_lf][s]] = 1'b1;
      exp_bad[j] = 1'b0;
      src = '0;
      stag = '0;
      p = 0;
      if (status == 2) exp_bad[j] = 1'b1;
      else if (status == 1 && leaf_valid[lf][s]) begin
        p = leaf_ptr[lf][s];
        if (p >= 1 && p < POOL_LINES) begin
          src = POOL_BASE + ma_t'(p * 64);
          stag = TAG_BASE + ma_t'(p * 16);
        end else exp_bad[j] = 1'b1;
      end else if (with_base) begin
        src = base_line_addr(area, j);
        stag = base_tag_addr(area, j);
      end else exp_bad[j] = 1'b1;
      if (!exp_bad[j]) begin
        d = peek_line(src);
        t = u_mram.peek(stag);
        if (src_bad[j] || t != make_tag(d, line_of[j], p)) exp_bad[j] = 1'b1;
      end
      if (exp_bad[j]) begin
        exp_data[j] = '0;
        exp_tag[j] = '0;
      end else begin
        exp_data[j] = d;
        exp_tag[j] = make_tag(d, line_of[j], 0);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n) begin
      if (fold_valid && fold_ready) begin
        if (n_fold < MAX_P) fold_seen[n_fold] = line_t'({fold.page, fold.sector, fold.mask == 2'b10});
        if (fold.mask != 2'b01 && fold.mask != 2'b10) fail("fold mask with two lines");
        n_fold = n_fold + 1;
      end
      if (lost) begin
        if (n_lost < MAX_P) lost_seen[n_lost] = lost_line;
        n_lost = n_lost + 1;
      end
      if (ret_valid && ret_ready) begin
        if (ret_ptr < POOL_LINES) got_ret[ret_ptr] = got_ret[ret_ptr] + 1;
        n_ret = n_ret + 1;
      end
      if (aw_valid && aw_ready) n_aw = n_aw + 1;
    end
    fold_ready <= int'(rnd() % 100) < fold_ready_pct;
    ret_ready  <= int'(rnd() % 100) < ret_ready_pct;
  end

  // ---------------------------------------------------------------------------
  // Double error in the line buffer
  // ---------------------------------------------------------------------------
  // Two data bits of the second beat of one line are flipped once the beat is
  // in the buffer. The line must be folded and lost, and its destination tag
  // must carry the inverted CRC.
  int  ecc_j;
  bit  ecc_armed;
  bit  ecc_pending;
  bit  ecc_done;
  int  ecc_addr;

  always @(negedge clk) begin
    if (ecc_pending) begin
      u_dut.u_copy.u_line_ram.flip_bit(6'(ecc_addr), 8'd0);
      u_dut.u_copy.u_line_ram.flip_bit(6'(ecc_addr), 8'd1);
      ecc_pending = 1'b0;
      ecc_done    = 1'b1;
    end else if (ecc_armed && !ecc_done && u_dut.u_copy.buf_wr_en &&
                 u_dut.u_copy.sl_line_r[u_dut.u_copy.r_slot] == line_of[ecc_j] &&
                 u_dut.u_copy.sl_beats_r[u_dut.u_copy.r_slot] == 3'd1) begin
      ecc_addr    = int'(u_dut.u_copy.buf_wr_addr);
      ecc_pending = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Run and check one apply
  // ---------------------------------------------------------------------------
  int t_start;
  int t_copy;
  int t_done;

  task automatic run_apply(input string name, input int area, input bit with_base, input bit full,
                           input bit ret_only);
    int n;
    int bad_lines;
    int ret_lines;
    bit saw_err;
    bit saw_bad;
    logic [511:0] d;
    logic [127:0] t;
    n_fold = 0;
    n_lost = 0;
    n_ret = 0;
    n_aw = 0;
    for (int k = 0; k < POOL_LINES; k++) got_ret[k] = 0;
    entry = '0;
    entry.valid = 1'b1;
    entry.full = full;
    entry.arena = 3'd2;
    entry.first_gen = 16'(gen);
    entry.last_gen = 16'(gen);
    entry.ints = 24'(n_int);
    entry.leaves = 24'(n_leaf);
    base_valid = with_base;
    base_area = 1'(area);
    @(negedge clk);
    if (!idle) fail("engine not idle before start");
    start = 1'b1;
    return_only = ret_only;
    t_start = cyc;
    @(negedge clk);
    start = 1'b0;
    return_only = 1'b0;
    n = 0;
    t_copy = 0;
    while (!done) begin
      @(negedge clk);
      if (t_copy == 0 && u_dut.u_copy.o_done) t_copy = cyc;
      n = n + 1;
      if (n > 1_000_000) begin
        $display("FAIL: %s did not finish", name);
        $fatal(1);
      end
    end
    t_done = cyc;
    saw_err = mram_err;
    saw_bad = node_bad;
    repeat (5) @(negedge clk);
    if (!idle) fail($sformatf("%s: engine not idle after done", name));

    // A return-only run writes and folds nothing
    if (ret_only) begin
      if (n_aw != 0 || n_fold != 0 || n_lost != 0)
        fail($sformatf("%s: %0d writes, %0d folds and %0d lost in a return-only run", name, n_aw,
                       n_fold, n_lost));
    end

    // Destination area, byte for byte
    bad_lines = 0;
    for (int j = 0; j < p_lines && !ret_only; j++) begin
      d = peek_line(base_line_addr(1 - area, j));
      t = u_mram.peek(base_tag_addr(1 - area, j));
      if (j == ecc_j) begin
        if (t != (exp_tag[j] ^ {32'hFFFF_FFFF, 96'd0}))
          fail($sformatf("%s: base line %0d (line 0x%0h) with a buffer error has tag %h", name,
                         j, line_of[j], t));
      end else if (d != exp_data[j] || t != exp_tag[j])
        fail($sformatf("%s: base line %0d (line 0x%0h) differs, bad expected %0d", name, j,
                       line_of[j], exp_bad[j]));
      if (exp_bad[j]) bad_lines = bad_lines + 1;
    end

    // Folds and lost lines, in line order
    n = 0;
    for (int j = 0; j < p_lines && !ret_only; j++) begin
      if (exp_bad[j]) begin
        if (n >= n_fold || fold_seen[n] != line_of[j])
          fail($sformatf("%s: fold %0d is not line 0x%0h", name, n, line_of[j]));
        if (n >= n_lost || lost_seen[n] != line_of[j])
          fail($sformatf("%s: lost line %0d is not 0x%0h", name, n, line_of[j]));
        n = n + 1;
      end
    end
    if (!ret_only && (n_fold != bad_lines || n_lost != bad_lines))
      fail($sformatf("%s: %0d folds and %0d lost for %0d bad lines", name, n_fold, n_lost, bad_lines));

    // Returns: every pointer of a good leaf once, none after an error
    ret_lines = 0;
    for (int k = 0; k < POOL_LINES; k++) begin
      if (exp_mram_err) begin
        if (got_ret[k] != 0) fail($sformatf("%s: pointer %0d returned after an error", name, k));
      end else begin
        if (got_ret[k] != int'(exp_ret[k]))
          fail($sformatf("%s: pointer %0d returned %0d times, expected %0d", name, k, got_ret[k],
                         exp_ret[k]));
        if (exp_ret[k]) ret_lines = ret_lines + 1;
      end
    end

    if (saw_err != exp_mram_err) fail($sformatf("%s: error status %0d, expected %0d", name, saw_err, exp_mram_err));
    if (!ret_only && saw_bad != exp_node_bad) fail($sformatf("%s: node status %0d, expected %0d", name, saw_bad, exp_node_bad));
    if (u_mram.bad_access != 0) fail($sformatf("%s: MRAM model saw a protocol error", name));
    if (ecc_armed && !ecc_done) fail($sformatf("%s: buffer error was not injected", name));
    $display("  %s: %0d lines, %0d bad, %0d returns, %0d cycles, error %0d, node bad %0d", name,
             p_lines, bad_lines, n_ret, t_done - t_start, saw_err, saw_bad);
  endtask

  task automatic scenario(input string name, input int kind, input int pct, input bit with_base,
                          input int fault);
    int area;
    int j;
    int lf;
    int status;
    logic [127:0] t;
    set_regions(kind);
    gen = int'(rnd() % 65536);
    area = int'(rnd() % 2);
    for (int k = 0; k < MAX_INT; k++) int_bad[k] = 1'b0;
    for (int k = 0; k < MAX_LEAF; k++) leaf_bad[k] = 1'b0;
    for (int k = 0; k < MAX_INT; k++) int_rerr[k] = 1'b0;
    for (int k = 0; k < MAX_LEAF; k++) leaf_rerr[k] = 1'b0;
    for (int k = 0; k < MAX_INT; k++) int_rerr_ret[k] = 1'b0;
    for (int k = 0; k < MAX_LEAF; k++) leaf_rerr_ret[k] = 1'b0;
    root_crc = ROOT_GOOD;
    if (fault == 7 || fault == 8) root_crc = ROOT_MARKED;
    if (fault == 9 || fault == 10) root_crc = ROOT_CORRUPT;
    exp_mram_err = 1'b0;
    u_mram.clear_errors();
    build_trie(pct, 10);

    // Faults in the trie
    if (fault == 2) begin
      // A leaf with a bad CRC, a level 1 node and a level 2 node of another
      // generation, and a root entry past the node count
      leaf_bad[1 + int'(rnd() % 32'(n_leaf - 1))] = 1'b1;
      if (int_ent[0][8'h01] != 0) int_bad[int_ent[0][8'h01]] = 1'b1;
      if (int_ent[0][8'h00] != 0 && int_ent[int_ent[0][8'h00]][8'h21] != 0)
        int_bad[int_ent[int_ent[0][8'h00]][8'h21]] = 1'b1;
      int_ent[0][8'h3F] = n_int + 3;
    end
    if (fault == 8) begin
      // Below the marked root, the level 2 node over pages 0x2100 and 0x2101
      // of another generation
      if (int_ent[0][8'h00] != 0 && int_ent[int_ent[0][8'h00]][8'h21] != 0)
        int_bad[int_ent[int_ent[0][8'h00]][8'h21]] = 1'b1;
      else fail("no level 2 node over page 0x2100");
    end
    write_arena();
    write_sources(area, with_base);

    // Faults in the sources
    if (fault == 1) begin
      for (int k = 0; k < 6; k++) begin
        j = int'(rnd() % 32'(p_lines));
        case (k % 3)
          0: begin
            if (in_trie[j]) u_mram.flip(POOL_BASE + ma_t'(ptr_of[j] * 64 + 16), int'(rnd() % 128));
            else u_mram.flip(base_line_addr(area, j), int'(rnd() % 128));
          end
          1: begin
            t = u_mram.peek(base_tag_addr(area, j));
            t[29:0] = t[29:0] ^ 30'h40;
            t[127:96] = make_tag(peek_line(base_line_addr(area, j)), line_t'(t[29:0]), 0) >> 96;
            u_mram.poke(base_tag_addr(area, j), t);
          end
          default: begin
            if (in_trie[j]) begin
              t = u_mram.peek(TAG_BASE + ma_t'(ptr_of[j] * 16));
              t[55:32] = t[55:32] + 24'd1;
              t[127:96] = make_tag(peek_line(POOL_BASE + ma_t'(ptr_of[j] * 64)), line_of[j],
                                   int'(t[55:32])) >> 96;
              u_mram.poke(TAG_BASE + ma_t'(ptr_of[j] * 16), t);
            end
          end
        endcase
      end
    end
    if (fault == 3) begin
      // One failed source read and one failed destination write
      for (j = 0; j < p_lines && !in_trie[j]; j++);
      if (j < p_lines) begin
        u_mram.fail_read(POOL_BASE + ma_t'(ptr_of[j] * 64));
        src_bad[j] = 1'b1;
      end
      u_mram.fail_write(base_line_addr(1 - area, p_lines / 2));
      exp_mram_err = 1'b1;
    end

    if (fault == 5) begin
      // Return pass alone, with one failed header read of the level 2 node
      // over pages 0x2100 and 0x2101 and one failed body read of the leaf of
      // page 0x12346. Each node is read once, so the error makes it fail.
      lf = int_ent[0][8'h00];
      if (lf != 0) lf = int_ent[lf][8'h21];
      if (lf == 0) fail("no level 2 node over page 0x2100");
      else begin
        int_rerr_ret[lf] = 1'b1;
        u_mram.fail_read(arena_addr() + ma_t'(SLOT_PAGES * 4096 + lf * 16));
      end
      lf = int_ent[0][8'h01];
      if (lf != 0) lf = int_ent[lf][8'h23];
      if (lf != 0) lf = int_ent[lf][8'h46];
      if (lf == 0) fail("no leaf for page 0x12346");
      else begin
        leaf_rerr_ret[lf] = 1'b1;
        u_mram.fail_read(arena_addr() + ma_t'(INT_NODES * 1024 + lf * 512));
      end
    end

    if (fault == 6) begin
      // Read errors in a full apply, none on a write. The header of the
      // level 2 node over pages 0x2100 and 0x2101 and the body of the leaf of
      // page 0x12346 fail in both walks, so their lines are bad and their
      // pointers are kept. The leaf of page 0x20FE fails in the copy walk
      // only, so its lines are bad and its pointers are returned.
      lf = int_ent[0][8'h00];
      if (lf != 0) lf = int_ent[lf][8'h21];
      if (lf == 0) fail("no level 2 node over page 0x2100");
      else begin
        int_rerr[lf] = 1'b1;
        int_rerr_ret[lf] = 1'b1;
        u_mram.fail_read_always(arena_addr() + ma_t'(SLOT_PAGES * 4096 + lf * 16));
      end
      lf = int_ent[0][8'h01];
      if (lf != 0) lf = int_ent[lf][8'h23];
      if (lf != 0) lf = int_ent[lf][8'h46];
      if (lf == 0) fail("no leaf for page 0x12346");
      else begin
        leaf_rerr[lf] = 1'b1;
        leaf_rerr_ret[lf] = 1'b1;
        u_mram.fail_read_always(arena_addr() + ma_t'(INT_NODES * 1024 + lf * 512));
      end
      lf = int_ent[0][8'h00];
      if (lf != 0) lf = int_ent[lf][8'h20];
      if (lf != 0) lf = int_ent[lf][8'hFE];
      if (lf == 0) fail("no leaf for page 0x20FE");
      else begin
        leaf_rerr[lf] = 1'b1;
        u_mram.fail_read(arena_addr() + ma_t'(INT_NODES * 1024 + lf * 512));
      end

      // One pool line body and one base tag, each on a page whose path holds
      for (j = 0; j < p_lines; j++) begin
        page_path(page_of[j/64], 1'b0, status, lf);
        if (status == 1 && in_trie[j]) break;
      end
      if (j == p_lines) fail("no pool line under a good leaf");
      else begin
        u_mram.fail_read(POOL_BASE + ma_t'(ptr_of[j] * 64));
        src_bad[j] = 1'b1;
      end
      for (j = p_lines / 2; j < p_lines; j++) begin
        page_path(page_of[j/64], 1'b0, status, lf);
        if (status != 2 && !in_trie[j]) break;
      end
      if (j == p_lines) fail("no base line on a good page");
      else begin
        u_mram.fail_read(base_tag_addr(area, j));
        src_bad[j] = 1'b1;
      end
    end

    expect_results(area, with_base);
    ecc_j       = -1;
    ecc_armed   = 1'b0;
    ecc_pending = 1'b0;
    ecc_done    = 1'b0;
    if (fault == 4) begin
      // A good line near the middle of the sweep
      for (j = p_lines / 2; j < p_lines && exp_bad[j]; j++);
      if (j == p_lines) fail("no good line for the buffer error");
      else begin
        ecc_j      = j;
        ecc_armed  = 1'b1;
        exp_bad[j] = 1'b1;
      end
    end
    run_apply(name, area, with_base, pct == 100, fault == 5 || fault == 8 || fault == 10);
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  int seed;
  bit quick;
  real per_line;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    quick = $test$plusargs("quick");
    rng_state = 32'(seed) * 32'h9E37_79B9 + 32'h7;
    u_mram.rng_state = rng_state ^ 32'hA5A5_3C3C;
    errors = 0;
    cyc = 0;
    start = 1'b0;
    return_only = 1'b0;
    entry = '0;
    base_valid = 1'b0;
    base_area = 1'b0;
    fold_ready_pct = 70;
    ret_ready_pct = 70;
    n_fold = 0;
    n_lost = 0;
    n_ret = 0;
    ecc_j = -1;
    ecc_armed = 1'b0;
    ecc_pending = 1'b0;
    ecc_done = 1'b0;
    root_crc = ROOT_GOOD;
    set_regions(0);

    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (300) @(negedge clk);

    scenario("clean", 0, 40, 1'b1, 0);
    scenario("full trie, no base", 0, 100, 1'b0, 0);
    scenario("no base, partial trie", 0, 60, 1'b0, 0);
    scenario("bad tags", 0, 50, 1'b1, 1);
    scenario("bad nodes", 0, 50, 1'b1, 2);
    scenario("error responses", 0, 50, 1'b1, 3);
    scenario("read errors", 0, 50, 1'b1, 6);
    scenario("return only, read errors", 0, 50, 1'b1, 5);
    scenario("clean after a return-only run", 0, 40, 1'b1, 0);
    scenario("buffer ECC", 0, 50, 1'b1, 4);
    scenario("marked root", 0, 50, 1'b1, 7);
    scenario("return only, marked root", 0, 50, 1'b1, 8);
    scenario("corrupted root", 0, 50, 1'b1, 9);
    scenario("return only, corrupted root", 0, 50, 1'b1, 10);

    if (!quick) begin
      // Throughput at a fixed MRAM latency of 40 with no backpressure
      u_mram.lat_min = 40;
      u_mram.lat_max = 40;
      u_mram.ready_pct = 100;
      fold_ready_pct = 100;
      ret_ready_pct = 100;
      scenario("throughput", 1, 50, 1'b1, 0);
      per_line = real'(t_done - t_start) / real'(p_lines);
      $display("  rate: copy pass %.2f cycles per line, %.2f with the return pass (%0d lines)",
               real'(t_copy - t_start) / real'(p_lines), per_line, p_lines);
      if (per_line > 8.0) fail("apply slower than a line every 8 cycles");
    end

    if (errors == 0) begin
      $display("PASS: tb_apply seed %0d", seed);
      $finish;
    end else begin
      $display("FAIL: tb_apply seed %0d, %0d errors", seed, errors);
      $fatal(1);
    end
  end

endmodule
