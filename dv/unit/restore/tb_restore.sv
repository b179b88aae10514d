// =============================================================================
// tb_restore.sv : unit testbench for the restore engine
// =============================================================================

`timescale 1ns / 1ps

module tb_restore;
  import fj_cpr_pkg::*;

  localparam int MAX_P = 2048;
  localparam int NT = 8;
  localparam int MAX_INT = 16;
  localparam int MAX_LEAF = 64;
  localparam int MAX_NODES = MAX_INT + MAX_LEAF;
  localparam int POOL_LINES = 4096;
  localparam ma_t BASE_IMAGE = 30'h0001_0000;
  localparam ma_t ARENA_BASE = 30'h0006_0000;
  localparam int ARENA_PAGES = 16;
  localparam int INT_NODES = 16;
  localparam int SLOT_PAGES = 12;
  localparam ma_t POOL_BASE = 30'h0010_0000;
  localparam ma_t TAG_BASE = 30'h0014_0000;
  localparam ma_t RING_BASE = 30'h0018_0000;
  localparam int RING_PAGES = 4;
  localparam int RUN_LIMIT = 2_000_000;

  // ---------------------------------------------------------------------------
  // Clock, reset and random numbers
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  int cyc;
  int errors;
  logic [31:0] rng_state;
  bit quick;
  bit trace;
  int run_limit;

  initial clk = 1'b0;
  always #5 clk = !clk;

  always @(posedge clk) cyc <= cyc + 1;

  function automatic logic [31:0] rnd();
    logic [31:0] x;
    x = rng_state;
    x = x ^ (x << 13);
    x = x ^ (x >> 17);
    x = x ^ (x << 5);
    rng_state = x;
    return x;
  endfunction

  function automatic int urange(int lo, int hi);
    return lo + int'(rnd() % 32'(hi - lo + 1));
  endfunction

  task automatic fail(input string msg);
    errors = errors + 1;
    $display("ERROR @%0d: %s", cyc, msg);
    if (errors > 30) begin
      $display("FAIL: too many errors");
      $fatal(1);
    end
  endtask

  // ---------------------------------------------------------------------------
  // DUT and memory models
  // ---------------------------------------------------------------------------
  cfg_t        cfg;
  logic        start;
  logic [3:0]  position;
  logic        abandon;
  logic        busy;
  logic        done;
  logic        ok;
  logic [2:0]  fail_detail;
  logic        chosen_slot;
  logic [2:0]  prefix_len;
  logic [63:0] chosen_seq;
  logic        other_valid;
  logic [2:0]  other_prefix_len;
  logic [63:0] other_seq;
  sb_t         new_sb;
  logic        new_slot;
  gen_t        point_gen;
  mptr_t [RING_PTRS-1:0] tail_words;
  logic [31:0] lines_restored;
  logic [31:0] apply_cycles;
  rs_result_t  result;

  assign ok               = result.ok;
  assign fail_detail      = result.detail;
  assign chosen_slot      = result.slot;
  assign prefix_len       = result.prefix;
  assign chosen_seq       = result.seq;
  assign other_valid      = result.other;
  assign other_prefix_len = result.other_len;
  assign other_seq        = result.other_seq;
  logic        ev_valid;
  logic        ev_ready;
  log_ent_t    ev;

  logic        m_ar_valid;
  logic        m_ar_ready;
  mem_a_t      m_ar;
  logic        m_r_valid;
  mem_r_t      m_r;
  logic        m_aw_valid;
  logic        m_aw_ready;
  mem_a_t      m_aw;
  logic        m_w_valid;
  logic        m_w_ready;
  mem_w_t      m_w;
  logic        m_b_valid;
  mem_b_t      m_b;
  logic        d_aw_valid;
  logic        d_aw_ready;
  mem_a_t      d_aw;
  logic        d_w_valid;
  logic        d_w_ready;
  mem_w_t      d_w;
  logic        d_b_valid;
  mem_b_t      d_b;
  logic        land_valid;
  line_t       land_line;
  logic [511:0] land_data;

  fj_restore u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_cfg             (cfg),
      .i_start           (start),
      .i_position        (position),
      .i_abandon         (abandon),
      .o_busy            (busy),
      .o_done            (done),
      .o_result          (result),
      .o_new_sb          (new_sb),
      .o_new_slot        (new_slot),
      .o_point_gen       (point_gen),
      .o_tail_words      (tail_words),
      .o_lines_restored  (lines_restored),
      .o_apply_cycles    (apply_cycles),
      .o_ev_valid        (ev_valid),
      .i_ev_ready        (ev_ready),
      .o_ev              (ev),
      .o_mram_ar_valid   (m_ar_valid),
      .i_mram_ar_ready   (m_ar_ready),
      .o_mram_ar         (m_ar),
      .i_mram_r_valid    (m_r_valid),
      .i_mram_r          (m_r),
      .o_mram_aw_valid   (m_aw_valid),
      .i_mram_aw_ready   (m_aw_ready),
      .o_mram_aw         (m_aw),
      .o_mram_w_valid    (m_w_valid),
      .i_mram_w_ready    (m_w_ready),
      .o_mram_w          (m_w),
      .i_mram_b_valid    (m_b_valid),
      .i_mram_b          (m_b),
      .o_dram_aw_valid   (d_aw_valid),
      .i_dram_aw_ready   (d_aw_ready),
      .o_dram_aw         (d_aw),
      .o_dram_w_valid    (d_w_valid),
      .i_dram_w_ready    (d_w_ready),
      .o_dram_w          (d_w),
      .i_dram_b_valid    (d_b_valid),
      .i_dram_b          (d_b)
  );

  tb_mram #(
      .MEM_BEATS(131072)
  ) u_mram (
      .clk     (clk),
      .rst_n   (rst_n),
      .aw_valid(m_aw_valid),
      .aw_ready(m_aw_ready),
      .aw      (m_aw),
      .w_valid (m_w_valid),
      .w_ready (m_w_ready),
      .w       (m_w),
      .b_valid (m_b_valid),
      .b       (m_b),
      .ar_valid(m_ar_valid),
      .ar_ready(m_ar_ready),
      .ar      (m_ar),
      .r_valid (m_r_valid),
      .r       (m_r)
  );

  tb_restore_dram u_dram (
      .clk       (clk),
      .rst_n     (rst_n),
      .aw_valid  (d_aw_valid),
      .aw_ready  (d_aw_ready),
      .aw        (d_aw),
      .w_valid   (d_w_valid),
      .w_ready   (d_w_ready),
      .w         (d_w),
      .b_valid   (d_b_valid),
      .b         (d_b),
      .land_valid(land_valid),
      .land_line (land_line),
      .land_data (land_data)
  );

  // Superblock slots in write order
  int aw_n;
  ma_t aw_first;

  always @(posedge clk) begin
    if (m_aw_valid && m_aw_ready) begin
      if (aw_n == 0) aw_first = m_aw.addr;
      aw_n = aw_n + 1;
    end
  end

  // State trace of the sequencer, for debugging
  int prev_state;

  always @(posedge clk) begin
    if (trace && int'(u_dut.state_r) != prev_state) $display("@%0d state %0d", cyc, u_dut.state_r);
    prev_state <= int'(u_dut.state_r);
    if (trace && cyc < 3000 && m_ar_valid && m_ar_ready)
      $display("@%0d AR 0x%0h len %0d id 0x%0h", cyc, m_ar.addr, m_ar.len, m_ar.id);
    if (trace && cyc < 3000 && m_r_valid)
      $display("@%0d R id 0x%0h last %0d sb %0d beat %0d rv %0d", cyc, m_r.id, m_r.last, u_dut.u_sb.state_r, u_dut.u_sb.beat_r, u_dut.u_sb.i_r_valid);
  end

  // Debug: unit failures during a marked case
  bit dbg;

  always @(posedge clk) begin
    if (dbg && u_dut.state_r != prev_state)
      $display("@%0d dbg state %0d vs %0d vk %0d ok %0d", cyc, u_dut.state_r, u_dut.vs_r, u_dut.vk_r,
               u_dut.run_ok_r);
    if (dbg && u_dut.u_run.u_walk.state_r == 6 && u_dut.u_run.u_walk.ex_bad)
      $display("@%0d dbg walk ex_bad lv %0d entry %0d limit %0d dbl %0d", cyc, u_dut.u_run.u_walk.lv_r,
               u_dut.u_run.u_walk.entry, u_dut.u_run.u_walk.child_limit, u_dut.u_run.u_walk.ram_double);
    if (dbg && u_dut.u_run.u_walk.ld_complete && !u_dut.u_run.u_walk.ld_ok)
      $display("@%0d dbg walk ld bad err %0d crc %0d lvl %0d pfx %0d node %0d gen %0d", cyc,
               u_dut.u_run.u_walk.ld_err_r, u_dut.u_run.u_walk.ld_crc_final == u_dut.u_run.u_walk.ld_hdr_r.crc,
               u_dut.u_run.u_walk.ld_hdr_r.level == u_dut.u_run.u_walk.ld_level_code,
               u_dut.u_run.u_walk.ld_hdr_r.prefix == u_dut.u_run.u_walk.ld_pfx_r,
               u_dut.u_run.u_walk.ld_hdr_r.node == u_dut.u_run.u_walk.ld_node_r, u_dut.u_run.u_walk.ld_hdr_r.gen);
    if (dbg && u_dut.u_run.leaf_bad) $display("@%0d dbg leaf bad", cyc);
    if (dbg && u_dut.line_bad) $display("@%0d dbg line bad 0x%0h", cyc, u_dut.line_bad_line);
  end

  // ---------------------------------------------------------------------------
  // Reference formats, from the interface specification
  // ---------------------------------------------------------------------------
  // Bytewise CRC-32C (reflected polynomial 0x82F63B78) from a 256-entry table
  logic [31:0] crc_table[256];

  initial begin
    logic [31:0] c;
    for (int i = 0; i < 256; i++) begin
      c = 32'(i);
      for (int k = 0; k < 8; k++) c = c[0] ? ((c >> 1) ^ 32'h82F6_3B78) : (c >> 1);
      crc_table[i] = c;
    end
  end

  function automatic logic [31:0] crc_beat(logic [31:0] c, logic [127:0] v);
    for (int i = 0; i < 16; i++) c = (c >> 8) ^ crc_table[c[7:0] ^ v[8*i+:8]];
    return c;
  endfunction

  // Sector CRC: the 12 entry bytes, then the position word in place of the CRC
  function automatic logic [127:0] make_sector(logic [95:0] payload, int pool, int node, int sector);
    logic [31:0] pos;
    logic [31:0] c;
    pos = {2'(pool), 24'(node), 6'(sector)};
    c = crc_beat(32'hFFFF_FFFF, {pos, payload}) ^ 32'hFFFF_FFFF;
    return {c, payload};
  endfunction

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

  function automatic logic [511:0] rnd_line();
    return {rnd_beat(), rnd_beat(), rnd_beat(), rnd_beat()};
  endfunction

  task automatic poke_line(input ma_t a, input logic [511:0] v);
    for (int k = 0; k < 4; k++) u_mram.poke(a + ma_t'(16 * k), v[128*k+:128]);
  endtask

  // ---------------------------------------------------------------------------
  // Protected lines
  // ---------------------------------------------------------------------------
  region_t [NUM_REGIONS-1:0] regs;
  int    n_pages;
  int    page_of   [MAX_P/64];
  int    p_lines;
  line_t line_of   [MAX_P];

  task automatic set_cfg(input int kind);
    cfg = '0;
    cfg.mram_base_image = BASE_IMAGE;
    cfg.mram_arena_base = ARENA_BASE;
    cfg.mram_arena_pages = 18'(ARENA_PAGES);
    cfg.mram_ring_base = RING_BASE;
    cfg.mram_ring_pages = 18'(RING_PAGES);
    cfg.mram_pool_base = POOL_BASE;
    cfg.mram_pool_lines = 24'(POOL_LINES);
    cfg.mram_tag_base = TAG_BASE;
    cfg.meta_int_nodes = 24'(INT_NODES);
    cfg.meta_slot_pages = 24'(SLOT_PAGES);
    if (kind == 0) begin
      // Regions out of address order, three root entries, an L2 boundary
      cfg.region[0].base = quick ? 24'h01_02FF : 24'h01_02FE;
      cfg.region[0].pages = quick ? 24'd2 : 24'd4;
      cfg.region[1].base = 24'h00_0010;
      cfg.region[1].pages = quick ? 24'd1 : 24'd3;
      cfg.region[3].base = 24'h53_7F00;
      cfg.region[3].pages = quick ? 24'd1 : 24'd2;
    end else if (kind == 1) begin
      cfg.region[2].base = 24'h00_4000;
      cfg.region[2].pages = 24'd32;
    end else begin
      cfg.region[0].base = 24'h02_0040;
      cfg.region[0].pages = 24'd1;
    end
    regs = cfg.region;
    n_pages = 0;
    for (int k = 0; k < NUM_REGIONS; k++) begin
      for (int p = 0; p < int'(regs[k].pages); p++) begin
        page_of[n_pages] = int'(regs[k].base) + p;
        n_pages = n_pages + 1;
      end
    end
    p_lines = n_pages * 64;
    for (int j = 0; j < p_lines; j++) line_of[j] = line_t'({24'(page_of[j/64]), 6'(j % 64)});
  endtask

  function automatic int index_of(line_t line);
    for (int i = 0; i < n_pages; i++) begin
      if (24'(page_of[i]) == line[29:6]) return i * 64 + int'(line[5:0]);
    end
    return -1;
  endfunction

  function automatic ma_t base_line_addr(int area, int j);
    return BASE_IMAGE + ma_t'((area * p_lines + j) * 64);
  endfunction

  function automatic ma_t base_tag_addr(int area, int j);
    return TAG_BASE + ma_t'((POOL_LINES + area * p_lines + j) * 16);
  endfunction

  // ---------------------------------------------------------------------------
  // Tries: lines, pool lines and arena images
  // ---------------------------------------------------------------------------
  bit           t_in      [NT][MAX_P];
  int           t_ptr     [NT][MAX_P];
  logic [511:0] t_data    [NT][MAX_P];
  int           t_gen     [NT];
  int           t_first   [NT];
  bit           t_full    [NT];
  int           t_ints    [NT];
  int           t_leaves  [NT];
  int           t_nodes   [NT];
  ma_t          nd_body   [NT][MAX_NODES];
  ma_t          nd_hdr    [NT][MAX_NODES];
  int           nd_beats  [NT][MAX_NODES];
  bit           nd_leaf   [NT][MAX_NODES];
  bit           ptr_used  [POOL_LINES];
  logic [511:0] base_data [2][MAX_P];
  bit           base_good [2];
  bit           t_good    [NT];

  int           int_ent   [MAX_INT][256];
  int           int_lvl   [MAX_INT];
  int           int_pfx   [MAX_INT];
  int           leaf_page [MAX_LEAF];
  int           n_int;
  int           n_leaf;

  function automatic ma_t arena_addr(int t);
    return ARENA_BASE + ma_t'(t * ARENA_PAGES * 4096);
  endfunction

  function automatic int new_ptr();
    int p;
    do p = 1 + int'(rnd() % (POOL_LINES - 1)); while (ptr_used[p]);
    ptr_used[p] = 1'b1;
    return p;
  endfunction

  // Lines of trie t: each protected line with probability pct, or all
  task automatic pick_lines(input int t, input int pct);
    bit all;
    all = 1'b1;
    for (int j = 0; j < p_lines; j++) begin
      t_in[t][j] = (pct >= 100) || (int'(rnd() % 100) < pct);
      if (!t_in[t][j]) all = 1'b0;
      if (t_in[t][j]) begin
        t_ptr[t][j]  = new_ptr();
        t_data[t][j] = rnd_line();
      end
    end
    t_full[t] = all;
    t_good[t] = 1'b1;
  endtask

  // Node numbers are taken parent first in a random page order, so they are
  // not in address order
  task automatic write_trie(input int t);
    int order [MAX_P/64];
    int tmp;
    int k;
    int pg;
    int n1;
    int n2;
    int lf;
    bit any;
    logic [127:0] beat;
    logic [127:0] hdr;
    logic [31:0] c;
    logic [47:0] ent_e;
    logic [47:0] ent_o;
    ma_t a;

    for (int i = 0; i < n_pages; i++) order[i] = i;
    for (int i = n_pages - 1; i > 0; i--) begin
      k = int'(rnd() % 32'(i + 1));
      tmp = order[i];
      order[i] = order[k];
      order[k] = tmp;
    end

    n_int = 1;
    n_leaf = 1;
    for (int m = 0; m < MAX_INT; m++) for (int e = 0; e < 256; e++) int_ent[m][e] = 0;
    int_lvl[0] = 3;
    int_pfx[0] = 0;
    for (int i = 0; i < n_pages; i++) begin
      pg = page_of[order[i]];
      any = 1'b0;
      for (int s = 0; s < 64; s++) any = any | t_in[t][order[i]*64+s];
      if (any) begin
        if (int_ent[0][(pg>>16)&255] == 0) begin
          int_ent[0][(pg>>16)&255] = n_int;
          int_lvl[n_int] = 2;
          int_pfx[n_int] = pg & 24'hFF_0000;
          n_int = n_int + 1;
        end
        n1 = int_ent[0][(pg>>16)&255];
        if (int_ent[n1][(pg>>8)&255] == 0) begin
          int_ent[n1][(pg>>8)&255] = n_int;
          int_lvl[n_int] = 1;
          int_pfx[n_int] = pg & 24'hFF_FF00;
          n_int = n_int + 1;
        end
        n2 = int_ent[n1][(pg>>8)&255];
        lf = n_leaf;
        n_leaf = n_leaf + 1;
        int_ent[n2][pg&255] = lf;
        leaf_page[lf] = order[i];
      end
    end
    t_ints[t] = n_int;
    t_leaves[t] = n_leaf;
    t_nodes[t] = 0;

    // Interior nodes and headers
    for (int n = 0; n < n_int; n++) begin
      a = arena_addr(t) + ma_t'(n * 1024);
      c = 32'hFFFF_FFFF;
      for (int s = 0; s < 64; s++) begin
        beat = make_sector({24'(int_ent[n][4*s+3]), 24'(int_ent[n][4*s+2]),
                            24'(int_ent[n][4*s+1]), 24'(int_ent[n][4*s])}, 1, n, s);
        u_mram.poke(a + ma_t'(16 * s), beat);
        c = crc_beat(c, beat);
      end
      hdr = '0;
      hdr[1:0] = 2'(int_lvl[n]);
      hdr[31:8] = 24'(int_pfx[n]);
      hdr[55:32] = 24'(n);
      hdr[79:64] = 16'(t_gen[t]);
      hdr[127:96] = crc_beat(c, hdr) ^ 32'hFFFF_FFFF;
      nd_body[t][t_nodes[t]] = a;
      nd_hdr[t][t_nodes[t]] = arena_addr(t) + ma_t'(SLOT_PAGES * 4096 + n * 16);
      nd_beats[t][t_nodes[t]] = 64;
      nd_leaf[t][t_nodes[t]] = 1'b0;
      u_mram.poke(nd_hdr[t][t_nodes[t]], hdr);
      t_nodes[t] = t_nodes[t] + 1;
    end

    // Leaves, with random stamps and fold bits on valid entries
    for (int n = 1; n < n_leaf; n++) begin
      a = arena_addr(t) + ma_t'(INT_NODES * 1024 + n * 512);
      c = 32'hFFFF_FFFF;
      for (int s = 0; s < 32; s++) begin
        ent_e = '0;
        ent_o = '0;
        if (t_in[t][leaf_page[n]*64+2*s]) begin
          ent_e[0] = 1'b1;
          ent_e[1] = rnd() % 2;
          ent_e[8:2] = 7'(rnd());
          ent_e[32:9] = 24'(t_ptr[t][leaf_page[n]*64+2*s]);
        end
        if (t_in[t][leaf_page[n]*64+2*s+1]) begin
          ent_o[0] = 1'b1;
          ent_o[1] = rnd() % 2;
          ent_o[8:2] = 7'(rnd());
          ent_o[32:9] = 24'(t_ptr[t][leaf_page[n]*64+2*s+1]);
        end
        beat = make_sector({ent_o, ent_e}, 0, n, s);
        u_mram.poke(a + ma_t'(16 * s), beat);
        c = crc_beat(c, beat);
      end
      hdr = '0;
      hdr[1:0] = 2'd0;
      hdr[31:8] = 24'(page_of[leaf_page[n]]);
      hdr[55:32] = 24'(n);
      hdr[79:64] = 16'(t_gen[t]);
      hdr[127:96] = crc_beat(c, hdr) ^ 32'hFFFF_FFFF;
      nd_body[t][t_nodes[t]] = a;
      nd_hdr[t][t_nodes[t]] = arena_addr(t) + ma_t'(SLOT_PAGES * 4096 + (INT_NODES + n) * 16);
      nd_beats[t][t_nodes[t]] = 32;
      nd_leaf[t][t_nodes[t]] = 1'b1;
      u_mram.poke(nd_hdr[t][t_nodes[t]], hdr);
      t_nodes[t] = t_nodes[t] + 1;
    end

    // Pool lines and tags
    for (int j = 0; j < p_lines; j++) begin
      if (t_in[t][j]) begin
        poke_line(POOL_BASE + ma_t'(t_ptr[t][j] * 64), t_data[t][j]);
        u_mram.poke(TAG_BASE + ma_t'(t_ptr[t][j] * 16), make_tag(t_data[t][j], line_of[j], t_ptr[t][j]));
      end
    end
  endtask

  task automatic write_base(input int area);
    for (int j = 0; j < p_lines; j++) begin
      base_data[area][j] = rnd_line();
      poke_line(base_line_addr(area, j), base_data[area][j]);
      u_mram.poke(base_tag_addr(area, j), make_tag(base_data[area][j], line_of[j], 0));
    end
    base_good[area] = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Superblocks
  // ---------------------------------------------------------------------------
  bit          sb_on       [2];
  bit          sb_good     [2];
  bit          sb_regions  [2];
  logic [63:0] sb_seq      [2];
  int          sb_len      [2];
  int          sb_tr       [2][6];
  int          sb_lvl      [2][6];
  int          sb_secs     [2];
  int          sb_mins     [2];
  bit          sb_rsvd     [2];
  bit          sb_base     [2];
  int          sb_area     [2];
  int          sb_bgen     [2];
  bit          sb_mark     [2];
  int          sb_mark_idx [2];
  logic [95:0] sb_free     [2];
  logic [127:0] sb_img     [2][16];

  function automatic logic [127:0] chain_beat(int t, int level);
    logic [127:0] e;
    e = '0;
    e[0] = 1'b1;
    e[2:1] = 2'(level);
    e[3] = t_full[t];
    e[6:4] = 3'(t);
    e[31:16] = 16'(t_first[t]);
    e[47:32] = 16'(t_gen[t]);
    e[71:48] = 24'(t_ints[t]);
    e[95:72] = 24'(t_leaves[t]);
    return e;
  endfunction

  function automatic logic [31:0] sb_crc(int s);
    logic [31:0] c;
    c = 32'hFFFF_FFFF;
    for (int b = 0; b < 16; b++) c = crc_beat(c, (b == 15) ? {32'd0, sb_img[s][b][95:0]} : sb_img[s][b]);
    return c ^ 32'hFFFF_FFFF;
  endfunction

  function automatic logic [31:0] rnd_fpos();
    logic [31:0] p;
    p = '0;
    p[3:0] = 4'(rnd() % 15);
    p[30:4] = 27'(rnd() % (RING_PAGES * 64));
    p[31] = rnd() % 2;
    return p;
  endfunction

  task automatic build_sb(input int s);
    for (int b = 0; b < 16; b++) sb_img[s][b] = '0;
    sb_img[s][0][63:0] = sb_seq[s];
    sb_img[s][0][95:64] = 32'h464A_5342;
    sb_img[s][0][103:96] = 8'h01;
    sb_img[s][1][95:0] = sb_free[s];
    for (int r = 0; r < 4; r++) begin
      sb_img[s][2+r/2][48*(r%2)+:48] = {regs[r].base, regs[r].pages};
    end
    if (!sb_regions[s]) sb_img[s][2][23:0] = sb_img[s][2][23:0] + 24'd1;
    sb_img[s][4][0] = sb_base[s];
    sb_img[s][4][1] = 1'(sb_area[s]);
    sb_img[s][4][2] = sb_mark[s];
    sb_img[s][4][5:3] = 3'(sb_mark_idx[s]);
    sb_img[s][4][8:6] = 3'(sb_len[s]);
    sb_img[s][4][31:16] = 16'(sb_bgen[s]);
    sb_img[s][4][39:32] = 8'(sb_secs[s]);
    sb_img[s][4][47:40] = 8'(sb_mins[s]);
    sb_img[s][4][48] = sb_rsvd[s];
    for (int k = 0; k < sb_len[s]; k++) sb_img[s][5+k] = chain_beat(sb_tr[s][k], sb_lvl[s][k]);
    sb_img[s][15][127:96] = sb_crc(s);
  endtask

  task automatic write_sb(input int s);
    ma_t a;
    a = (s == 0) ? SB_ADDR0 : SB_ADDR1;
    for (int b = 0; b < 16; b++) u_mram.poke(a + ma_t'(16 * b), sb_on[s] ? sb_img[s][b] : '0);
  endtask

  // Tail ring line: pointers and unused places. Two lines in three are bad:
  // a flipped pointer bit that only the CRC shows, a pointer past the pool,
  // a nonzero top byte or a flipped CRC bit
  logic [31:0] ring_word[16];

  function automatic logic [31:0] ring_crc();
    logic [31:0] c;
    c = 32'hFFFF_FFFF;
    for (int b = 0; b < 4; b++)
      c = crc_beat(c, {(b == 3) ? 32'd0 : ring_word[4*b+3], ring_word[4*b+2], ring_word[4*b+1],
                       ring_word[4*b]});
    return c ^ 32'hFFFF_FFFF;
  endfunction

  function automatic ma_t ring_addr(int s);
    return RING_BASE + ma_t'(64 * int'(sb_free[s][62:36]));
  endfunction

  task automatic write_ring(input int s);
    int kind;
    int w;
    for (int k = 0; k < 16; k++) ring_word[k] = '0;
    for (int k = 0; k < RING_PTRS; k++) if (rnd() % 4 != 0) ring_word[k] = 1 + rnd() % (POOL_LINES - 1);
    kind = int'(rnd() % 6);
    w = int'(sb_free[s][35:32]) > 0 ? int'(rnd() % sb_free[s][35:32]) : 0;
    if (kind == 1) ring_word[w] = POOL_LINES + rnd() % 16;
    if (kind == 2) ring_word[w][31:24] = 8'(1 + rnd() % 255);
    ring_word[15] = ring_crc();
    if (kind == 0) ring_word[w] = ring_word[w] ^ (32'd1 << (rnd() % 12));
    if (kind == 3) ring_word[15] = ring_word[15] ^ (32'd1 << (rnd() % 32));
    for (int b = 0; b < 4; b++)
      u_mram.poke(ring_addr(s) + ma_t'(16 * b),
                  {ring_word[4*b+3], ring_word[4*b+2], ring_word[4*b+1], ring_word[4*b]});
  endtask

  // Places before the tail of a ring line that passes its checks, read back
  // from the memory model
  logic [23:0] ring_want[RING_PTRS];

  task automatic ring_expect(input int s);
    logic [127:0] beat;
    bit good;
    for (int b = 0; b < 4; b++) begin
      beat = u_mram.peek(ring_addr(s) + ma_t'(16 * b));
      for (int k = 0; k < 4; k++) ring_word[4*b+k] = beat[32*k+:32];
    end
    good = ring_crc() == ring_word[15];
    for (int k = 0; k < RING_PTRS; k++)
      if (ring_word[k][31:24] != '0 || ring_word[k] >= POOL_LINES) good = 1'b0;
    for (int k = 0; k < RING_PTRS; k++)
      ring_want[k] = (good && k < int'(sb_free[s][35:32])) ? ring_word[k][23:0] : 24'd0;
  endtask

  // Levels oldest first hour, minute, second, at most two hours and two
  // minutes, and a count set exactly when its level has a current entry
  function automatic int level_count(int s, int level, int len);
    int n;
    n = 0;
    for (int k = 0; k < len; k++) if (sb_lvl[s][k] == level) n = n + 1;
    return n;
  endfunction

  function automatic bit levels_ok(int s);
    int nh;
    int nm;
    nh = level_count(s, 2, sb_len[s]);
    nm = level_count(s, 1, sb_len[s]);
    if (sb_rsvd[s]) return 1'b0;
    for (int k = 0; k < sb_len[s]; k++) if (sb_lvl[s][k] > 2) return 1'b0;
    for (int k = 1; k < sb_len[s]; k++) if (sb_lvl[s][k] > sb_lvl[s][k-1]) return 1'b0;
    if (nh > 2 || nm > 2) return 1'b0;
    if (sb_secs[s] != 0 && nm == 0) return 1'b0;
    if (sb_secs[s] == 0 && nm == 2) return 1'b0;
    if (sb_mins[s] != 0 && nh == 0) return 1'b0;
    if (sb_mins[s] == 0 && nh == 2) return 1'b0;
    return 1'b1;
  endfunction

  // A count survives a prefix that keeps the newest entry of its level
  function automatic int kept_secs(int s, int len);
    return (len >= level_count(s, 2, sb_len[s]) + level_count(s, 1, sb_len[s])) ? sb_secs[s] : 0;
  endfunction

  function automatic int kept_mins(int s, int len);
    return (len >= level_count(s, 2, sb_len[s])) ? sb_mins[s] : 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Reference choice (10.11, 10.12)
  // ---------------------------------------------------------------------------
  bit          x_ok;
  int          x_detail;
  int          x_slot;
  int          x_len;
  bit          x_other;
  int          x_other_len;
  bit          x_has    [2];
  int          x_sel    [2];
  int          x_egen   [2];
  int          x_vlen   [2];

  // The apply index lies inside the chain when the mark is set, else zero
  function automatic bit mark_ok(int s);
    return sb_mark[s] ? (sb_mark_idx[s] < sb_len[s]) : (sb_mark_idx[s] == 0);
  endfunction

  task automatic ref_choose(input int p);
    int v;
    int min_len;
    for (int s = 0; s < 2; s++) begin
      x_has[s] = 1'b0;
      x_sel[s] = 0;
      x_egen[s] = 0;
      if (sb_on[s] && sb_good[s] && levels_ok(s) && sb_regions[s] &&
          mark_ok(s) &&
          (!sb_base[s] || base_good[sb_area[s]])) begin
        v = 0;
        while (v < sb_len[s] && t_good[sb_tr[s][v]]) v = v + 1;
        x_vlen[s] = v;
        min_len = sb_base[s] ? 0 : 99;
        for (int k = v - 1; k >= 0; k--) if (!sb_base[s] && t_full[sb_tr[s][k]]) min_len = k + 1;
        if (v - p >= min_len && v >= p) begin
          x_has[s] = 1'b1;
          x_sel[s] = v - p;
          x_egen[s] = (v - p == 0) ? sb_bgen[s] : t_gen[sb_tr[s][v-p-1]];
        end
      end
    end
    x_ok = x_has[0] || x_has[1];
    x_detail = x_ok ? 0 : 1;
    if (x_has[0] && x_has[1])
      x_slot = (x_egen[1] > x_egen[0] || (x_egen[1] == x_egen[0] && sb_seq[1] > sb_seq[0])) ? 1 : 0;
    else x_slot = x_has[1] ? 1 : 0;
    x_len = x_sel[x_slot];
    x_other = x_has[1-x_slot] && x_ok;
    x_other_len = x_sel[1-x_slot];
  endtask

  // ---------------------------------------------------------------------------
  // DRAM image and events as observed
  // ---------------------------------------------------------------------------
  bit           d_written [MAX_P];
  logic [511:0] d_val     [MAX_P];
  int           d_stray;
  int           d_count;
  event_e       ev_code   [8];
  logic [15:0]  ev_detail [8];
  pa_t          ev_addr   [8];
  int           n_ev;
  int           ev_ready_pct;

  always @(posedge clk) begin
    int j;
    if (land_valid) begin
      j = index_of(land_line);
      d_count = d_count + 1;
      if (j < 0) begin
        d_stray = d_stray + 1;
        $display("ERROR: DRAM write outside the protected regions, line 0x%0h", land_line);
      end else begin
        d_written[j] = 1'b1;
        d_val[j] = land_data;
      end
    end
    if (ev_valid && ev_ready) begin
      if (n_ev < 8) begin
        ev_code[n_ev] = ev.code;
        ev_detail[n_ev] = ev.detail;
        ev_addr[n_ev] = ev.addr;
      end
      n_ev = n_ev + 1;
    end
    ev_ready <= (rnd() % 100) < 32'(ev_ready_pct);
  end

  task automatic clear_dram();
    for (int j = 0; j < MAX_P; j++) d_written[j] = 1'b0;
    d_stray = 0;
    d_count = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Restore run and checks
  // ---------------------------------------------------------------------------
  int run_cycles;

  task automatic run_restore(input int p);
    int t0;
    n_ev = 0;
    aw_n = 0;
    if (trace) $display("run @%0d, position %0d", cyc, p);
    @(negedge clk);
    position = 4'(p);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    t0 = cyc;
    while (!done && (cyc - t0) < run_limit) @(negedge clk);
    if (!done) begin
      $display("FAIL: restore did not finish within %0d cycles", run_limit);
      $fatal(1);
    end
    run_cycles = cyc - t0;
    while (busy && (cyc - t0) < RUN_LIMIT) @(negedge clk);
    repeat (4) @(negedge clk);
  endtask

  task automatic check_sb_slot(input int s, input logic [63:0] seq, input int from, input int len);
    ma_t a;
    logic [127:0] b;
    logic [127:0] e;
    logic [31:0] c;
    a = (s == 0) ? SB_ADDR0 : SB_ADDR1;
    c = 32'hFFFF_FFFF;
    for (int k = 0; k < 16; k++) begin
      b = u_mram.peek(a + ma_t'(16 * k));
      c = crc_beat(c, (k == 15) ? {32'd0, b[95:0]} : b);
      e = '0;
      case (k)
        0: e = {24'd0, 8'h01, 32'h464A_5342, seq};
        1: e = {32'd0, sb_free[from]};
        2, 3: e = sb_img[from][k];
        4: begin
          e[0] = sb_base[from];
          e[1] = 1'(sb_area[from]);
          e[2] = sb_mark[from] && (sb_mark_idx[from] < len);
          e[5:3] = e[2] ? 3'(sb_mark_idx[from]) : 3'd0;
          e[8:6] = 3'(len);
          e[31:16] = 16'(sb_bgen[from]);
          e[39:32] = 8'(kept_secs(from, len));
          e[47:40] = 8'(kept_mins(from, len));
        end
        default: if (k >= 5 && k < 5 + len) e = sb_img[from][k];
      endcase
      if (k == 15) begin
        if (b[95:0] != '0) fail($sformatf("superblock slot %0d beat 15 reserved bits", s));
      end else if (b != e) begin
        fail($sformatf("superblock slot %0d beat %0d: 0x%032h, expected 0x%032h", s, k, b, e));
      end
      // Entries beyond the prefix are handed over above the chain length
      e = (k >= 5 + len && k < 5 + sb_len[from]) ? sb_img[from][k] : b;
      if (new_slot == 1'(s) && new_sb[128*k+:128] != e)
        fail($sformatf("o_new_sb beat %0d differs from slot %0d", k, s));
    end
    if ((c ^ 32'hFFFF_FFFF) != b[127:96]) fail($sformatf("superblock slot %0d CRC", s));
  endtask

  task automatic check_result(input string name, input int p);
    logic [63:0] s_next;
    int n_exp;
    int wr;
    logic [511:0] v;
    bit w;
    ref_choose(p);

    if (u_mram.bad_access != 0 || u_dram.bad_access != 0) fail($sformatf("%s: memory model protocol error", name));
    if (ok != x_ok) fail($sformatf("%s: ok %0d, expected %0d", name, ok, x_ok));
    if (!result.ended || result.position != 4'(p)) fail($sformatf("%s: result not ended or position", name));
    if (x_ok && (result.chain_len != 3'(sb_len[x_slot]) || result.valid_len != 3'(x_vlen[x_slot])))
      fail($sformatf("%s: chain %0d valid %0d, expected %0d and %0d", name, result.chain_len,
                     result.valid_len, sb_len[x_slot], x_vlen[x_slot]));
    if (!x_ok && fail_detail != 3'(x_detail))
      fail($sformatf("%s: detail %0d, expected %0d", name, fail_detail, x_detail));
    if (x_ok) begin
      if (chosen_slot != 1'(x_slot) || prefix_len != 3'(x_len) || chosen_seq != sb_seq[x_slot])
        fail($sformatf("%s: chose slot %0d prefix %0d seq %0d, expected slot %0d prefix %0d seq %0d",
                       name, chosen_slot, prefix_len, chosen_seq, x_slot, x_len, sb_seq[x_slot]));
      if (other_valid != x_other) fail($sformatf("%s: other_valid %0d, expected %0d", name, other_valid, x_other));
      if (x_other && (other_prefix_len != 3'(x_other_len) || other_seq != sb_seq[1-x_slot]))
        fail($sformatf("%s: other prefix %0d seq %0d", name, other_prefix_len, other_seq));
    end

    // Events
    n_exp = (x_other ? 1 : 0) + 1;
    if (n_ev != n_exp) fail($sformatf("%s: %0d events, expected %0d", name, n_ev, n_exp));
    else begin
      if (x_other) begin
        if (ev_code[0] != EV_RESTORE_OTHER || ev_detail[0] != 16'(x_other_len) ||
            ev_addr[0] != sb_seq[1-x_slot][35:0])
          fail($sformatf("%s: RESTORE_OTHER event fields", name));
      end
      if (x_ok) begin
        if (ev_code[n_exp-1] != EV_RESTORE_DONE || ev_detail[n_exp-1] != 16'(x_len) ||
            ev_addr[n_exp-1] != sb_seq[x_slot][35:0])
          fail($sformatf("%s: RESTORE_DONE event fields", name));
      end else if (ev_code[n_exp-1] != EV_RESTORE_FAILED ||
                   ev_detail[n_exp-1] != 16'(x_detail) || ev_addr[n_exp-1] != '0) begin
        fail($sformatf("%s: RESTORE_FAILED event fields", name));
      end
    end

    // DRAM against the recovery point
    wr = 0;
    for (int j = 0; j < p_lines; j++) begin
      w = 1'b0;
      v = '0;
      if (x_ok && sb_base[x_slot]) begin
        w = 1'b1;
        v = base_data[sb_area[x_slot]][j];
      end
      if (x_ok) begin
        for (int k = 0; k < x_len; k++) begin
          if (t_in[sb_tr[x_slot][k]][j]) begin
            w = 1'b1;
            v = t_data[sb_tr[x_slot][k]][j];
          end
        end
      end
      if (w != d_written[j]) begin
        fail($sformatf("%s: line %0d (0x%0h) written %0d, expected %0d", name, j, line_of[j], d_written[j], w));
      end else if (w && d_val[j] != v) begin
        fail($sformatf("%s: line %0d (0x%0h) holds the wrong data", name, j, line_of[j]));
      end
      if (w) wr = wr + 1;
    end
    if (d_stray != 0) fail($sformatf("%s: %0d stray DRAM writes", name, d_stray));
    if (x_ok && lines_restored != 32'(d_count))
      fail($sformatf("%s: lines_restored %0d, DRAM saw %0d", name, lines_restored, d_count));

    // Superblocks
    if (x_ok) begin
      s_next = 0;
      for (int s = 0; s < 2; s++)
        if (sb_on[s] && sb_good[s] && levels_ok(s) && mark_ok(s) && sb_seq[s] > s_next) s_next = sb_seq[s];
      check_sb_slot(1 - x_slot, s_next + 1, x_slot, x_len);
      check_sb_slot(x_slot, s_next + 2, x_slot, x_len);
      if (u_mram.wr_bursts != 2) fail($sformatf("%s: %0d MRAM writes, expected 2", name, u_mram.wr_bursts));
      if (aw_n != 2 || aw_first != ((x_slot == 0) ? SB_ADDR1 : SB_ADDR0))
        fail($sformatf("%s: %0d superblock writes, first at 0x%0h, chosen slot %0d", name, aw_n, aw_first, x_slot));
      if (new_slot != 1'(x_slot)) fail($sformatf("%s: last slot written %0d, chosen %0d", name, new_slot, x_slot));
      if (point_gen != 16'(x_egen[x_slot]))
        fail($sformatf("%s: point generation %0d, expected %0d", name, point_gen, x_egen[x_slot]));
      ring_expect(x_slot);
      for (int k = 0; k < RING_PTRS; k++)
        if (tail_words[k] != ring_want[k])
          fail($sformatf("%s: tail ring word %0d 0x%06h, expected 0x%06h", name, k, tail_words[k], ring_want[k]));
    end else if (u_mram.wr_bursts != 0) begin
      fail($sformatf("%s: MRAM written although the restore failed", name));
    end
    $display("%s: ok %0d slot %0d prefix %0d other %0d, %0d lines, %0d cycles", name, ok, chosen_slot,
             prefix_len, other_valid, lines_restored, run_cycles);
  endtask

  // ---------------------------------------------------------------------------
  // Scenario
  // ---------------------------------------------------------------------------
  int n_tries;

  // Two superblocks: slot a (newer) holds tries 0..la-1, slot b the first lb
  task automatic build_world(input int kind, input bit base_v, input int area, input int nt, input int la,
                             input int lb, input int pct);
    set_cfg(kind);
    u_mram.wr_bursts = 0;
    for (int k = 0; k < POOL_LINES; k++) ptr_used[k] = 1'b0;
    n_tries = nt;
    base_good[0] = 1'b0;
    base_good[1] = 1'b0;
    if (base_v) write_base(area);
    for (int t = 0; t < nt; t++) begin
      t_gen[t] = 100 + 3 * t + urange(0, 2);
      t_first[t] = t_gen[t];
      // Without a base image the first trie is a full capture
      pick_lines(t, (!base_v && t == 0) ? 100 : pct);
      write_trie(t);
    end
    for (int s = 0; s < 2; s++) begin
      sb_on[s] = 1'b1;
      sb_good[s] = 1'b1;
      sb_regions[s] = 1'b1;
      sb_len[s] = (s == 0) ? la : lb;
      for (int k = 0; k < 6; k++) sb_tr[s][k] = k;
      for (int k = 0; k < 6; k++) sb_lvl[s][k] = 0;
      sb_secs[s] = 0;
      sb_mins[s] = 0;
      sb_rsvd[s] = 1'b0;
      sb_base[s] = base_v;
      sb_area[s] = area;
      sb_bgen[s] = 90;
      sb_mark[s] = 1'b0;
      sb_mark_idx[s] = 0;
      sb_free[s] = {rnd_fpos(), rnd_fpos(), rnd_fpos()};
    end
    sb_seq[0] = 64'h0000_0001_0000_0020 + 64'(rnd() % 1000);
    sb_seq[1] = sb_seq[0] - 1;
    build_sb(0);
    build_sb(1);
    write_sb(0);
    write_sb(1);
    write_ring(0);
    write_ring(1);
    clear_dram();
  endtask

  // ---------------------------------------------------------------------------
  // Corruption
  // ---------------------------------------------------------------------------
  task automatic flip_sb(input int s, input int bit_index);
    u_mram.flip(((s == 0) ? SB_ADDR0 : SB_ADDR1) + ma_t'(16 * (bit_index / 128)), bit_index % 128);
  endtask

  // Node n of trie t: bits 0.. of the body, then the 128 header bits
  task automatic flip_node(input int t, input int n, input int bit_index);
    int body_bits;
    body_bits = nd_beats[t][n] * 128;
    if (bit_index < body_bits) u_mram.flip(nd_body[t][n] + ma_t'(16 * (bit_index / 128)), bit_index % 128);
    else u_mram.flip(nd_hdr[t][n], bit_index - body_bits);
  endtask

  function automatic int some_line(int t);
    int j;
    do j = int'(rnd() % 32'(p_lines)); while (!t_in[t][j]);
    return j;
  endfunction

  task automatic corrupt(input int what, input int t);
    int j;
    int n;
    case (what)
      0: begin
        // A node header
        n = int'(rnd() % 32'(t_nodes[t]));
        flip_node(t, n, nd_beats[t][n] * 128 + int'(rnd() % 128));
        t_good[t] = 1'b0;
      end
      1: begin
        // A node byte
        n = int'(rnd() % 32'(t_nodes[t]));
        flip_node(t, n, int'(rnd() % 32'(nd_beats[t][n] * 128)));
        t_good[t] = 1'b0;
      end
      2: begin
        // A pool line byte
        j = some_line(t);
        u_mram.flip(POOL_BASE + ma_t'(t_ptr[t][j] * 64 + 16 * (rnd() % 4)), int'(rnd() % 128));
        t_good[t] = 1'b0;
      end
      3: begin
        // A tag
        j = some_line(t);
        u_mram.flip(TAG_BASE + ma_t'(t_ptr[t][j] * 16), int'(rnd() % 128));
        t_good[t] = 1'b0;
      end
      default: begin
        // A base line or its tag, in area t
        j = int'(rnd() % 32'(p_lines));
        if (rnd() % 2) u_mram.flip(base_line_addr(t, j) + ma_t'(16 * (rnd() % 4)), int'(rnd() % 128));
        else u_mram.flip(base_tag_addr(t, j), int'(rnd() % 128));
        base_good[t] = 1'b0;
      end
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Detection sweeps
  // ---------------------------------------------------------------------------
  // One superblock, no base, one full trie: any undetected error restores
  int sw_inj;
  int sw_det;

  task automatic sweep_setup();
    build_world(2, 1'b0, 0, 1, 1, 0, 100);
    sb_on[1] = 1'b0;
    write_sb(1);
  endtask

  task automatic sweep_run(input string what);
    u_mram.wr_bursts = 0;
    clear_dram();
    run_restore(0);
    sw_inj = sw_inj + 1;
    if (!ok && fail_detail == 3'd1 && d_count == 0 && u_mram.wr_bursts == 0) sw_det = sw_det + 1;
    else begin
      $display("ERROR: %s error not detected (ok %0d detail %0d)", what, ok, fail_detail);
      errors = errors + 1;
      write_sb(0);
      write_sb(1);
    end
  endtask

  task automatic sweep_sb(input bit full);
    int len;
    int pos;
    sweep_setup();
    sw_inj = 0;
    sw_det = 0;
    if (full) begin
      for (int b = 0; b < 2048; b++) begin
        flip_sb(0, b);
        sweep_run("superblock single-bit");
        flip_sb(0, b);
      end
      $display("sweep: superblock single-bit errors detected %0d / %0d", sw_det, sw_inj);
    end
    sw_inj = 0;
    sw_det = 0;
    for (len = 2; len <= 32; len++) begin
      for (int r = 0; r < (full ? 8 : 1); r++) begin
        pos = int'(rnd() % 32'(2048 - len + 1));
        for (int b = 0; b < len; b++) if (b == 0 || b == len - 1 || rnd() % 2) flip_sb(0, pos + b);
        sweep_run("superblock burst");
        write_sb(0);
      end
    end
    $display("sweep: superblock bursts of 2 to 32 bits detected %0d / %0d", sw_det, sw_inj);
  endtask

  int bpos[32];
  int nb;

  // Node n of the trie, or its last leaf for n < 0
  task automatic sweep_node(input bit full, input int node);
    int bits;
    int len;
    int pos;
    int step;
    int n;
    string name;
    sweep_setup();
    n = (node < 0) ? t_nodes[0] - 1 : node;
    name = nd_leaf[0][n] ? "leaf" : "interior node";
    bits = nd_beats[0][n] * 128 + 128;
    step = full ? 1 : 61;
    sw_inj = 0;
    sw_det = 0;
    for (int b = 0; b < bits; b += step) begin
      flip_node(0, n, b);
      sweep_run({name, " single-bit"});
      flip_node(0, n, b);
    end
    $display("sweep: %s %0d and header single-bit errors detected %0d / %0d", name, n, sw_det, sw_inj);
    sw_inj = 0;
    sw_det = 0;
    for (len = 2; len <= 32; len++) begin
      for (int r = 0; r < (full ? 8 : 1); r++) begin
        pos = int'(rnd() % 32'(bits - len + 1));
        nb = 0;
        for (int b = 0; b < len; b++) begin
          if (b == 0 || b == len - 1 || rnd() % 2) begin
            bpos[nb] = pos + b;
            nb = nb + 1;
          end
        end
        for (int b = 0; b < nb; b++) flip_node(0, n, bpos[b]);
        sweep_run({name, " burst"});
        for (int b = 0; b < nb; b++) flip_node(0, n, bpos[b]);
      end
    end
    $display("sweep: %s %0d and header bursts of 2 to 32 bits detected %0d / %0d", name, n, sw_det, sw_inj);
  endtask

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------
  task automatic case_basic(input string name, input bit base_v, input int nt, input int p);
    build_world(0, base_v, urange(0, 1), nt, nt, (nt > 0) ? nt - 1 : 0, urange(10, 50));
    run_restore(p);
    check_result(name, p);
  endtask

  task automatic case_corrupt(input string name, input int what, input int t, input int p);
    build_world(0, 1'b1, urange(0, 1), 4, 4, 3, urange(10, 40));
    if (what == 4) corrupt(what, sb_area[0]);
    else corrupt(what, t);
    run_restore(p);
    check_result(name, p);
  endtask

  // Trie t as the merge of an older trie a into a newer trie b: the union
  // of their lines, b's copy where both hold one, b's generation on every
  // node header
  task automatic merge_trie(input int t, input int a, input int b);
    t_gen[t] = t_gen[b];
    t_first[t] = t_first[a];
    t_full[t] = t_full[a] || t_full[b];
    t_good[t] = 1'b1;
    for (int j = 0; j < p_lines; j++) begin
      t_in[t][j] = t_in[a][j] || t_in[b][j];
      if (t_in[b][j]) begin
        t_ptr[t][j]  = t_ptr[b][j];
        t_data[t][j] = t_data[b][j];
      end else if (t_in[a][j]) begin
        t_ptr[t][j]  = t_ptr[a][j];
        t_data[t][j] = t_data[a][j];
      end
    end
    write_trie(t);
  endtask

  // Six 4-bit fields, entry 0 first
  function automatic logic [23:0] six(int e0, int e1, int e2, int e3, int e4, int e5);
    return {4'(e5), 4'(e4), 4'(e3), 4'(e2), 4'(e1), 4'(e0)};
  endfunction

  task automatic set_chain(input int s, input int len, input logic [23:0] tr, input logic [23:0] lvl,
                           input int secs, input int mins);
    sb_len[s] = len;
    for (int k = 0; k < 6; k++) begin
      sb_tr[s][k]  = int'(tr[4*k+:4]);
      sb_lvl[s][k] = int'(lvl[4*k+:4]);
    end
    sb_secs[s] = secs;
    sb_mins[s] = mins;
    build_sb(s);
    write_sb(s);
  endtask

  // Two hours (the older one merged from two tries), two minutes and a
  // second in the newer slot, the same without the second in the older one
  task automatic case_levels(input string name, input int p);
    build_world(0, 1'b1, urange(0, 1), 6, 1, 1, urange(10, 40));
    merge_trie(6, 0, 1);
    set_chain(0, 5, six(6, 2, 3, 4, 5, 0), six(2, 2, 1, 1, 0, 0), 3, 2);
    set_chain(1, 4, six(6, 2, 3, 4, 0, 0), six(2, 2, 1, 1, 0, 0), 3, 2);
    run_restore(p);
    check_result(name, p);
  endtask

  // The older superblock lists a valid chain, the newer one replaces its
  // current hour by a merge of that hour and the previous minute whose node
  // is corrupt. The older recovery point ends later and is chosen.
  task automatic case_merged_hour_corrupt(input string name, input int what);
    build_world(0, 1'b1, urange(0, 1), 4, 1, 1, urange(10, 40));
    merge_trie(4, 0, 1);
    set_chain(1, 4, six(0, 1, 2, 3, 0, 0), six(2, 1, 1, 0, 0, 0), 4, 1);
    set_chain(0, 3, six(4, 2, 3, 0, 0, 0), six(2, 1, 0, 0, 0, 0), 0, 2);
    corrupt(what, 4);
    run_restore(0);
    check_result(name, 0);
    if (ok && (chosen_slot != 1'b1 || prefix_len != 3'd4 || !other_valid || other_prefix_len != 3'd0))
      fail($sformatf("%s: the older superblock's full chain was not chosen", name));
  endtask

  // One rule of the levels or counts broken in the newer superblock, which
  // must then count as not valid. One protected page is enough here.
  task automatic case_level_rule(input string name, input int rule);
    build_world(2, 1'b1, urange(0, 1), 3, 3, 2, urange(10, 40));
    case (rule)
      0: set_chain(0, 3, six(0, 1, 2, 0, 0, 0), six(0, 0, 0, 0, 0, 0), 2, 0);
      1: set_chain(0, 3, six(0, 1, 2, 0, 0, 0), six(0, 2, 1, 0, 0, 0), 1, 1);
      2: set_chain(0, 3, six(0, 1, 2, 0, 0, 0), six(2, 2, 2, 0, 0, 0), 0, 1);
      3: set_chain(0, 3, six(0, 1, 2, 0, 0, 0), six(1, 1, 0, 0, 0, 0), 0, 0);
      4: set_chain(0, 3, six(0, 1, 2, 0, 0, 0), six(3, 0, 0, 0, 0, 0), 0, 0);
      5: set_chain(0, 3, six(0, 1, 2, 0, 0, 0), six(2, 2, 0, 0, 0, 0), 0, 0);
      6: set_chain(0, 3, six(0, 1, 2, 0, 0, 0), six(0, 0, 0, 0, 0, 0), 0, 1);
      7: begin
        sb_rsvd[0] = 1'b1;
        set_chain(0, 3, six(0, 1, 2, 0, 0, 0), six(2, 1, 0, 0, 0, 0), 1, 1);
      end
      // A previous hour and a previous minute with both counts zero is valid
      default: set_chain(0, 3, six(0, 1, 2, 0, 0, 0), six(2, 1, 0, 0, 0, 0), 0, 0);
    endcase
    run_restore(0);
    check_result(name, 0);
    if (levels_ok(0) != (rule > 7)) fail($sformatf("%s: reference level rules disagree", name));
  endtask

  task automatic case_abandon(input string name, input bit in_apply);
    int t0;
    int target;
    int bursts0;
    build_world(0, 1'b1, 0, 3, 3, 2, 30);
    bursts0 = u_dram.bursts;
    target = in_apply ? urange(20, 200) : urange(50, 1500);
    @(negedge clk);
    position = 4'd0;
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    t0 = cyc;
    if (in_apply) begin
      while (u_dram.bursts - bursts0 < target && !done) @(negedge clk);
    end else begin
      repeat (target) @(negedge clk);
      if (u_dram.bursts != bursts0) fail($sformatf("%s: DRAM written during the validate pass", name));
    end
    if (done) fail($sformatf("%s: finished before the abandon", name));
    abandon = 1'b1;
    @(negedge clk);
    abandon = 1'b0;
    while (busy && (cyc - t0) < RUN_LIMIT) @(negedge clk);
    if (!u_mram.idle() || !u_dram.idle())
      fail($sformatf("%s: responses still open after the abandon", name));
    if (u_mram.wr_bursts != 0) fail($sformatf("%s: superblock written before the abandon", name));
    repeat (10) @(negedge clk);
    if (done) fail($sformatf("%s: o_done after an abandon", name));
    d_count = 0;
    run_restore(0);
    check_result(name, 0);
  endtask

  task automatic case_rate(input string name, input int pct, input bit base_v);
    real rate;
    u_mram.lat_min = 40;
    u_mram.lat_max = 40;
    u_mram.ready_pct = 100;
    u_mram.stick_pct = 100;
    u_dram.lat_min = 40;
    u_dram.lat_max = 40;
    u_dram.ready_pct = 100;
    ev_ready_pct = 100;
    build_world(1, base_v, 0, 1, 1, 0, pct);
    sb_on[1] = 1'b0;
    write_sb(1);
    run_restore(0);
    check_result(name, 0);
    rate = real'(apply_cycles) / real'(lines_restored);
    $display("rate: %s %0d lines in %0d apply cycles, %.2f cycles per line (%.3f lines per cycle), whole restore %0d cycles",
             name, lines_restored, apply_cycles, rate, 1.0 / rate, run_cycles);
    if (rate > 8.0) fail($sformatf("%s: %.2f cycles per line, target 8", name, rate));
    u_mram.lat_min = 20;
    u_mram.lat_max = 60;
    u_mram.ready_pct = 70;
    u_mram.stick_pct = 80;
    u_dram.lat_min = 20;
    u_dram.lat_max = 60;
    u_dram.ready_pct = 70;
    ev_ready_pct = 70;
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  int seed;
  string sweep;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("sweep=%s", sweep)) sweep = "none";
    quick = $test$plusargs("quick");
    trace = $test$plusargs("trace");
    if (!$value$plusargs("limit=%d", run_limit)) run_limit = RUN_LIMIT;
    rng_state = 32'h9E37_79B9 ^ 32'(seed * 7919);
    u_mram.rng_state = 32'h1357_9BDF ^ 32'(seed);
    u_dram.rng_state = 32'h2468_ACE0 ^ 32'(seed);
    errors = 0;
    cyc = 0;
    start = 1'b0;
    abandon = 1'b0;
    position = '0;
    ev_ready_pct = 70;
    n_ev = 0;
    set_cfg(0);
    clear_dram();
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    if ($test$plusargs("rate")) begin
      case_rate("throughput, base and half the lines", 50, 1'b1);
      case_rate("throughput, full trie, no base", 100, 1'b0);
    end else if (sweep != "none") begin
      u_mram.lat_min = 4;
      u_mram.lat_max = 12;
      u_mram.ready_pct = 100;
      u_dram.lat_min = 4;
      u_dram.lat_max = 12;
      u_dram.ready_pct = 100;
      ev_ready_pct = 100;
      sweep_sb(sweep == "full");
      sweep_node(sweep == "full", -1);
      sweep_node(sweep == "full", 0);
    end else begin
      // Plain recovery points
      case_basic("base and four tries", 1'b1, 4, 0);
      if (!quick) case_basic("no base, full first trie", 1'b0, 3, 0);
      if (!quick) case_basic("base only", 1'b1, 0, 0);
      if (!quick) case_basic("position 1", 1'b1, 4, 1);
      case_basic("position 2 without base", 1'b0, 4, 2);
      if (!quick) case_basic("position past the chain", 1'b1, 2, 4);

      // Corruption, each making the choice fall back
      if (!quick) case_corrupt("node header of the newest trie", 0, 3, 0);
      case_corrupt("node byte of the second trie", 1, 1, 0);
      if (!quick) case_corrupt("pool line of the third trie", 2, 2, 0);
      case_corrupt("tag of the first trie", 3, 0, 0);
      if (!quick) case_corrupt("base line", 4, 0, 0);
      if (!quick) case_corrupt("node byte, position 1", 1, 2, 1);

      // A newer superblock whose last entry is corrupt against an older one
      if (!quick) begin
        build_world(0, 1'b1, 1, 4, 4, 3, 30);
        corrupt(1, 3);
        run_restore(0);
        check_result("newer superblock with a corrupt last entry", 0);
      end

      // The older superblock holds the longer intact chain
      if (!quick) begin
        build_world(0, 1'b1, 0, 4, 2, 4, 30);
        sb_seq[1] = sb_seq[0] - 1;
        corrupt(0, 1);
        run_restore(0);
        check_result("newer superblock corrupt at entry 1, older differs", 0);
      end

      // Superblock CRC, then both
      build_world(0, 1'b1, 0, 3, 3, 2, 30);
      flip_sb(0, urange(0, 2047));
      sb_good[0] = 1'b0;
      run_restore(0);
      check_result("newer superblock CRC", 0);

      if (!quick) begin
        build_world(0, 1'b1, 0, 3, 3, 2, 30);
        flip_sb(0, urange(0, 2047));
        flip_sb(1, urange(0, 2047));
        sb_good[0] = 1'b0;
        sb_good[1] = 1'b0;
        run_restore(0);
        check_result("both superblocks bad", 0);
      end

      // Regions that differ from the programmed ones
      if (!quick) begin
        build_world(0, 1'b1, 0, 3, 3, 2, 30);
        sb_regions[0] = 1'b0;
        build_sb(0);
        write_sb(0);
        run_restore(0);
        check_result("newer superblock with other regions", 0);
      end

      // No base and no full trie in reach
      if (!quick) begin
        build_world(0, 1'b0, 0, 3, 3, 2, 30);
        corrupt(2, 0);
        run_restore(0);
        check_result("no base, full trie corrupt", 0);
      end

      // Base corrupt under both superblocks
      if (!quick) begin
        build_world(0, 1'b1, 1, 2, 2, 1, 30);
        corrupt(4, 1);
        run_restore(0);
        check_result("base corrupt, no recovery point", 0);
      end

      // An apply mark that stays and one that is dropped
      if (!quick) begin
        build_world(0, 1'b1, 0, 4, 4, 3, 30);
        sb_mark[0] = 1'b1;
        sb_mark_idx[0] = 0;
        build_sb(0);
        write_sb(0);
        run_restore(2);
        check_result("apply mark kept", 2);
      end

      build_world(0, 1'b1, 0, 4, 4, 3, 30);
      sb_mark[0] = 1'b1;
      sb_mark_idx[0] = 3;
      sb_mark[1] = 1'b1;
      sb_mark_idx[1] = 2;
      build_sb(0);
      write_sb(0);
      build_sb(1);
      write_sb(1);
      run_restore(1);
      check_result("apply mark dropped", 1);

      // An apply mark on the entry past the end of the chain
      build_world(0, 1'b1, 0, 4, 4, 3, 30);
      sb_mark[0] = 1'b1;
      sb_mark_idx[0] = sb_len[0];
      build_sb(0);
      write_sb(0);
      run_restore(0);
      check_result("apply mark at the chain length", 0);

      // Consolidated chains
      case_levels("hours, minutes and a second", 0);
      case_levels("hours, minutes and a second, position 2", 2);
      if (!quick) case_levels("hours, minutes and a second, position 4", 4);
      case_merged_hour_corrupt("merged hour with a corrupt node byte", 1);
      if (!quick) case_merged_hour_corrupt("merged hour with a corrupt node header", 0);
      if (!quick) case_level_rule("seconds count without a minute", 0);
      case_level_rule("levels out of order", 1);
      if (!quick) case_level_rule("three hours", 2);
      case_level_rule("two minutes with no seconds count", 3);
      if (!quick) case_level_rule("level 3", 4);
      if (!quick) case_level_rule("two hours with no minutes count", 5);
      if (!quick) case_level_rule("minutes count without an hour", 6);
      if (!quick) case_level_rule("reserved bit above the counts", 7);
      case_level_rule("previous hour and minute without counts", 8);

      // Abandon
      if (!quick) case_abandon("abandon in the validate pass", 1'b0);
      case_abandon("abandon in the apply pass", 1'b1);

      if (!quick) begin
        for (int r = 0; r < 6; r++) begin
          build_world(0, rnd() % 2 == 0, urange(0, 1), urange(1, 4), 0, 0, urange(5, 60));
          sb_len[0] = urange(0, n_tries);
          sb_len[1] = urange(0, n_tries);
          if (!sb_base[0]) begin
            if (sb_len[0] == 0) sb_len[0] = 1;
            if (sb_len[1] == 0) sb_len[1] = 1;
          end
          build_sb(0);
          build_sb(1);
          write_sb(0);
          write_sb(1);
          if (rnd() % 2) corrupt(urange(0, 3), urange(0, n_tries - 1));
          position = 4'(urange(0, 2));
          dbg = $test$plusargs("dbg");
          if (dbg)
            $display("dbg random %0d base %0d area %0d tries %0d len %0d %0d pos %0d good %0d%0d%0d%0d full %0d%0d%0d%0d",
                     r, sb_base[0], sb_area[0], n_tries, sb_len[0], sb_len[1], position, t_good[0],
                     t_good[1], t_good[2], t_good[3], t_full[0], t_full[1], t_full[2], t_full[3]);
          run_restore(int'(position));
          check_result($sformatf("random %0d", r), int'(position));
        end
        case_rate("throughput, base and half the lines", 50, 1'b1);
        case_rate("throughput, full trie, no base", 100, 1'b0);
      end
    end

    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
