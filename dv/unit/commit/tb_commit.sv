// =============================================================================
// tb_commit.sv : unit testbench for the commit controller
// =============================================================================

`timescale 1ns / 1ps

module tb_commit #(
    parameter bit CONSOL = 1'b0
);
  import fj_cpr_pkg::*;
  import fj_copier_pkg::*;

  localparam int WATCHDOG = 3_000_000;

  localparam logic [23:0] META_BASE = 24'h010000;
  localparam int INT_NODES = 16;

  // ---------------------------------------------------------------------------
  // Layout
  // ---------------------------------------------------------------------------
  logic [23:0] region_base     [2];
  int          region_pages    [2];
  int          protected_lines;
  int          slot_pages;
  int          arena_pages;
  int          ring_pages;
  int          ring_lines;
  int          pool_lines;
  logic [29:0] base_image;
  logic [29:0] arena_base;
  logic [29:0] ring_base;
  logic [29:0] pool_base;
  logic [29:0] tag_base;
  logic        dense;

  // The dense layout gives 64 leaves under four level-2 nodes and two
  // level-1 nodes, with every protected page holding a valid line
  task automatic set_layout(logic wide);
    dense = wide;
    if (!wide) begin
      region_base  = '{24'h0000FE, 24'h050000};
      region_pages = '{4, 1};
      slot_pages   = 8;
      arena_pages  = 9;
      ring_pages   = 2;
      base_image   = 30'h0000_2000;
      arena_base   = 30'h0001_0000;
      ring_base    = 30'h0006_0000;
      pool_base    = 30'h0007_0000;
      tag_base     = 30'h0008_0000;
    end else begin
      region_base  = '{24'h0000F0, 24'h0501F0};
      region_pages = '{32, 32};
      slot_pages   = 13;
      arena_pages  = 14;
      ring_pages   = 9;
      base_image   = 30'h0000_2000;
      arena_base   = 30'h0010_0000;
      ring_base    = 30'h0018_0000;
      pool_base    = 30'h0020_0000;
      tag_base     = 30'h0030_0000;
    end
    protected_lines = 64 * (region_pages[0] + region_pages[1]);
    ring_lines = ring_pages * 64;
    pool_lines = 2 * protected_lines + 1;
  endtask

  // ---------------------------------------------------------------------------
  // Clock, reset and random numbers
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  int cyc;
  int errors;
  logic [31:0] rng_state;
  string test;
  logic verbose;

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

  function automatic int urand(int lo, int hi);
    return lo + int'(rnd() % 32'(hi - lo + 1));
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
  // CRC-32C, byte at a time
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] crc_byte(logic [31:0] c, logic [7:0] b);
    c = c ^ {24'd0, b};
    for (int k = 0; k < 8; k++) c = c[0] ? ((c >> 1) ^ 32'h82F63B78) : (c >> 1);
    return c;
  endfunction

  function automatic logic [31:0] crc_beat(logic [31:0] c, logic [127:0] beat);
    for (int k = 0; k < 16; k++) c = crc_byte(c, beat[8*k+:8]);
    return c;
  endfunction

  function automatic logic [31:0] sec_crc(logic [95:0] payload, logic [1:0] pool, int node,
                                          int sector);
    logic [31:0] pos;
    pos = {pool, 24'(node), 6'(sector)};
    return crc_beat(32'hFFFF_FFFF, {pos, payload}) ^ 32'hFFFF_FFFF;
  endfunction

  // ---------------------------------------------------------------------------
  // Memories: DRAM and MRAM, kept across engine resets
  // ---------------------------------------------------------------------------
  logic [127:0] dram[longint];
  logic [127:0] mram[longint];

  function automatic logic [127:0] mram_rd(longint addr);
    return mram.exists(addr >> 4) ? mram[addr>>4] : '0;
  endfunction

  function automatic logic [127:0] dram_rd(longint addr);
    return dram.exists(addr >> 4) ? dram[addr>>4] : '0;
  endfunction

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  cfg_t              cfg;
  logic              enable;
  logic              stop;
  logic              clear;
  logic              start;
  logic              start_done;
  logic              start_fail;
  logic              resume;
  logic              keep;
  sb_t               resume_sb;
  logic              resume_slot;
  mptr_t [RING_PTRS-1:0] resume_ring;
  logic              redo_boundary;
  gen_t              gen;
  logic              mid;
  logic              hold_commit;
  logic              hold_job;
  logic              overrun;
  logic              force_redo;
  logic              prev_valid;
  slot_t             prev_slot;
  gen_t              prev_gen;
  node_t             prev_ints;
  node_t             prev_leaves;
  logic              prev_synced;
  logic              prev_flushed;
  logic              fwd_exhausted;
  logic              fwd_done;
  logic              prev_drop;
  logic              trie_lost;
  logic              alloc_valid;
  mptr_t             alloc_ptr;
  logic              alloc_exhausted;
  logic              alloc_take;
  logic              alloc_reset;
  logic              cjob_valid;
  logic              cjob_ready;
  copy_job_t         cjob;
  logic              cjob_done;
  copy_stat_e        cjob_status;
  logic              cabort;
  logic              apply_start;
  logic              apply_return_only;
  chain_ent_t        apply_entry;
  logic              apply_base_valid;
  logic              apply_base_area;
  logic              apply_done;
  logic              apply_mram_err;
  logic              apply_lost;
  logic              ret_valid;
  logic              ret_ready;
  mptr_t             ret_ptr;
  logic              rb_cross;
  logic              rb_cross_done;
  logic              rb_done;
  logic       [15:0] redo_status;
  logic       [63:0] sb_seq;
  logic       [31:0] redo_gen;
  logic       [31:0] free_places;
  logic              ev_valid;
  logic              ev_ready;
  log_ent_t          ev;
  logic              irq_commit;
  logic              irq_abort;
  logic              irq_point_lost;
  logic              cnt_commit;
  logic              cnt_abort;
  logic              cnt_ring_bad;
  logic              maw_valid;
  logic              maw_ready;
  mem_a_t            maw;
  logic              mw_valid;
  logic              mw_ready;
  mem_w_t            mw;
  logic              mb_valid;
  mem_b_t            mb;
  logic              mar_valid;
  logic              mar_ready;
  mem_a_t            mar;
  logic              mr_valid;
  mem_r_t            mr;
  logic              dar_valid;
  logic              dar_ready;
  mem_a_t            dar;
  logic              dr_valid;
  mem_r_t            dr;
  logic              idle;
  logic              fold_valid;
  logic              fold_ready;
  fold_req_t         fold;

  fj_commit #(
      .CONSOLIDATOR_EN(CONSOL)
  ) dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_cfg             (cfg),
      .i_enable          (enable),
      .i_stop            (stop),
      .i_clear           (clear),
      .i_start           (start),
      .o_start_done      (start_done),
      .o_start_fail      (start_fail),
      .i_resume          (resume),
      .i_resume_sb       (resume_sb),
      .i_resume_slot     (resume_slot),
      .i_resume_ring     (resume_ring),
      .i_keep            (keep),
      .i_redo_boundary   (redo_boundary),
      .i_gen             (gen),
      .i_mid             (mid),
      .o_hold_commit     (hold_commit),
      .o_hold_job        (hold_job),
      .i_overrun         (overrun),
      .o_force_redo      (force_redo),
      .i_prev_valid      (prev_valid),
      .i_prev_slot       (prev_slot),
      .i_prev_gen        (prev_gen),
      .i_prev_int_count  (prev_ints),
      .i_prev_leaf_count (prev_leaves),
      .i_prev_synced     (prev_synced),
      .i_prev_flushed    (prev_flushed),
      .o_fwd_done        (fwd_done),
      .o_prev_drop       (prev_drop),
      .i_trie_lost       (trie_lost),
      .i_trie_lost_level (1'b0),
      .o_alloc_valid     (alloc_valid),
      .o_alloc_ptr       (alloc_ptr),
      .o_alloc_exhausted (alloc_exhausted),
      .i_alloc_take      (alloc_take),
      .o_alloc_reset     (alloc_reset),
      .o_cjob_valid      (cjob_valid),
      .i_cjob_ready      (cjob_ready),
      .o_cjob            (cjob),
      .i_cjob_done       (cjob_done),
      .i_cjob_status     (cjob_status),
      .o_cabort          (cabort),
      .o_apply_start     (apply_start),
      .o_apply_return_only(apply_return_only),
      .o_apply_entry     (apply_entry),
      .o_apply_base_valid(apply_base_valid),
      .o_apply_base_area (apply_base_area),
      .i_apply_done      (apply_done),
      .i_apply_mram_err  (apply_mram_err),
      .i_apply_node_bad  (1'b0),
      .i_apply_lost      (apply_lost),
      .i_apply_lost_line ('0),
      .i_ret_valid       (ret_valid),
      .o_ret_ready       (ret_ready),
      .i_ret_ptr         (ret_ptr),
      .o_fold_valid      (fold_valid),
      .i_fold_ready      (fold_ready),
      .o_fold            (fold),
      .i_fwd_idle        (1'b1),
      .i_fwd_err         (1'b0),
      .i_fwd_exhausted   (fwd_exhausted),
      .i_rb_cross        (rb_cross),
      .o_rb_cross_done   (rb_cross_done),
      .i_rb_done         (rb_done),
      .o_redo_status     (redo_status),
      .o_sb_seq          (sb_seq),
      .o_redo_gen        (redo_gen),
      .o_free_places     (free_places),
      .o_ev_valid        (ev_valid),
      .i_ev_ready        (ev_ready),
      .o_ev              (ev),
      .o_irq_commit      (irq_commit),
      .o_irq_abort       (irq_abort),
      .o_irq_point_lost  (irq_point_lost),
      .o_cnt_commit      (cnt_commit),
      .o_cnt_abort       (cnt_abort),
      .o_cnt_ring_bad    (cnt_ring_bad),
      .o_mram_aw_valid   (maw_valid),
      .i_mram_aw_ready   (maw_ready),
      .o_mram_aw         (maw),
      .o_mram_w_valid    (mw_valid),
      .i_mram_w_ready    (mw_ready),
      .o_mram_w          (mw),
      .i_mram_b_valid    (mb_valid),
      .i_mram_b          (mb),
      .o_mram_ar_valid   (mar_valid),
      .i_mram_ar_ready   (mar_ready),
      .o_mram_ar         (mar),
      .i_mram_r_valid    (mr_valid),
      .i_mram_r          (mr),
      .o_dram_ar_valid   (dar_valid),
      .i_dram_ar_ready   (dar_ready),
      .o_dram_ar         (dar),
      .i_dram_r_valid    (dr_valid),
      .i_dram_r          (dr),
      .o_idle            (idle)
  );

  // ---------------------------------------------------------------------------
  // Protected lines and trie images
  // ---------------------------------------------------------------------------
  // Protected line j: region 0 pages first, then region 1
  function automatic logic [23:0] line_page(int j);
    if (j < 64 * region_pages[0]) return region_base[0] + 24'(j / 64);
    return region_base[1] + 24'((j - 64 * region_pages[0]) / 64);
  endfunction

  typedef struct {
    logic [1:0]  pool;
    int          num;
    logic [1:0]  level;
    logic [23:0] prefix;
  } node_rec_t;

  // Per generation: valid lines, pointers, nodes, counts
  int        tr_lines  [int] [$];
  int        tr_ptr    [int] [int];
  node_rec_t tr_nodes  [int] [$];
  int        tr_ints   [int];
  int        tr_leaves [int];
  int        tr_leaf_of[int] [int];

  function automatic int slot_of(int g);
    return g % 3;
  endfunction

  function automatic longint slot_addr(int g);
    return (longint'(META_BASE) << 12) + longint'(slot_of(g)) * slot_pages * 4096;
  endfunction

  function automatic longint node_off(logic [1:0] pool, int num);
    if (pool == POOL_INT) return longint'(num) * 1024;
    return longint'(INT_NODES) * 1024 + longint'(num) * 512;
  endfunction

  // Rewrite one leaf sector of generation g from the model
  task automatic write_leaf_sector(int g, int leaf, logic [23:0] page, int sector);
    logic [127:0] beat;
    beat = '0;
    for (int h = 0; h < 2; h++) begin
      int j;
      j = -1;
      foreach (tr_lines[g][i]) begin
        int l;
        l = tr_lines[g][i];
        if (line_page(l) == page && (l % 64) == sector * 2 + h) j = l;
      end
      if (j >= 0) begin
        beat[h*48] = 1'b1;
        beat[h*48+2+:7] = 7'(urand(0, 127));
        beat[h*48+9+:24] = tr_ptr[g].exists(j) ? 24'(tr_ptr[g][j]) : 24'd0;
      end
    end
    beat[127:96] = sec_crc(beat[95:0], POOL_LEAF, leaf, sector);
    dram[(slot_addr(g)+node_off(POOL_LEAF, leaf)+sector*16)>>4] = beat;
  endtask

  // Build T(g) with n random valid lines in its DRAM slot
  task automatic build_trie(int g, int n);
    int          seen      [int];
    logic [23:0] pages     [$];
    int          l1_of     [logic [23:0]];
    int          l2_of     [logic [23:0]];
    int          leaf_of   [logic [23:0]];
    logic [23:0] ent       [int]          [int];
    int          next_int;
    int          next_leaf;

    tr_lines[g].delete();
    tr_ptr[g].delete();
    tr_nodes[g].delete();
    tr_leaf_of[g].delete();
    if (dense) begin
      for (int pg = 0; pg < protected_lines / 64; pg++) begin
        int j;
        j = 64 * pg + urand(0, 63);
        seen[j] = 1;
        tr_lines[g].push_back(j);
      end
    end
    while (tr_lines[g].size() < n) begin
      int j;
      j = urand(0, protected_lines - 1);
      if (!seen.exists(j)) begin
        seen[j] = 1;
        tr_lines[g].push_back(j);
      end
    end
    tr_lines[g].sort();

    // Pages in a shuffled order, so node numbers do not follow addresses
    foreach (tr_lines[g][i]) begin
      logic [23:0] pg;
      pg = line_page(tr_lines[g][i]);
      if (pages.size() == 0 || pages[$] != pg) pages.push_back(pg);
    end
    pages.shuffle();

    next_int  = 1;
    next_leaf = 1;
    tr_nodes[g].push_back('{POOL_INT, 0, LVL_ROOT, 24'd0});
    foreach (pages[i]) begin
      logic [23:0] l1;
      logic [23:0] l2;
      l1 = {pages[i][23:16], 16'd0};
      l2 = {pages[i][23:8], 8'd0};
      if (!l1_of.exists(l1)) begin
        l1_of[l1] = next_int;
        tr_nodes[g].push_back('{POOL_INT, next_int, LVL_L1, l1});
        next_int++;
      end
      if (!l2_of.exists(l2)) begin
        l2_of[l2] = next_int;
        tr_nodes[g].push_back('{POOL_INT, next_int, LVL_L2, l2});
        next_int++;
      end
      leaf_of[pages[i]] = next_leaf;
      tr_leaf_of[g][int'(pages[i])] = next_leaf;
      tr_nodes[g].push_back('{POOL_LEAF, next_leaf, LVL_LEAF, pages[i]});
      next_leaf++;
      ent[0][int'(pages[i][23:16])] = 24'(l1_of[l1]);
      ent[l1_of[l1]][int'(pages[i][15:8])] = 24'(l2_of[l2]);
      ent[l2_of[l2]][int'(pages[i][7:0])] = 24'(leaf_of[pages[i]]);
    end
    tr_ints[g]   = next_int;
    tr_leaves[g] = next_leaf;

    // Interior nodes, every sector
    for (int nd = 0; nd < next_int; nd++) begin
      for (int s = 0; s < INT_SECTORS; s++) begin
        logic [127:0] beat;
        beat = '0;
        for (int e = 0; e < 4; e++) begin
          if (ent.exists(nd) && ent[nd].exists(s * 4 + e)) beat[e*24+:24] = ent[nd][s*4+e];
        end
        beat[127:96] = sec_crc(beat[95:0], POOL_INT, nd, s);
        dram[(slot_addr(g)+node_off(POOL_INT, nd)+s*16)>>4] = beat;
      end
    end

    // Leaves, every sector
    foreach (pages[i]) begin
      for (int s = 0; s < LEAF_SECTORS; s++) write_leaf_sector(g, leaf_of[pages[i]], pages[i], s);
    end
  endtask

  // With the consolidator the pool line and its tag are placed in MRAM too,
  // because a merge checks every line that it keeps
  task automatic set_pointer(int g, int j, int p);
    logic [ 23:0] pg;
    logic [127:0] tag;
    logic [ 31:0] c;
    tr_ptr[g][j] = p;
    pg = line_page(j);
    write_leaf_sector(g, tr_leaf_of[g][int'(pg)], pg, (j % 64) / 2);
    if (CONSOL) begin
      c = 32'hFFFF_FFFF;
      for (int k = 0; k < 4; k++) begin
        logic [127:0] beat;
        beat = {32'(g), 32'(j), 32'(p), 32'(k)};
        mram[(longint'(pool_base)+64*longint'(p)+16*k)>>4] = beat;
        c = crc_beat(c, beat);
      end
      tag = {32'd0, 40'd0, 24'(p), 2'b00, pg, 6'(j % 64)};
      c = crc_beat(c, tag) ^ 32'hFFFF_FFFF;
      tag[127:96] = c;
      mram[(longint'(tag_base)+16*longint'(p))>>4] = tag;
    end
  endtask

  // ---------------------------------------------------------------------------
  // MRAM model
  // ---------------------------------------------------------------------------
  typedef struct {
    longint addr;
    int     len;
    iid_t   id;
    int     due;
  } burst_t;

  typedef struct {
    iid_t       id;
    logic [1:0] resp;
    longint     addr;
    int         due;
  } bresp_t;

  burst_t         m_aw_q      [$];
  burst_t         m_ar_q      [$];
  bresp_t         m_b_q       [$];
  logic   [127:0] m_wbuf      [$];
  int             m_rbeat;
  int             lat_max;
  logic           fast;
  int             copy_first;
  int             copy_beats;
  int             copy_last;
  int             perf_beats;
  int             perf_cycles;

  // Arena write completion, by burst address
  int             arena_b_cyc [longint];
  int             arena_open;
  int             order_nodes;

  function automatic logic in_arena(longint addr);
    return (addr >= arena_base) && (addr < ring_base);
  endfunction

  // Error and power-loss injection
  int   err_arena_writes;
  int   err_sb_writes;
  int   err_ring_writes;

  function automatic logic in_ring(longint addr);
    return (addr >= ring_base) && (addr < ring_base + longint'(ring_pages) * 4096);
  endfunction
  logic kill_on_sb;
  logic killed;

  function automatic logic is_sb(longint addr);
    return (addr == 0) || (addr == 'h1000);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      m_aw_q.delete();
      m_ar_q.delete();
      m_b_q.delete();
      m_wbuf.delete();
      m_rbeat <= 0;
      arena_open = 0;
    end else begin
      // AW, unless power is lost at a superblock write
      if (maw_valid && maw_ready) begin
        if (is_sb(longint'(maw.addr)) && arena_open != 0)
          fail($sformatf("superblock issued with %0d arena writes open", arena_open));
        if (in_arena(longint'(maw.addr))) arena_open++;
        if (kill_on_sb && is_sb(longint'(maw.addr))) begin
          killed = 1'b1;
        end else begin
          m_aw_q.push_back('{longint'(maw.addr), int'(maw.len), maw.id, 0});
        end
      end

      // W lands at the last beat
      if (mw_valid && mw_ready && !killed) begin
        m_wbuf.push_back(mw.data);
        if (m_aw_q.size() != 0 && in_arena(m_aw_q[0].addr)) begin
          copy_beats++;
          copy_last = cyc;
        end
        if (mw.last) begin
          burst_t       b;
          logic   [1:0] resp;
          if (m_aw_q.size() == 0) fail("MRAM W with no AW");
          else begin
            b = m_aw_q.pop_front();
            if (m_wbuf.size() != b.len + 1) fail("MRAM W burst length differs from AW");
            if (((b.addr & 'hFFF) + 16 * (b.len + 1)) > 4096) fail("MRAM burst crosses 4 KB");
            resp = AXI_OKAY;
            if (in_arena(b.addr) && err_arena_writes > 0) begin
              err_arena_writes = err_arena_writes - 1;
              resp = AXI_SLVERR;
            end
            if (in_ring(b.addr) && err_ring_writes > 0) begin
              err_ring_writes = err_ring_writes - 1;
              resp = AXI_SLVERR;
            end
            if (is_sb(b.addr) && err_sb_writes > 0) begin
              err_sb_writes = err_sb_writes - 1;
              resp = AXI_SLVERR;
            end
            foreach (m_wbuf[k]) mram[(b.addr>>4)+k] = m_wbuf[k];
            if (is_sb(b.addr)) check_sb(b.addr, resp);
            m_b_q.push_back('{b.id, resp, b.addr, fast ? cyc + lat_max : cyc + urand(2, lat_max)});
          end
          m_wbuf.delete();
        end
      end

      if (mar_valid && mar_ready) begin
        m_ar_q.push_back('{longint'(mar.addr), int'(mar.len), mar.id,
                         fast ? cyc + lat_max : cyc + urand(2, lat_max)});
      end
    end
  end

  // Responses in order, read beats at random gaps
  always @(posedge clk) begin
    #1;
    mb_valid = 1'b0;
    mr_valid = 1'b0;
    mb = '0;
    mr = '0;
    if (rst_n) begin
      if (m_b_q.size() != 0 && m_b_q[0].due <= cyc) begin
        bresp_t r;
        r = m_b_q.pop_front();
        mb_valid = 1'b1;
        mb.id = r.id;
        mb.resp = r.resp;
        if (in_arena(r.addr)) begin
          arena_b_cyc[r.addr] = cyc;
          arena_open--;
        end
      end
      if (m_ar_q.size() != 0 && m_ar_q[0].due <= cyc && (fast || urand(0, 3) != 0)) begin
        mr_valid = 1'b1;
        mr.id = m_ar_q[0].id;
        mr.data = mram_rd(m_ar_q[0].addr + 16 * m_rbeat);
        mr.resp = AXI_OKAY;
        mr.last = (m_rbeat == m_ar_q[0].len);
        if (mr.last) begin
          void'(m_ar_q.pop_front());
          m_rbeat = 0;
        end else begin
          m_rbeat = m_rbeat + 1;
        end
      end
    end
    maw_ready = fast || (urand(0, 3) != 0);
    mw_ready  = fast || (urand(0, 4) != 0);
    mar_ready = fast || (urand(0, 3) != 0);
  end

  // ---------------------------------------------------------------------------
  // DRAM read model
  // ---------------------------------------------------------------------------
  burst_t d_ar_q  [$];
  int     d_rbeat;
  int     d_open;

  always @(posedge clk) begin
    if (!rst_n) begin
      d_ar_q.delete();
    end else if (dar_valid && dar_ready) begin
      if (dar.id[5:4] != 2'b11) fail("DRAM read without IID[5:4] = 11");
      if (((dar.addr & 'hFFF) + 16 * (dar.len + 1)) > 4096) fail("DRAM burst crosses 4 KB");
      d_ar_q.push_back('{longint'(dar.addr), int'(dar.len), dar.id,
                       fast ? cyc + lat_max : cyc + urand(4, lat_max)});
      if (copy_first < 0) copy_first = cyc;
    end
  end

  always @(posedge clk) begin
    #1;
    dr_valid = 1'b0;
    dr = '0;
    if (rst_n && d_ar_q.size() != 0 && d_ar_q[0].due <= cyc && (fast || urand(0, 7) != 0)) begin
      dr_valid = 1'b1;
      dr.id = d_ar_q[0].id;
      dr.data = dram_rd(d_ar_q[0].addr + 16 * d_rbeat);
      dr.resp = AXI_OKAY;
      dr.last = (d_rbeat == d_ar_q[0].len);
      if (dr.last) begin
        void'(d_ar_q.pop_front());
        d_rbeat = 0;
      end else begin
        d_rbeat = d_rbeat + 1;
      end
    end
    if (!rst_n) d_rbeat = 0;
    dar_ready = fast || (urand(0, 2) != 0);
  end

  // ---------------------------------------------------------------------------
  // Superblock checker
  // ---------------------------------------------------------------------------
  typedef struct {
    int         gen;
    int         first;
    logic [1:0] level;
    logic       full;
    int         ints;
    int         leaves;
    int         arena;
    int         id;
  } ent_rec_t;

  ent_rec_t        exp_chain        [$];
  logic            exp_base_valid;
  logic            exp_base_area;
  int              exp_base_gen;
  logic            exp_mark;
  longint          sb_last_seq;
  int              sb_last_slot;
  logic            sb_last_err;
  logic   [127:0]  sb_prev          [16];
  logic            sb_prev_valid;
  logic            sb_expect_first;
  longint          sb_first_seq;
  logic            good_valid       [2];
  longint          good_seq         [2];
  logic     [31:0] good_tail        [2];
  int              good_tail_pos    [2];
  int              good_arenas      [2] [$];
  int              sb_writes;
  int              sb_commits;
  logic  [2047:0]  hist_img         [int];
  ent_rec_t        hist_chain       [int] [$];
  int              hist_alloc       [int];
  int              hist_tail        [int];
  int              sb_applies;
  int              sb_drops;

  // Entries dropped by a restore, and the superblocks of their release
  ent_rec_t        rel_q            [$];
  int              release_sbs;
  int              n_release;

  // Top entry dropped by a rollback whose pool lines are still to return
  ent_rec_t        drop_ent;
  logic            drop_valid;

  // Ring place of the tail of the newest superblock written
  int              taken_pos;

  // Commit expected next, and positions in ring places
  logic            exp_commit_valid;
  ent_rec_t        exp_commit;
  int              alloc_pos;
  int              committed_pos;
  int              tail_pos;

  function automatic logic [31:0] place_fpos(int k);
    int line;
    line = k / RING_PTRS;
    return {1'((line / ring_lines) % 2), 27'(line % ring_lines), 4'(k % RING_PTRS)};
  endfunction

  // ---------------------------------------------------------------------------
  // Spoiled ring lines and the exhaustion recovery
  // ---------------------------------------------------------------------------
  int ring_bad   [int];
  int took;
  int rec_used;
  int rec_limit;
  int rec_usable;
  int rec_need;
  int exh_need;

  // The allocator skips a ring line that fails its CRC whole
  function automatic logic place_bad(int k);
    return ring_bad.exists((k / RING_PTRS) % ring_lines);
  endfunction

  function automatic int next_good(int k);
    while (place_bad(k)) k = (k / RING_PTRS + 1) * RING_PTRS;
    return k;
  endfunction

  function automatic int usable_places(int from, int to);
    int n;
    n = 0;
    for (int k = from; k < to; k++) if (!place_bad(k)) n++;
    return n;
  endfunction

  // A bit flip in word 0 fails the line CRC
  task automatic spoil_ring(int first, int count);
    for (int k = first; k < first + count; k++) begin
      longint a;
      a = (longint'(ring_base) + 64 * longint'(k % ring_lines)) >> 4;
      mram[a] = mram[a] ^ 128'h1;
      ring_bad[k % ring_lines] = 1;
    end
  endtask

  function automatic int limit_pos();
    if (!(good_valid[0] && good_valid[1])) return tail_pos;
    return (good_seq[0] < good_seq[1]) ? good_tail_pos[0] : good_tail_pos[1];
  endfunction

  function automatic int entry_lines(int id);
    int n;
    n = 0;
    foreach (tr_ptr[id][j]) if (tr_ptr[id][j] != 0) n++;
    return n;
  endfunction

  // Applies that the chain model needs before usable places reach P
  function automatic int applies_needed(int usable);
    int n;
    n = 0;
    while (n < exp_chain.size() && usable < protected_lines) begin
      usable += entry_lines(exp_chain[n].id);
      n++;
    end
    return n;
  endfunction

  function automatic logic apply_needed();
    return exp_chain.size() != 0 && rec_used + tail_pos - rec_limit < protected_lines;
  endfunction

  function automatic ent_rec_t decode_ent(logic [127:0] b);
    ent_rec_t e;
    e.level  = b[2:1];
    e.full   = b[3];
    e.arena  = int'(b[6:4]);
    e.first  = int'(b[31:16]);
    e.gen    = int'(b[47:32]);
    e.ints   = int'(b[71:48]);
    e.leaves = int'(b[95:72]);
    return e;
  endfunction

  function automatic logic is_child(node_rec_t parent, node_rec_t child);
    case (parent.level)
      LVL_ROOT: return child.level == LVL_L1;
      LVL_L1:   return child.level == LVL_L2 && child.prefix[23:16] == parent.prefix[23:16];
      LVL_L2:   return child.level == LVL_LEAF && child.prefix[23:8] == parent.prefix[23:8];
      default:  return 1'b0;
    endcase
  endfunction

  // Every node completes after all of its children, and the root last
  task automatic check_order(int g, longint base, longint hdr_base);
    int first[$];
    int done [$];
    int root;
    root = -1;
    foreach (tr_nodes[g][i]) begin
      node_rec_t nd;
      longint    node_addr;
      longint    hdr_addr;
      int        node_b;
      int        hdr_b;
      nd = tr_nodes[g][i];
      node_addr = base + node_off(nd.pool, nd.num);
      hdr_addr = hdr_base + 16 * ((nd.pool == POOL_INT) ? nd.num : INT_NODES + nd.num);
      if (!arena_b_cyc.exists(node_addr) || !arena_b_cyc.exists(hdr_addr)) begin
        fail($sformatf("no B seen for node %0d of pool %0d", nd.num, nd.pool));
        return;
      end
      node_b = arena_b_cyc[node_addr];
      hdr_b  = arena_b_cyc[hdr_addr];
      first.push_back((node_b < hdr_b) ? node_b : hdr_b);
      done.push_back((node_b > hdr_b) ? node_b : hdr_b);
      if (nd.level == LVL_ROOT) root = i;
    end
    foreach (tr_nodes[g][i]) begin
      foreach (tr_nodes[g][c]) begin
        if (is_child(tr_nodes[g][i], tr_nodes[g][c]) && done[c] >= first[i])
          fail($sformatf(
               "level %0d node %0d completed at %0d, before its child node %0d at %0d",
               tr_nodes[g][i].level,
               tr_nodes[g][i].num,
               first[i],
               tr_nodes[g][c].num,
               done[c]
               ));
      end
    end
    if (root < 0) begin
      fail("trie without a root");
      return;
    end
    foreach (tr_nodes[g][i])
      if (i != root && done[i] >= first[root]) fail("root is not the last node completed");
    order_nodes += tr_nodes[g].size();
  endtask

  // Arena image of a committed trie against its build slot
  task automatic check_arena(int g, int a);
    longint base;
    longint hdr_base;
    int     bad;
    base = longint'(arena_base) + longint'(a) * arena_pages * 4096;
    hdr_base = base + slot_pages * 4096;
    bad = 0;
    check_order(g, base, hdr_base);
    foreach (tr_nodes[g][i]) begin
      node_rec_t         nd;
      int                beats;
      logic      [ 31:0] c;
      logic      [127:0] hdr;
      logic      [127:0] want;
      nd = tr_nodes[g][i];
      beats = (nd.pool == POOL_INT) ? 64 : 32;
      c = 32'hFFFF_FFFF;
      for (int s = 0; s < beats; s++) begin
        logic [127:0] src;
        src = dram_rd(slot_addr(g) + node_off(nd.pool, nd.num) + s * 16);
        if (mram_rd(base + node_off(nd.pool, nd.num) + s * 16) != src) bad++;
        c = crc_beat(c, src);
      end
      want = '0;
      want[1:0] = nd.level;
      want[31:8] = nd.prefix;
      want[55:32] = 24'(nd.num);
      want[79:64] = 16'(g);
      want[127:96] = crc_beat(c, want) ^ 32'hFFFF_FFFF;
      hdr = mram_rd(hdr_base + 16 * ((nd.pool == POOL_INT) ? nd.num : INT_NODES + nd.num));
      if (hdr != want) begin
        fail($sformatf(
             "arena %0d: header of %s node %0d is %h, expected %h",
             a,
             (nd.pool == POOL_INT) ? "interior" : "leaf",
             nd.num,
             hdr,
             want
             ));
      end
    end
    if (bad != 0)
      fail($sformatf("arena %0d: %0d node beats differ from slot of T(%0d)", a, bad, g));
  endtask

  function automatic logic chain_equal(logic [127:0] img[16], int len);
    if (len != exp_chain.size()) return 1'b0;
    for (int i = 0; i < len; i++) begin
      ent_rec_t e;
      e = decode_ent(img[5+i]);
      if (e.gen != exp_chain[i].gen || e.full != exp_chain[i].full || e.ints != exp_chain[i].ints ||
          e.leaves != exp_chain[i].leaves || e.arena != exp_chain[i].arena ||
          e.first != exp_chain[i].first || e.level != exp_chain[i].level || img[5+i][0] != 1'b1)
        return 1'b0;
    end
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Consolidation model
  // ---------------------------------------------------------------------------
  int     exp_secs;
  int     exp_mins;
  int     min_ratio;
  int     hour_ratio;
  logic   cons_pend;
  int     next_id;
  int     bad_ptr       [int];
  int     n_step        [8];
  longint exp_lost_addr [$];

  // Step of the chain model: 1 second merge, 2 second moves, 3 minute merge,
  // 4 minute moves, 5 minute rolls, 6 hour apply, 7 hour rolls, 0 none
  function automatic int model_kind(output int keep, output int drop);
    int nh;
    int nm;
    int ns;
    nh = 0;
    nm = 0;
    ns = 0;
    keep = 0;
    drop = 0;
    foreach (exp_chain[i]) begin
      if (exp_chain[i].level == 2'd2) nh++;
      else if (exp_chain[i].level == 2'd1) nm++;
      else ns++;
    end
    if (ns >= 2) begin
      drop = nh + nm;
      keep = drop - 1;
      return (exp_secs != 0) ? 1 : 2;
    end
    if (exp_secs != 0 && exp_secs == min_ratio) begin
      if (nm < 2) return 5;
      drop = nh;
      keep = drop - 1;
      return (exp_mins != 0) ? 3 : 4;
    end
    if (exp_mins != 0 && exp_mins == hour_ratio) return (nh >= 2) ? 6 : 7;
    return 0;
  endfunction

  // Merge of entry ida (older) and idb (newer) into idn by the line table
  function automatic void model_merge(int ida, int idb, int idn, output int rets,
                                      output int ints, output int leaves);
    int lines [int];
    int pages [int];
    int lvl2  [int];
    int lvl1  [int];
    rets = 0;
    tr_lines[idn] = {};
    foreach (tr_ptr[ida][j]) lines[j] = 1;
    foreach (tr_ptr[idb][j]) lines[j] = 1;
    foreach (lines[j]) begin
      int          pa;
      int          pb;
      int          r;
      logic        lost;
      logic [23:0] pg;
      pa   = tr_ptr[ida].exists(j) ? tr_ptr[ida][j] : 0;
      pb   = tr_ptr[idb].exists(j) ? tr_ptr[idb][j] : 0;
      lost = 1'b0;
      if (tr_ptr[idb].exists(j)) begin
        r = pb;
        if (pb != 0 && bad_ptr.exists(pb)) begin
          r = 0;
          lost = 1'b1;
          rets++;
        end
        if (pa != 0) rets++;
      end else begin
        r = pa;
        if (pa != 0 && bad_ptr.exists(pa)) begin
          r = 0;
          lost = 1'b1;
          rets++;
        end
      end
      pg = line_page(j);
      if (lost) exp_lost_addr.push_back({pg, 6'(j % 64), 6'd0});
      tr_lines[idn].push_back(j);
      tr_ptr[idn][j] = r;
      pages[int'(pg)] = 1;
      lvl2[int'(pg>>8)] = 1;
      lvl1[int'(pg>>16)] = 1;
    end
    leaves = pages.num() + 1;
    ints   = 1 + lvl2.num() + lvl1.num();
  endfunction

  // Step superblock: apply the model step with the arena that the image names
  task automatic model_step(logic [127:0] img[16]);
    int       k;
    int       keep;
    int       drop;
    ent_rec_t e;
    ent_rec_t a;
    ent_rec_t b;
    int       rets;
    k = model_kind(keep, drop);
    n_step[k]++;
    if (verbose) $display("@%0d step %0d keep %0d drop %0d", cyc, k, keep, drop);
    case (k)
      1, 3: begin
        e = decode_ent(img[5+keep]);
        for (int s = 0; s < 2; s++) begin
          foreach (good_arenas[s][i])
          if (good_arenas[s][i] == e.arena) fail("merge into an arena still referenced");
        end
        foreach (exp_chain[i]) if (exp_chain[i].arena == e.arena) fail("merge into a chain arena");
        a = exp_chain[keep];
        b = exp_chain[drop];
        e.level = (k == 1) ? 2'd1 : 2'd2;
        e.first = a.first;
        e.gen = b.gen;
        e.full = a.full || b.full;
        e.id = next_id;
        model_merge(a.id, b.id, next_id, rets, e.ints, e.leaves);
        next_id++;
        exp_chain[keep] = e;
        exp_chain.delete(drop);
        tail_pos += rets;
        if (k == 1) exp_secs++;
        else begin
          exp_mins++;
          exp_secs = 0;
        end
      end
      2, 4: begin
        e = exp_chain[drop];
        e.level = (k == 2) ? 2'd1 : 2'd2;
        exp_chain[drop] = e;
        if (k == 2) exp_secs++;
        else begin
          exp_mins++;
          exp_secs = 0;
        end
      end
      5: exp_secs = 0;
      7: exp_mins = 0;
      default: fail($sformatf("superblock for step %0d", k));
    endcase
  endtask

  task automatic check_sb(longint addr, logic [1:0] resp);
    logic   [127:0] img        [16];
    logic   [ 31:0] c;
    longint         seq;
    int             slot;
    int             len;
    logic           mark;
    logic           base_valid;
    logic           base_area;
    int             base_gen;
    logic   [ 31:0] limit;
    logic           older;
    logic           second_copy;
    string          kind;
    logic           is_step;
    int             keep;
    int             drop;

    for (int k = 0; k < 16; k++) img[k] = mram_rd(addr + 16 * k);
    c = 32'hFFFF_FFFF;
    for (int k = 0; k < 16; k++) c = crc_beat(c, (k == 15) ? {32'd0, img[k][95:0]} : img[k]);
    c = c ^ 32'hFFFF_FFFF;
    sb_writes++;
    if (verbose)
      $display("@%0d superblock slot %0d seq %0d resp %0d", cyc, addr >> 12, img[0][63:0], resp);
    slot = (addr == 0) ? 0 : 1;
    seq = longint'(img[0][63:0]);
    len = int'(img[4][8:6]);
    mark = img[4][2];
    base_valid = img[4][0];
    base_area = img[4][1];
    base_gen = int'(img[4][31:16]);

    if (c != img[15][127:96]) fail("superblock CRC wrong");
    if (img[0][95:64] != 32'h464A5342 || img[0][103:96] != 8'h01)
      fail("superblock magic or version wrong");

    // Sequence and slot
    if (sb_expect_first) begin
      if (seq != sb_first_seq)
        fail($sformatf("first superblock sequence %0d, expected %0d", seq, sb_first_seq));
      if (slot != (sb_first_seq % 2)) fail("first superblock in the wrong slot");
      sb_expect_first = 1'b0;
    end else begin
      if (seq != sb_last_seq + 1)
        fail($sformatf("superblock sequence %0d after %0d", seq, sb_last_seq));
      if (sb_last_err && slot != sb_last_slot)
        fail("superblock after an error moved to the other slot");
      if (!sb_last_err && slot == sb_last_slot) fail("superblock written to the same slot twice");
    end

    // Regions
    if (img[2][23:0] != 24'(region_pages[0]) || img[2][47:24] != region_base[0] ||
        img[2][71:48] != 24'(region_pages[1]) || img[2][95:72] != region_base[1] ||
        img[3][95:0] != '0)
      fail("superblock regions wrong");

    // Consolidation steps run after every commit until none applies
    is_step = 1'b0;
    if (CONSOL && release_sbs == 0) begin
      while (cons_pend && model_kind(keep, drop) == 0) cons_pend = 1'b0;
      if (cons_pend && model_kind(keep, drop) != 6 && !exp_mark) begin
        is_step = 1'b1;
        model_step(img);
        arena_b_cyc.delete();
      end
    end

    // Free list. The copy of a superblock in the other slot is the same
    // image, so it keeps the limit of the first copy.
    older = (good_seq[0] < good_seq[1]) ? 1'b0 : 1'b1;
    limit = (good_valid[0] && good_valid[1]) ? good_tail[older] : place_fpos(tail_pos);
    second_copy = sb_prev_valid && !sb_last_err && (slot != sb_last_slot) &&
        (img[1][63:0] == sb_prev[1][63:0]) && (img[1][127:96] == sb_prev[1][127:96]);
    for (int k = 2; k < 15; k++) if (img[k] != sb_prev[k]) second_copy = 1'b0;
    if (second_copy) limit = sb_prev[1][95:64];
    if (img[1][63:32] != place_fpos(tail_pos))
      fail($sformatf("superblock tail %h, expected %h", img[1][63:32], place_fpos(tail_pos)));
    if (img[1][95:64] != limit)
      fail($sformatf("superblock limit %h, expected %h", img[1][95:64], limit));

    // Chain against the model
    if (is_step) begin
      kind = "step";
      if (img[1][31:0] != place_fpos(committed_pos))
        fail("step superblock head is not the committed head");
    end else if (len == exp_chain.size() + 1 && !mark) begin
      ent_rec_t e;
      if (cons_pend) fail("commit before the consolidation steps finished");
      cons_pend = CONSOL;
      kind = "commit";
      e = decode_ent(img[5+len-1]);
      if (!exp_commit_valid) fail("commit superblock with no commit expected");
      else if (e.gen != exp_commit.gen || e.full != exp_commit.full || e.ints != exp_commit.ints ||
               e.leaves != exp_commit.leaves)
        fail($sformatf(
             "new chain entry gen %0d full %0d counts %0d/%0d, expected %0d %0d %0d/%0d",
             e.gen,
             e.full,
             e.ints,
             e.leaves,
             exp_commit.gen,
             exp_commit.full,
             exp_commit.ints,
             exp_commit.leaves
             ));
      for (int s = 0; s < 2; s++) begin
        foreach (good_arenas[s][i])
        if (good_arenas[s][i] == e.arena) fail("commit into an arena still referenced");
      end
      if (img[1][31:0] != place_fpos(alloc_pos))
        fail($sformatf("commit superblock head %h, expected %h", img[1][31:0], place_fpos(alloc_pos)));
      exp_commit.arena = e.arena;
      exp_chain.push_back(exp_commit);
      exp_commit_valid = 1'b0;
      committed_pos = alloc_pos;
      took = 0;
      drop_ok = 1'b1;
      check_arena(e.gen, e.arena);
      arena_b_cyc.delete();
      perf_beats += copy_beats;
      perf_cycles += copy_last - copy_first + 1;
      copy_beats = 0;
      copy_first = -1;
      sb_commits++;
      for (int k = 0; k < 16; k++) hist_img[sb_commits][128*k+:128] = img[k];
      hist_chain[sb_commits] = exp_chain;
      hist_alloc[sb_commits] = alloc_pos;
      hist_tail[sb_commits]  = tail_pos;
    end else begin
      if (img[1][31:0] != place_fpos(committed_pos))
        fail("superblock head is not the committed head");
      if (release_sbs != 0) begin
        kind = "release";
        release_sbs--;
        if (rel_q.size() != 0) fail("release superblock before every dropped entry was released");
      end else if (mark && !exp_mark) begin
        kind = "mark";
        exp_mark = 1'b1;
        if (!(CONSOL ? (cons_pend && model_kind(keep, drop) == 6) : exp_chain.size() == 5) &&
            !apply_needed())
          fail($sformatf("recovery apply with %0d usable places of %0d", rec_used + tail_pos - rec_limit,
                         protected_lines));
        if (img[4][5:3] != 3'd0) fail("apply mark on an entry other than 0");
      end else if (len == exp_chain.size() - 1 && exp_mark) begin
        kind = "final";
        if (!base_valid || base_area == exp_base_area || base_gen != exp_chain[0].gen)
          fail("final apply superblock base fields wrong");
        exp_base_valid = 1'b1;
        exp_base_area  = base_area;
        exp_base_gen   = exp_chain[0].gen;
        void'(exp_chain.pop_front());
        exp_mark = 1'b0;
        sb_applies++;
        if (CONSOL) exp_mins = 0;
      end else if (len == exp_chain.size() - 1) begin
        kind = "drop";
        drop_ent = exp_chain.pop_back();
        drop_valid = 1'b1;
        sb_drops++;
      end else begin
        kind = "same";
      end
    end
    if (!chain_equal(img, len)) fail($sformatf("%s superblock chain differs from the model", kind));
    if (mark != exp_mark) fail("apply mark wrong");
    if (int'(img[4][39:32]) != exp_secs || int'(img[4][47:40]) != exp_mins)
      fail($sformatf("%s superblock counts %0d/%0d, expected %0d/%0d", kind, img[4][39:32],
                     img[4][47:40], exp_secs, exp_mins));
    if (img[4][127:48] != '0 || img[4][15:9] != '0) fail("superblock beat 4 reserved bits set");
    if (base_valid != exp_base_valid || base_area != exp_base_area || (base_valid && base_gen != exp_base_gen))
      fail("superblock base fields differ from the model");
    for (int k = 11; k < 15; k++) if (img[k] != '0) fail("superblock reserved beat not zero");

    if (resp == AXI_OKAY) begin
      good_valid[slot] = 1'b1;
      good_seq[slot]   = seq;
      good_tail[slot]  = img[1][63:32];
      good_tail_pos[slot] = tail_pos;
      good_arenas[slot].delete();
      for (int i = 0; i < len; i++) good_arenas[slot].push_back(int'(img[5+i][6:4]));
    end else begin
      for (int i = 0; i < len; i++) good_arenas[slot].push_back(int'(img[5+i][6:4]));
    end
    sb_last_seq  = seq;
    sb_last_slot = slot;
    sb_last_err  = (resp != AXI_OKAY);
    sb_prev      = img;
    sb_prev_valid = 1'b1;
    taken_pos    = tail_pos;
  endtask

  // Newest valid superblock in MRAM, decoded here
  function automatic longint current_seq(output int len);
    longint best;
    best = 0;
    len  = -1;
    for (int s = 0; s < 2; s++) begin
      logic [127:0] img[16];
      logic [ 31:0] c;
      c = 32'hFFFF_FFFF;
      for (int k = 0; k < 16; k++) img[k] = mram_rd(longint'(s) * 'h1000 + 16 * k);
      for (int k = 0; k < 16; k++) c = crc_beat(c, (k == 15) ? {32'd0, img[k][95:0]} : img[k]);
      if ((c ^ 32'hFFFF_FFFF) == img[15][127:96] && img[0][95:64] == 32'h464A5342 &&
          longint'(img[0][63:0]) > best) begin
        best = longint'(img[0][63:0]);
        len  = int'(img[4][8:6]);
      end
    end
    return best;
  endfunction

  // Empty superblock left by an earlier run
  task automatic plant_sb(int slot, longint seq);
    logic [127:0] img[16];
    logic [ 31:0] c;
    foreach (img[k]) img[k] = '0;
    img[0] = {24'd0, 8'h01, 32'h464A5342, 64'(seq)};
    c = 32'hFFFF_FFFF;
    for (int k = 0; k < 16; k++) c = crc_beat(c, img[k]);
    img[15][127:96] = c ^ 32'hFFFF_FFFF;
    for (int k = 0; k < 16; k++) mram[longint'(slot)*'h100+k] = img[k];
  endtask

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  log_ent_t ev_q         [$];
  int       n_irq_commit;
  int       n_irq_abort;
  int       n_irq_point;
  int       n_cnt_commit;
  int       n_cnt_abort;
  int       n_force;
  int       n_prev_drop;

  always @(posedge clk) begin
    if (rst_n) begin
      if (ev_valid && ev_ready) begin
        ev_q.push_back(ev);
        if (verbose)
          $display("@%0d event %s detail %0d addr %h", cyc, ev.code.name(), ev.detail, ev.addr);
        // An aborted checkpoint returns the head to the committed one
        if (ev.code == EV_REDO_ABORT && ev.detail != 16'd7) begin
          arena_b_cyc.delete();
          alloc_pos = committed_pos;
          exp_commit_valid = 1'b0;
        end
        if (ev.code == EV_REDO_ABORT && ev.detail == 16'd2) begin
          exh_need += rec_need;
          if (rec_used != rec_usable)
            fail($sformatf("exhaustion after %0d pointers, %0d usable places before the limit",
                           rec_used, rec_usable));
        end
      end
      n_irq_commit <= n_irq_commit + int'(irq_commit);
      n_irq_abort  <= n_irq_abort + int'(irq_abort);
      n_irq_point  <= n_irq_point + int'(irq_point_lost);
      n_cnt_commit <= n_cnt_commit + int'(cnt_commit);
      n_cnt_abort  <= n_cnt_abort + int'(cnt_abort);
      n_force      <= n_force + int'(force_redo);
      n_prev_drop  <= n_prev_drop + int'(prev_drop);
    end
  end

  always @(posedge clk) begin
    #1;
    ev_ready = (urand(0, 2) != 0);
  end

  // The previous slot may be dropped only once its checkpoint has ended in a
  // commit or an abort. A later drop would take the trie of the next boundary.
  logic drop_ok;

  always @(posedge clk) begin
    if (rst_n && redo_boundary) drop_ok = 1'b0;
    if (rst_n && prev_drop && !drop_ok) fail("previous slot dropped after the next boundary");
  end

  // Every head reset gives back the pointers taken since the committed head
  always @(posedge clk) begin
    if (rst_n && alloc_reset) drop_ok = 1'b1;
    if (rst_n && alloc_reset) begin
      rec_used   = took;
      rec_limit  = limit_pos();
      rec_usable = usable_places(committed_pos, rec_limit);
      rec_need   = applies_needed(rec_used + tail_pos - rec_limit);
      took       = 0;
    end
  end

  // Folds of lost lines, checked against the lines of the POINT_LOST events
  fold_req_t fold_q     [$];
  logic      err_on_merge;
  int        err_sb_mark;

  always @(posedge clk) begin
    if (rst_n && fold_valid && fold_ready) begin
      fold_q.push_back(fold);
      if (!CONSOL) fail("fold from a build without the consolidator");
    end
    if (rst_n && err_on_merge && dut.merge_start) begin
      err_arena_writes = 1;
      err_on_merge = 1'b0;
      err_sb_mark = sb_writes;
    end
  end

  always @(posedge clk) begin
    #1;
    fold_ready = (urand(0, 3) != 0);
  end

  // Every lost line of the model has one event and one fold, in line order
  task automatic check_lost();
    int n;
    n = 0;
    foreach (ev_q[i]) begin
      if (ev_q[i].code == EV_POINT_LOST && ev_q[i].detail == 16'd1) begin
        if (n >= exp_lost_addr.size()) fail("POINT_LOST for a line that the model keeps");
        else if (longint'(ev_q[i].addr) != exp_lost_addr[n])
          fail($sformatf("POINT_LOST address %h, expected %h", ev_q[i].addr, exp_lost_addr[n]));
        n++;
      end
    end
    if (n != exp_lost_addr.size())
      fail($sformatf("%0d lost-line events, expected %0d", n, exp_lost_addr.size()));
    if (fold_q.size() != exp_lost_addr.size())
      fail($sformatf("%0d folds, expected %0d", fold_q.size(), exp_lost_addr.size()));
    foreach (fold_q[i]) begin
      if (i < exp_lost_addr.size()) begin
        logic [35:0] pa;
        pa = 36'(exp_lost_addr[i]);
        if (fold_q[i].page != pa[35:12] || fold_q[i].sector != pa[11:7] ||
            fold_q[i].mask != (pa[6] ? 2'b10 : 2'b01))
          fail($sformatf("fold %0d does not name lost line %h", i, exp_lost_addr[i]));
      end
    end
  endtask

  // Tags of the given lines of the newest chain entry fail from now on
  task automatic corrupt_tags(int count);
    int id;
    int n;
    id = exp_chain[exp_chain.size()-1].id;
    n  = 0;
    foreach (tr_ptr[id][j]) begin
      if (n < count) begin
        longint a;
        a = (longint'(tag_base) + 16 * longint'(tr_ptr[id][j])) >> 4;
        mram[a] = mram[a] ^ {96'd0, 32'h1};
        bad_ptr[tr_ptr[id][j]] = 1;
        n++;
      end
    end
  endtask

  function automatic int count_ev(event_e code, int detail);
    int n;
    n = 0;
    foreach (ev_q[i])
    if (ev_q[i].code == code && (detail < 0 || int'(ev_q[i].detail) == detail)) n++;
    return n;
  endfunction

  // ---------------------------------------------------------------------------
  // Walker model: prev trie outputs and o_prev_synced
  // ---------------------------------------------------------------------------
  int   cur_gen;
  logic fwd_done_q;
  int   sync_gap;
  int   flush_gap;
  logic dirty_window;

  // The swap write-back ends flush_gap cycles after the boundary. With
  // dirty_window set, forwards keep the previous trie unsynced until
  // o_fwd_done, as steady write traffic does.
  always @(posedge clk) begin
    #1;
    if (flush_gap > 0) flush_gap--;
    if (fwd_done && !fwd_done_q) sync_gap = urand(2, 6);
    prev_flushed = (flush_gap == 0);
    if (sync_gap > 0) begin
      prev_synced = 1'b0;
      sync_gap--;
    end else begin
      prev_synced = prev_flushed && (!dirty_window || fwd_done);
    end
    fwd_done_q = fwd_done;
  end

  // ---------------------------------------------------------------------------
  // Copier stand-in
  // ---------------------------------------------------------------------------
  copy_stat_e force_status;
  logic       force_status_valid;
  int         jobs               [4];
  logic       abort_seen;
  int         corrupt_gen;
  int         full_set           [int];

  int   n_apply_start;
  int   n_merge_start;
  logic fold_busy;
  logic job_cleared;

  // The cluster resets the copier with the controller at the end of a stop
  always @(posedge clk) begin
    if (cabort) abort_seen = 1'b1;
    if (clear) job_cleared = 1'b1;
    if (apply_start) n_apply_start++;
    if (dut.merge_start) n_merge_start++;
  end

  task automatic give_back(int p);
    ret_ptr   = mptr_t'(p);
    ret_valid = 1'b1;
    do @(posedge clk); while (!ret_ready);
    #1;
    ret_valid = 1'b0;
    tail_pos++;
  endtask

  function automatic int gen_of_slot(int s);
    for (int g = cur_gen; g >= 0 && g > cur_gen - 3; g--) if (slot_of(g) == s) return g;
    return -1;
  endfunction

  // A halted copier refuses jobs
  logic job_offer;
  logic job_taken;

  // Job between its take and its done, for the status checks
  logic       job_held;
  copy_mode_e held_mode;

  assign cjob_ready = job_offer && !stop;

  initial begin
    job_offer = 1'b0;
    cjob_done = 1'b0;
    job_cleared = 1'b0;
    job_held = 1'b0;
    held_mode = JOB_COPY;
    cjob_status = COPY_OK;
    alloc_take = 1'b0;
    ret_valid = 1'b0;
    ret_ptr = '0;
    forever begin
      copy_job_t  job;
      copy_stat_e st;
      int         g;
      @(posedge clk);
      #1;
      if (!(rst_n && cjob_valid)) continue;
      job = cjob;
      job_offer = 1'b1;
      @(posedge clk);
      job_taken = cjob_valid && cjob_ready;
      #1;
      job_offer = 1'b0;
      if (!job_taken) continue;
      abort_seen = 1'b0;
      job_cleared = 1'b0;
      job_held = 1'b1;
      held_mode = job.mode;
      jobs[int'(job.mode)]++;
      fold_busy = (job.mode == JOB_FOLD) || (job.mode == JOB_FOLD_FREE);
      st = COPY_OK;
      g  = gen_of_slot(int'(job.slot));
      if (job.mode != JOB_CAPTURE && (g < 0 || g != cur_gen - 1 ||
                                      int'(job.int_count) != tr_ints[g] ||
                                      int'(job.leaf_count) != tr_leaves[g]))
        fail($sformatf(
             "job %0d for slot %0d with counts %0d/%0d does not match T(%0d)",
             job.mode,
             job.slot,
             job.int_count,
             job.leaf_count,
             cur_gen - 1
             ));
      // A capture, or a fold that turned into one, makes the current trie full
      if (job.mode == JOB_CAPTURE) full_set[cur_gen] = 1;
      if ((job.mode == JOB_FOLD || job.mode == JOB_FOLD_FREE) && full_set.exists(g)) full_set[cur_gen] = 1;
      case (job.mode)
        JOB_COPY: begin
          foreach (tr_lines[g][i]) begin
            int j;
            j = tr_lines[g][i];
            if (st != COPY_OK || job_cleared) break;
            if (abort_seen) st = COPY_ABORTED;

            // A halted copier takes no pool line
            while (st == COPY_OK && !job_cleared && (stop || !alloc_valid)) begin
              if (!stop && alloc_exhausted) st = COPY_EXHAUSTED;
              else begin
                @(posedge clk);
                #1;
                if (abort_seen) st = COPY_ABORTED;
              end
            end
            if (st == COPY_OK && !job_cleared) begin
              int p;
              p = int'(alloc_ptr);
              if (p < 1 || p >= pool_lines)
                fail($sformatf("allocated pointer %0d out of range", p));
              alloc_take = 1'b1;
              @(posedge clk);
              #1;
              alloc_take = 1'b0;
              alloc_pos = next_good(alloc_pos) + 1;
              took++;
              set_pointer(g, j, p);
              if (abort_seen) st = COPY_ABORTED;
            end
          end
          if (g == corrupt_gen) begin
            longint a;
            a = slot_addr(g) + node_off(POOL_LEAF, 1) + 16 * urand(0, 31);
            dram[a>>4] = dram[a>>4] ^ 128'h1;
          end
          if (st == COPY_OK && force_status_valid) begin
            st = force_status;
            force_status_valid = 1'b0;
          end
          if (st == COPY_OK) begin
            exp_commit_valid = 1'b1;
            exp_commit.gen = g;
            exp_commit.first = g;
            exp_commit.level = 2'd0;
            exp_commit.id = g;
            exp_commit.full = full_set.exists(g);
            exp_commit.ints = tr_ints[g];
            exp_commit.leaves = tr_leaves[g];
          end
        end
        JOB_FOLD_FREE: begin
          if (!drop_valid || drop_ent.gen != g) fail("FOLD_FREE of a trie that no drop left");
          foreach (tr_lines[g][i]) begin
            if (tr_ptr[g].exists(tr_lines[g][i])) give_back(tr_ptr[g][tr_lines[g][i]]);
          end
        end
        default: ;
      endcase
      if (verbose)
        $display(
            "@%0d job %s slot %0d status %s valid %0d exhausted %0d free %0d",
            cyc,
            job.mode.name(),
            job.slot,
            st.name(),
            alloc_valid,
            alloc_exhausted,
            free_places
        );
      repeat (urand(1, 30)) @(posedge clk);
      #1;
      job_held = 1'b0;
      if (!job_cleared) begin
        if (job.mode == JOB_FOLD_FREE) drop_valid = 1'b0;
        cjob_done   = 1'b1;
        cjob_status = st;
        @(posedge clk);
        #1;
        cjob_done = 1'b0;
      end
      fold_busy = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Apply stand-in
  // ---------------------------------------------------------------------------
  // Like the engine, the stand-in holds its status from its done to the next
  // one. A release with release_err ends with the error status high and keeps
  // back the pointers of the first page, and no later state may take that
  // status for its own.
  logic apply_fail;
  logic ring_err_on_apply;
  logic release_err;

  // A held run stops after its returns, or after hold_after returns of a
  // release, until the hold ends or the cluster clears it. err_on_final
  // fails the three writes of the final apply superblock.
  logic hold_apply;
  logic hold_release;
  int   hold_after;
  logic run_held;
  logic run_cleared;
  logic err_on_final;

  always @(posedge clk) if (clear) run_cleared = 1'b1;

  initial begin
    apply_done = 1'b0;
    apply_mram_err = 1'b0;
    apply_lost = 1'b0;
    forever begin
      int g;
      int n;
      @(posedge clk);
      #1;
      if (!(rst_n && apply_start)) continue;
      run_cleared = 1'b0;
      if (apply_return_only) begin
        n_release++;
        g = -1;
        if (rel_q.size() != 0 && int'(apply_entry.last_gen) == rel_q[0].gen) begin
          g = rel_q[0].id;
          void'(rel_q.pop_front());
        end else if (drop_valid && int'(apply_entry.last_gen) == drop_ent.gen) begin
          g = drop_ent.id;
          drop_valid = 1'b0;
        end else begin
          fail("release of an entry that no restore or rollback dropped");
        end
        n = 0;
        if (g >= 0) begin
          foreach (tr_lines[g][i])
          if (tr_ptr[g].exists(tr_lines[g][i]) && tr_ptr[g][tr_lines[g][i]] != 0 &&
              !(release_err && tr_lines[g][i] < 64)) begin
            if (hold_release && n == hold_after) begin
              run_held = 1'b1;
              while (hold_release && !run_cleared) step();
              run_held = 1'b0;
            end
            if (run_cleared) break;
            give_back(tr_ptr[g][tr_lines[g][i]]);
            n++;
          end
        end
        if (run_cleared) continue;
        repeat (urand(1, 20)) @(posedge clk);
        #1;
        apply_done = 1'b1;
        apply_mram_err = release_err;
        @(posedge clk);
        #1;
        apply_done = 1'b0;
        continue;
      end
      if (ring_err_on_apply) err_ring_writes = 1;
      g = int'(apply_entry.last_gen);
      if (exp_chain.size() == 0 || g != exp_chain[0].gen || !exp_mark)
        fail("apply started without a marked entry 0");
      if (apply_base_valid != exp_base_valid || apply_base_area != exp_base_area)
        fail("apply base fields differ from the model");
      g = exp_chain[0].id;
      foreach (tr_lines[g][i])
      if (tr_ptr[g].exists(tr_lines[g][i]) && tr_ptr[g][tr_lines[g][i]] != 0)
        give_back(tr_ptr[g][tr_lines[g][i]]);
      if (hold_apply) begin
        run_held = 1'b1;
        while (hold_apply && !run_cleared) step();
        run_held = 1'b0;
      end
      if (run_cleared) continue;
      if (err_on_final) begin
        err_sb_writes = 3;
        err_on_final  = 1'b0;
      end
      repeat (urand(1, 20)) @(posedge clk);
      #1;
      apply_done = 1'b1;
      apply_mram_err = apply_fail;
      @(posedge clk);
      #1;
      apply_done = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // REDO_STATUS busy bits
  // ---------------------------------------------------------------------------
  // A running job shows its own bit. Committing starts at the end of the copy,
  // so it stays low while a copy runs in an open window. A run with no abort
  // has no fold, pending or running.
  logic status_check;
  logic no_fold_run;
  int   status_cycles;

  always @(posedge clk) begin
    #2;
    if (rst_n && status_check && job_held) begin
      status_cycles++;
      case (held_mode)
        JOB_COPY: begin
          if (!redo_status[RST_COPYING]) fail("copy running without the copying bit");
          if (!fwd_done && redo_status[RST_COMMITTING])
            fail("committing bit while a copy runs in the open window");
        end
        JOB_FOLD, JOB_FOLD_FREE:
          if (!redo_status[RST_FOLDING]) fail("fold running without the folding bit");
        JOB_CAPTURE:
          if (!redo_status[RST_CAPTURE]) fail("capture running without the capture bit");
        default: ;
      endcase
    end
    if (rst_n && status_check && no_fold_run && redo_status[RST_FOLDING])
      fail("folding bit in a run with no fold");
  end

  // ---------------------------------------------------------------------------
  // Scheduler
  // ---------------------------------------------------------------------------

  task automatic wait_quiet();
    int quiet;
    quiet = 0;
    while (quiet < 4) begin
      @(posedge clk);
      #1;
      quiet = (!hold_commit && !hold_job) ? quiet + 1 : 0;
      if (force_redo) quiet = 4;
    end
  endtask

  // Boundary into cur_gen + 1 with T(cur_gen) built from n lines
  task automatic boundary(int n_next, logic valid_prev);
    wait_quiet();
    prev_valid = valid_prev;
    prev_slot = slot_t'(slot_of(cur_gen));
    prev_gen = gen_t'(cur_gen);
    prev_ints = node_t'(tr_ints[cur_gen]);
    prev_leaves = node_t'(tr_leaves[cur_gen]);
    cur_gen++;
    gen = gen_t'(cur_gen);
    redo_boundary = 1'b1;
    flush_gap = urand(1, 12);
    mid = (urand(0, 3) == 0);
    @(posedge clk);
    #1;
    redo_boundary = 1'b0;
    build_trie(cur_gen, n_next);
    if (!mid) begin
      repeat (urand(1, 60)) @(posedge clk);
      #1;
      mid = 1'b1;
    end
    @(posedge clk);
    #1;
    mid = 1'b0;
  endtask

  task automatic step();
    @(posedge clk);
    #1;
  endtask

  task automatic wait_settled();
    int quiet;
    quiet = 0;
    while (quiet < 50) begin
      @(posedge clk);
      #1;
      quiet = (idle && !hold_commit && !hold_job) ? quiet + 1 : 0;
    end
  endtask

  // Start from reset: scan, format, two superblocks, capture
  task automatic do_start();
    int len;
    sb_first_seq = current_seq(len) + 1;
    sb_expect_first = 1'b1;
    sb_prev_valid = 1'b0;
    exp_chain.delete();
    exp_secs = 0;
    exp_mins = 0;
    cons_pend = 1'b0;
    exp_base_valid = 1'b0;
    exp_base_area = 1'b0;
    exp_base_gen = 0;
    exp_mark = 1'b0;
    exp_commit_valid = 1'b0;
    good_valid[0] = 1'b0;
    good_valid[1] = 1'b0;
    good_seq[0] = 0;
    good_seq[1] = 0;
    good_arenas[0].delete();
    good_arenas[1].delete();
    alloc_pos = 0;
    committed_pos = 0;
    took = 0;
    tail_pos = pool_lines - 1;
    enable = 1'b1;
    start = 1'b1;
    step();
    start = 1'b0;
    while (!start_done && !start_fail) begin
      @(posedge clk);
      #1;
    end
    if (start_fail) fail("start failed");
    wait_settled();
    if (jobs[int'(JOB_CAPTURE)] == 0) fail("no capture after start");
  endtask

  // ---------------------------------------------------------------------------
  // Resume from a restored superblock
  // ---------------------------------------------------------------------------
  // Ring position of place index k, the inverse of place_fpos below one lap
  function automatic int fpos_place(logic [31:0] pos);
    return int'(pos[30:4]) * RING_PTRS + int'(pos[3:0]);
  endfunction

  function automatic logic [127:0] sb_crc_beat(logic [2047:0] img);
    logic [31:0] c;
    c = 32'hFFFF_FFFF;
    for (int k = 0; k < 16; k++) c = crc_beat(c, (k == 15) ? {32'd0, img[128*k+:96]} : img[128*k+:128]);
    return {c ^ 32'hFFFF_FFFF, img[128*15+:96]};
  endfunction

  // As a restore writes them: the given image with sequence S + 1 in slot s
  // and S + 2 in the other slot, where S is the highest in MRAM. The second
  // is handed to the committer.
  task automatic restore_write(logic [2047:0] img, int s);
    longint seq;
    int     len;
    seq = current_seq(len);
    for (int w = 0; w < 2; w++) begin
      img[63:0] = 64'(seq + 1 + w);
      img[128*15+:128] = sb_crc_beat(img);
      for (int k = 0; k < 16; k++) mram[longint'((w == 0) ? s : 1 - s)*'h100+k] = img[128*k+:128];
    end
    resume_sb = sb_t'(img);
    resume_slot = 1'(1 - s);

    // The restore hands over the places of the tail ring line before the tail
    resume_ring = '0;
    for (int k = 0; k < int'(img[128+32+:4]); k++)
      resume_ring[k] = mptr_t'(mram_rd(longint'(ring_base) + 64 * longint'(img[128+36+:27]) + 16 * (k / 4)) >> (32 * (k % 4)));

    exp_secs = int'(img[128*4+32+:8]);
    exp_mins = int'(img[128*4+40+:8]);
    cons_pend = CONSOL;
    exp_mark = 1'b0;
    exp_commit_valid = 1'b0;
    took = 0;
    taken_pos = tail_pos;
    sb_last_seq = seq + 2;
    sb_last_slot = 1 - s;
    sb_last_err = 1'b0;
    sb_prev_valid = 1'b0;
    for (int w = 0; w < 2; w++) begin
      good_valid[w] = 1'b1;
      good_seq[w] = (w == s) ? seq + 1 : seq + 2;
      good_tail[w] = img[128+32+:32];
      good_tail_pos[w] = tail_pos;
      good_arenas[w].delete();
      for (int i = 0; i < exp_chain.size(); i++) good_arenas[w].push_back(exp_chain[i].arena);
    end

    if (!idle) fail("committer not idle before the resume");
    resume = 1'b1;
    step();
    resume = 1'b0;
    step();
  endtask

  // Restore to the chain of commit n. The newest drop entries of that chain
  // can be left out of the restored prefix, and they are then released. A
  // source superblock that held only src_len entries hands over nothing
  // above them.
  task automatic restore_to(int n, int s, int drop = 0, int src_len = -1);
    logic [2047:0] img;
    img = hist_img[n];
    img[128*4+6+:3] = img[128*4+6+:3] - 3'(drop);
    if (src_len >= 0) begin
      for (int i = src_len; i < CHAIN_MAX; i++) img[128*(5+i)+:128] = '0;
    end
    exp_chain = hist_chain[n];
    rel_q.delete();
    for (int k = 0; k < drop; k++) rel_q.push_front(exp_chain.pop_back());
    release_sbs = (drop != 0) ? 2 : 0;
    alloc_pos = hist_alloc[n];
    committed_pos = hist_alloc[n];
    tail_pos = hist_tail[n];
    restore_write(img, s);
  endtask

  // Restore to the newest superblock in MRAM, whose chain the model holds
  task automatic restore_newest(int s);
    logic [2047:0] img;
    longint        best;
    best = -1;
    for (int w = 0; w < 2; w++) begin
      logic [2047:0] cand;
      for (int k = 0; k < 16; k++) cand[128*k+:128] = mram_rd(longint'(w) * 'h1000 + 16 * k);
      if (cand[128*15+:128] == sb_crc_beat(cand) && longint'(cand[63:0]) > best) begin
        best = longint'(cand[63:0]);
        img = cand;
      end
    end
    if (fpos_place(img[128+32+:32]) != tail_pos % (RING_PTRS * ring_lines))
      fail("newest superblock tail differs from the model");
    rel_q.delete();
    release_sbs = 0;
    alloc_pos = committed_pos;
    restore_write(img, s);
  endtask

  // A restore stops the running committer, which keeps its chain through
  // the clear
  task automatic keep_stop();
    int n;
    stop = 1'b1;
    keep = 1'b1;
    repeat (300) step();
    clear = 1'b1;
    step();
    clear = 1'b0;
    stop  = 1'b0;
    n = 0;
    while (!idle && n < 2000) begin
      step();
      n++;
    end
  endtask

  // The restore failed: the committer goes on from its kept chain, with
  // the tail and sequence of the newest superblock that it took, and makes
  // again every return not published by a superblock
  task automatic keep_resume();
    alloc_pos = committed_pos;
    tail_pos = taken_pos;
    exp_commit_valid = 1'b0;
    sb_last_slot = (good_valid[1] && (!good_valid[0] || good_seq[1] > good_seq[0])) ? 1 : 0;
    sb_last_seq = good_seq[sb_last_slot];
    sb_last_err = 1'b0;
    if (!idle) fail("committer not idle before the resume");
    resume = 1'b1;
    step();
    resume = 1'b0;
    keep = 1'b0;
    step();
  endtask

  // Every pool pointer is exactly once in the free ring between the
  // committed head and the tail, in a chain entry or in an entry still to
  // be released. A ring line that fails its check fails the audit.
  task automatic pool_audit(string when);
    int count[int];
    int bad;
    int line_done;
    bad = 0;
    line_done = -1;
    for (int k = committed_pos; k < tail_pos; k++) begin
      int           line;
      logic [127:0] beat;
      int           p;
      line = (k / RING_PTRS) % ring_lines;
      if (line != line_done) begin
        logic [31:0] c;
        c = 32'hFFFF_FFFF;
        for (int q = 0; q < 4; q++) begin
          beat = mram_rd(longint'(ring_base) + 64 * longint'(line) + 16 * q);
          if (q == 3) beat[127:96] = '0;
          c = crc_beat(c, beat);
        end
        beat = mram_rd(longint'(ring_base) + 64 * longint'(line) + 48);
        if ((c ^ 32'hFFFF_FFFF) != beat[127:96]) fail($sformatf("%s: ring line %0d fails its CRC", when, line));
        line_done = line;
      end
      beat = mram_rd(longint'(ring_base) + 64 * longint'(line) + 16 * ((k % RING_PTRS) / 4));
      p = int'(beat[32*((k%RING_PTRS)%4)+:24]);
      if (p != 0) count[p] = count.exists(p) ? count[p] + 1 : 1;
    end
    foreach (exp_chain[i]) begin
      int id;
      id = exp_chain[i].id;
      foreach (tr_ptr[id][j])
      if (tr_ptr[id][j] != 0) count[tr_ptr[id][j]] = count.exists(tr_ptr[id][j]) ? count[tr_ptr[id][j]] + 1 : 1;
    end
    foreach (rel_q[i]) begin
      int id;
      id = rel_q[i].id;
      foreach (tr_ptr[id][j])
      if (tr_ptr[id][j] != 0) count[tr_ptr[id][j]] = count.exists(tr_ptr[id][j]) ? count[tr_ptr[id][j]] + 1 : 1;
    end
    if (drop_valid) begin
      foreach (tr_ptr[drop_ent.id][j])
      if (tr_ptr[drop_ent.id][j] != 0)
        count[tr_ptr[drop_ent.id][j]] = count.exists(tr_ptr[drop_ent.id][j]) ? count[tr_ptr[drop_ent.id][j]] + 1 : 1;
    end
    for (int p = 1; p < pool_lines; p++) begin
      int c;
      c = count.exists(p) ? count[p] : 0;
      if (c != 1) begin
        if (bad < 4) $display("  %s: pool pointer %0d held %0d times", when, p, c);
        bad++;
      end
    end
    if (bad != 0) fail($sformatf("%s: %0d pool pointers lost or held twice", when, bad));
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic expect_ev(event_e code, int detail, int at_least);
    if (count_ev(code, detail) < at_least)
      fail($sformatf(
           "expected %0d events %s detail %0d, saw %0d",
           at_least,
           code.name(),
           detail,
           count_ev(
               code, detail
           )
           ));
  endtask

  // Rollback crossing and replay: no fold of T(g) may run from the answer
  // to i_rb_done, and one must follow i_rb_done when want_fold is set
  task automatic cross_and_replay(logic want_fold, logic with_overrun);
    int folds;
    int n;
    rb_cross = 1'b1;
    overrun  = with_overrun;
    step();
    rb_cross = 1'b0;
    overrun  = 1'b0;
    n = 0;
    while (!rb_cross_done && n < 20000) begin
      step();
      n++;
    end
    if (!rb_cross_done) begin
      fail("rollback crossing never answered");
      return;
    end
    if (fold_busy) fail("replay allowed while a fold of T(g) runs");
    folds = jobs[int'(JOB_FOLD)] + jobs[int'(JOB_FOLD_FREE)];
    repeat (urand(20, 80)) step();
    if (jobs[int'(JOB_FOLD)] + jobs[int'(JOB_FOLD_FREE)] != folds)
      fail("fold before the replay finished");
    rb_done = 1'b1;
    step();
    rb_done = 1'b0;
    wait_settled();
    if (want_fold && jobs[int'(JOB_FOLD)] + jobs[int'(JOB_FOLD_FREE)] == folds)
      fail("no fold after the replay");
  endtask

  // Boundary whose checkpoint is overrun before the copy starts
  task automatic boundary_overrun_early();
    wait_quiet();
    prev_valid = 1'b1;
    prev_slot = slot_t'(slot_of(cur_gen));
    prev_gen = gen_t'(cur_gen);
    prev_ints = node_t'(tr_ints[cur_gen]);
    prev_leaves = node_t'(tr_leaves[cur_gen]);
    cur_gen++;
    gen = gen_t'(cur_gen);
    redo_boundary = 1'b1;
    flush_gap = urand(1, 12);
    step();
    redo_boundary = 1'b0;
    build_trie(cur_gen, 20);
    repeat (urand(1, 4)) step();
    overrun = 1'b1;
    step();
    overrun = 1'b0;
  endtask

  // After an exhaustion recovery: the applies that the model needs, no more,
  // and every returned line published in both slots
  task automatic check_recovery();
    if (count_ev(EV_POINT_LOST, 2) != exh_need)
      fail($sformatf("%0d recovery applies, expected %0d", count_ev(EV_POINT_LOST, 2), exh_need));
    if (apply_needed()) fail("recovery ended with fewer than P usable places and a chain to apply");
    if (limit_pos() != tail_pos)
      fail($sformatf("limit at place %0d after the recovery, tail at %0d", limit_pos(), tail_pos));
    if (free_places != 32'(tail_pos - committed_pos))
      fail($sformatf("FREE_PLACES %0d after the recovery, expected %0d", free_places,
                     tail_pos - committed_pos));
  endtask

  task automatic run_normal(int gens, int lines);
    for (int k = 0; k < gens; k++) begin
      boundary(urand(lines / 2, lines), 1'b1);
      wait_settled();
    end
  endtask

  initial begin
    rng_state = 32'h1234_5678;
    if ($value$plusargs("SEED=%d", rng_state)) rng_state = rng_state ^ 32'h9E37_79B9;
    if (rng_state == 0) rng_state = 1;
    if (!$value$plusargs("TEST=%s", test)) test = "normal";
    set_layout(test == "dense" || test == "dense_perf");
    verbose = $test$plusargs("VERBOSE");
    lat_max = 40;
    fast = 1'b0;
    copy_first = -1;
    copy_beats = 0;
    copy_last = 0;
    perf_beats = 0;
    perf_cycles = 0;
    arena_open = 0;
    order_nodes = 0;

    cfg = '0;
    cfg.region[0].base = region_base[0];
    cfg.region[0].pages = 24'(region_pages[0]);
    cfg.region[1].base = region_base[1];
    cfg.region[1].pages = 24'(region_pages[1]);
    cfg.meta_base = META_BASE;
    cfg.meta_slot_pages = 24'(slot_pages);
    cfg.meta_int_nodes = 24'(INT_NODES);
    cfg.redo_ratio = 7'd4;
    min_ratio = 2;
    hour_ratio = 2;
    cfg.minute_ratio = 8'(min_ratio);
    cfg.hour_ratio = 8'(hour_ratio);
    next_id = 100000;
    foreach (n_step[k]) n_step[k] = 0;
    err_on_merge = 1'b0;
    err_sb_mark = -1;
    cfg.mram_base_image = base_image;
    cfg.mram_arena_base = arena_base;
    cfg.mram_arena_pages = 18'(arena_pages);
    cfg.mram_ring_base = ring_base;
    cfg.mram_ring_pages = 18'(ring_pages);
    cfg.mram_pool_base = pool_base;
    cfg.mram_pool_lines = 24'(pool_lines);
    cfg.mram_tag_base = tag_base;

    rst_n = 1'b0;
    enable = 1'b0;
    stop = 1'b0;
    clear = 1'b0;
    start = 1'b0;
    resume = 1'b0;
    keep = 1'b0;
    resume_sb = '0;
    resume_slot = 1'b0;
    resume_ring = '0;
    redo_boundary = 1'b0;
    gen = '0;
    mid = 1'b0;
    overrun = 1'b0;
    prev_valid = 1'b0;
    prev_slot = '0;
    prev_gen = '0;
    prev_ints = '0;
    prev_leaves = '0;
    trie_lost = 1'b0;
    rb_cross = 1'b0;
    rb_done = 1'b0;
    err_arena_writes = 0;
    err_sb_writes = 0;
    kill_on_sb = 1'b0;
    killed = 1'b0;
    force_status_valid = 1'b0;
    corrupt_gen = -1;
    apply_fail = 1'b0;
    ring_err_on_apply = 1'b0;
    release_err = 1'b0;
    release_sbs = 0;
    n_release = 0;
    drop_valid = 1'b0;
    taken_pos = 0;
    hold_apply = 1'b0;
    hold_release = 1'b0;
    hold_after = 0;
    run_held = 1'b0;
    run_cleared = 1'b0;
    err_on_final = 1'b0;
    err_ring_writes = 0;
    fwd_exhausted = 1'b0;
    dirty_window = 1'b0;
    flush_gap = 0;
    n_apply_start = 0;
    n_merge_start = 0;
    fold_busy = 1'b0;
    cur_gen = 0;
    sync_gap = 0;
    fwd_done_q = 1'b0;
    errors = 0;
    drop_ok = 1'b1;
    took = 0;
    rec_used = 0;
    rec_limit = 0;
    rec_usable = 0;
    rec_need = 0;
    exh_need = 0;
    status_check = (test == "status");
    no_fold_run = (test == "status");
    status_cycles = 0;

    // Old superblocks from an earlier run, so the scan has something to find
    plant_sb(0, 40);
    build_trie(0, 8);

    repeat (300) @(posedge clk);
    #1;
    rst_n = 1'b1;
    repeat (300) @(posedge clk);
    #1;
    do_start();

    case (test)
      // Commits over several generations, the chain reaches five and applies
      "normal": begin
        run_normal(9, 24);
        if (sb_commits != 9) fail($sformatf("%0d commits, expected 9", sb_commits));
        if (sb_applies < 4) fail($sformatf("%0d applies, expected at least 4", sb_applies));
        expect_ev(EV_REDO_COMMIT, -1, 9);
        expect_ev(EV_BASE_APPLIED, -1, 4);
        if (count_ev(EV_REDO_ABORT, -1) != 0) fail("abort in a clean run");
      end

      // Busy bits of REDO_STATUS over a clean run, with checks above
      "status": begin
        run_normal(6, 24);
        if (sb_commits != 6) fail($sformatf("%0d commits, expected 6", sb_commits));
        if (count_ev(EV_REDO_ABORT, -1) != 0) fail("abort in a clean run");
        if (jobs[int'(JOB_FOLD)] + jobs[int'(JOB_FOLD_FREE)] != 0) fail("fold in a clean run");
        if (status_cycles == 0) fail("no job seen by the status checks");
      end

      // Error response on an arena write
      "node_err": begin
        run_normal(2, 20);
        err_arena_writes = 1;
        boundary(20, 1'b1);
        wait_settled();
        expect_ev(EV_REDO_ABORT, 1, 1);
        if (jobs[int'(JOB_FOLD)] == 0) fail("no fold after an MRAM error");
        if (n_force == 0) fail("no forced redo boundary after an abort");
        alloc_pos = committed_pos;
        run_normal(2, 20);
        if (sb_commits != 4) fail($sformatf("%0d commits, expected 4", sb_commits));
      end

      // Superblock write errors: retries in the same slot
      "sb_err": begin
        run_normal(1, 20);
        err_sb_writes = 2;
        run_normal(2, 20);
        expect_ev(EV_REDO_ABORT, 7, 2);
        if (n_irq_abort < 2) fail("no abort interrupt for a superblock error");
        if (sb_commits != 3) fail($sformatf("%0d commits, expected 3", sb_commits));
      end

      // A sector CRC failure in the build slot during commit
      "bad_sector": begin
        run_normal(1, 20);
        corrupt_gen = cur_gen;
        boundary(20, 1'b1);
        wait_settled();
        expect_ev(EV_REDO_ABORT, 3, 1);
        if (jobs[int'(JOB_CAPTURE)] < 2) fail("no capture after a check failure");
        alloc_pos = committed_pos;
        run_normal(2, 20);
        if (sb_commits != 3) fail($sformatf("%0d commits, expected 3", sb_commits));
      end

      // Pool exhaustion: fold, then applies until P places are free
      "exhaust": begin
        for (int k = 0; k < 6 && count_ev(EV_REDO_ABORT, 2) == 0; k++) begin
          boundary(150, 1'b1);
          wait_settled();
        end
        expect_ev(EV_REDO_ABORT, 2, 1);
        expect_ev(EV_POINT_LOST, 2, 1);
        if (n_irq_point == 0) fail("no point-lost interrupt");
        if (exp_chain.size() != 0 && free_places < protected_lines)
          fail("apply loop stopped early");
        check_recovery();
        alloc_pos = committed_pos;
        run_normal(2, 20);
      end

      // Ring lines that fail their CRC between the committed head and the
      // limit: the allocator finds fewer than P lines although the places
      // reach P, so the recovery applies and then publishes the returns
      "exhaust_bad": begin
        boundary(100, 1'b1);
        wait_settled();
        boundary(100, 1'b1);
        wait_settled();
        boundary(250, 1'b1);
        wait_settled();
        spoil_ring(alloc_pos / RING_PTRS + 6, 14);
        boundary(20, 1'b1);
        while (count_ev(EV_REDO_ABORT, 2) == 0) step();
        boundary(20, 1'b1);
        wait_settled();
        expect_ev(EV_REDO_ABORT, 2, 1);
        expect_ev(EV_RING_LINE_BAD, -1, 14);
        if (exh_need == 0) fail("recovery that needs no apply");
        check_recovery();
        alloc_pos = committed_pos;
        run_normal(1, 20);
        if (sb_commits != 5) fail($sformatf("%0d commits, expected 5", sb_commits));
      end

      // The only chain entry is dropped by a rollback and the superblock that
      // publishes its lines fails three times. The next checkpoint exhausts
      // the pool with an empty chain, and the recovery publishes the lines.
      "exhaust_empty": begin
        int tail_before;
        boundary(150, 1'b1);
        wait_settled();
        rb_cross = 1'b1;
        step();
        rb_cross = 1'b0;
        while (!rb_cross_done) step();
        if (exp_chain.size() != 0) fail("chain not empty after the drop");
        tail_before = tail_pos;
        err_sb_writes = 3;
        rb_done = 1'b1;
        step();
        rb_done = 1'b0;
        wait_settled();
        if (tail_pos == tail_before || limit_pos() == tail_pos)
          fail("no returned line beyond the limit before the exhaustion");
        spoil_ring(alloc_pos / RING_PTRS + 6, 36);
        boundary(20, 1'b1);
        wait_settled();
        expect_ev(EV_REDO_ABORT, 2, 1);
        expect_ev(EV_REDO_ABORT, 7, 3);
        check_recovery();
        alloc_pos = committed_pos;
        run_normal(1, 20);
        if (sb_commits != 2) fail($sformatf("%0d commits, expected 2", sb_commits));
      end

      // Overrun during the copy
      "overrun": begin
        run_normal(1, 20);
        boundary(20, 1'b1);
        while (!redo_status[RST_COPYING]) begin
          @(posedge clk);
          #1;
        end
        overrun = 1'b1;
        step();
        overrun = 1'b0;
        wait_settled();
        expect_ev(EV_REDO_ABORT, 4, 1);
        alloc_pos = committed_pos;
        exp_commit_valid = 1'b0;
        run_normal(1, 20);
        if (sb_commits != 2) fail($sformatf("%0d commits, expected 2", sb_commits));
      end

      // Rollback across the boundary while the checkpoint runs
      "rb_progress": begin
        run_normal(1, 20);
        boundary(20, 1'b1);
        repeat (urand(0, 30)) @(posedge clk);
        #1;
        rb_cross = 1'b1;
        step();
        rb_cross = 1'b0;
        while (!rb_cross_done) begin
          @(posedge clk);
          #1;
        end
        if (jobs[int'(JOB_FOLD)] != 0) fail("fold before the replay finished");
        repeat (50) @(posedge clk);
        #1;
        rb_done = 1'b1;
        step();
        rb_done = 1'b0;
        wait_settled();
        expect_ev(EV_REDO_ABORT, 5, 1);
        if (jobs[int'(JOB_FOLD)] == 0) fail("no fold after the replay");
        alloc_pos = committed_pos;
        exp_commit_valid = 1'b0;
        run_normal(1, 20);
      end

      // Rollback crossing while an abort of another cause is latched
      "rb_abort": begin
        run_normal(1, 20);
        boundary(20, 1'b1);
        while (!redo_status[RST_COPYING]) step();
        overrun = 1'b1;
        step();
        overrun = 1'b0;
        repeat (3) step();
        cross_and_replay(1'b1, 1'b0);
        expect_ev(EV_REDO_ABORT, 4, 1);
        alloc_pos = committed_pos;
        exp_commit_valid = 1'b0;
        run_normal(1, 20);
        if (sb_commits != 2) fail($sformatf("%0d commits, expected 2", sb_commits));
      end

      // Rollback crossing in the same cycle as another abort cause
      "rb_same": begin
        run_normal(1, 20);
        boundary(20, 1'b1);
        while (!redo_status[RST_COPYING]) step();
        cross_and_replay(1'b1, 1'b1);
        expect_ev(EV_REDO_ABORT, 4, 1);
        alloc_pos = committed_pos;
        exp_commit_valid = 1'b0;
        run_normal(1, 20);
        if (sb_commits != 2) fail($sformatf("%0d commits, expected 2", sb_commits));
      end

      // Rollback crossing right after an apply error halts the redo path
      "rb_halted": begin
        apply_fail = 1'b1;
        run_normal(4, 20);
        boundary(20, 1'b1);
        @(negedge clk);
        while (!(apply_done && apply_mram_err)) @(negedge clk);
        step();
        cross_and_replay(1'b0, 1'b0);
        expect_ev(EV_REDO_ABORT, 1, 1);
      end

      // Rollback crossing while the fold of an aborted T(g) runs
      "rb_fold": begin
        int folds;
        run_normal(1, 20);
        folds = jobs[int'(JOB_FOLD)];
        boundary_overrun_early();
        while (jobs[int'(JOB_FOLD)] == folds) step();
        cross_and_replay(1'b1, 1'b0);
        expect_ev(EV_REDO_ABORT, 4, 1);
        alloc_pos = committed_pos;
        exp_commit_valid = 1'b0;
        run_normal(1, 20);
        if (sb_commits != 2) fail($sformatf("%0d commits, expected 2", sb_commits));
      end

      // Forwards keep the previous trie unsynced for the whole window
      "fwd_dirty": begin
        dirty_window = 1'b1;
        run_normal(3, 20);
        if (sb_commits != 3) fail($sformatf("%0d commits, expected 3", sb_commits));
        if (count_ev(EV_REDO_ABORT, -1) != 0) fail("abort with forwards in the window");
      end

      // A forward that meets exhaustion outside a checkpoint is not an abort
      "fwd_exh_idle": begin
        run_normal(1, 20);
        fwd_exhausted = 1'b1;
        step();
        fwd_exhausted = 1'b0;
        wait_settled();
        if (count_ev(EV_REDO_ABORT, -1) != 0) fail("abort outside a checkpoint");
        run_normal(1, 20);
        if (sb_commits != 2) fail($sformatf("%0d commits, expected 2", sb_commits));
      end

      // Ring write error while an apply returns entry 0's lines
      "ring_err": begin
        int writes;
        ring_err_on_apply = 1'b1;
        run_normal(5, 20);
        expect_ev(EV_REDO_ABORT, 1, 1);
        if (sb_applies != 0) fail("tail past a failed ring write was published");
        writes = sb_writes;
        ring_err_on_apply = 1'b0;
        run_normal(2, 20);
        if (sb_writes != writes) fail("superblock written after a failed ring write");
      end

      // Three superblock errors on the commit that fills the chain
      "sb_stop": begin
        int writes;
        run_normal(4, 20);
        writes = sb_writes;
        err_sb_writes = 3;
        boundary(20, 1'b1);
        wait_settled();
        if (sb_writes != writes + 3)
          fail($sformatf("%0d superblocks after three errors, expected 3", sb_writes - writes));
        if (n_apply_start != 0) fail("apply started without its marked superblock");
        run_normal(2, 20);
        if (sb_applies == 0) fail("no apply once superblocks were issued again");
      end

      // Rollback across the boundary after the commit
      "rb_committed": begin
        run_normal(2, 20);
        rb_cross = 1'b1;
        step();
        rb_cross = 1'b0;
        while (!rb_cross_done) begin
          @(posedge clk);
          #1;
        end
        if (sb_drops != 1) fail("no drop superblock before rb_cross_done");
        if (!(good_seq[0] == sb_last_seq || good_seq[1] == sb_last_seq) || sb_last_err)
          fail("drop superblock not complete");
        if (exp_chain.size() != 1) fail("dropped trie still in the chain");
        rb_done = 1'b1;
        step();
        rb_done = 1'b0;
        wait_settled();
        if (jobs[int'(JOB_FOLD_FREE)] != 1) fail("no FOLD_FREE after the replay");
        run_normal(2, 20);
      end

      // Lost trie during the checkpoint, capture after its boundary
      "lost": begin
        run_normal(1, 20);
        boundary(20, 1'b1);
        repeat (urand(0, 40)) @(posedge clk);
        #1;
        trie_lost = 1'b1;
        step();
        trie_lost = 1'b0;
        wait_settled();
        expect_ev(EV_REDO_ABORT, 6, 1);
        if (jobs[int'(JOB_FOLD)] != 0) fail("fold after a lost trie");
        alloc_pos = committed_pos;
        exp_commit_valid = 1'b0;
        boundary(20, 1'b0);
        wait_settled();
        if (jobs[int'(JOB_CAPTURE)] < 2) fail("no capture after the lost trie's boundary");
        run_normal(2, 20);
        if (sb_commits != 3) fail($sformatf("%0d commits, expected 3", sb_commits));
      end

      // Power loss between the arena writes and the superblock
      "reset": begin
        longint seq_before;
        int     len_before;
        int     len_after;
        run_normal(2, 20);
        seq_before = current_seq(len_before);
        kill_on_sb = 1'b1;
        boundary(20, 1'b1);
        while (!killed) begin
          @(posedge clk);
          #1;
        end
        rst_n = 1'b0;
        enable = 1'b0;
        kill_on_sb = 1'b0;
        repeat (300) @(posedge clk);
        killed = 1'b0;
        #1;
        if (current_seq(len_after) != seq_before || len_after != len_before)
          fail("the superblock from before the power loss is no longer current");
        rst_n = 1'b1;
        repeat (300) @(posedge clk);
        #1;
        cur_gen++;
        build_trie(cur_gen, 10);
        do_start();
        run_normal(1, 20);
      end

      // Stop during the copy or the node moves: the controller freezes with
      // its busy bits, writes no superblock, logs nothing and starts again
      "stop_copy", "stop_commit": begin
        logic [15:0] frozen;
        int          writes;
        int          events;
        run_normal(1, 20);
        boundary(20, 1'b1);
        if (test == "stop_copy") while (!redo_status[RST_COPYING]) step();
        else while (!redo_status[RST_COMMITTING]) step();
        stop = 1'b1;
        step();
        frozen = redo_status;
        writes = sb_writes;
        events = ev_q.size();
        repeat (2000) begin
          step();
          if (redo_status != frozen)
            fail($sformatf("REDO_STATUS %h during the stop, %h before", redo_status, frozen));
        end
        if (frozen[11:6] == '0) fail("no busy bit during the stop");
        if (sb_writes != writes) fail("superblock written during the stop");
        if (ev_q.size() != events) fail("event logged during the stop");
        enable = 1'b0;
        clear  = 1'b1;
        step();
        stop  = 1'b0;
        clear = 1'b0;
        step();
        if (redo_status[11:6] != '0) fail($sformatf("busy bits %b after the stop", redo_status[11:6]));
        if (hold_job || hold_commit) fail("boundary held after the stop");

        // The node mover sweeps its RAMs again after the clear, which takes
        // up to 256 cycles. A start need not wait for it, so stop_copy
        // starts at once.
        if (test == "stop_commit") begin
          int n;
          n = 0;
          while (!idle && n < 256) begin
            step();
            n++;
          end
          if (!idle || hold_job || hold_commit)
            fail($sformatf("controller not idle 256 cycles after the stop: idle %b hold %b%b",
                           idle, hold_job, hold_commit));
        end
        if (ev_q.size() != events) fail("event logged at the end of the stop");
        cur_gen++;
        build_trie(cur_gen, 10);
        do_start();
        run_normal(1, 20);
        if (sb_commits < 2) fail($sformatf("%0d commits, expected at least 2", sb_commits));
      end

      // Apply with an MRAM error: the marked superblock stays current
      "apply_err": begin
        int writes;
        apply_fail = 1'b1;
        run_normal(5, 20);
        expect_ev(EV_REDO_ABORT, 1, 1);
        if (sb_applies != 0 || !exp_mark) fail("apply with an error was published");
        writes = sb_writes;
        run_normal(2, 20);
        if (sb_writes != writes) fail("superblock written after a failed apply");
        if (jobs[int'(JOB_COPY)] != 5) fail("checkpoint started after a failed apply");
      end

      // Copier statuses MRAM_ERR and NODE_BAD
      "copy_status": begin
        run_normal(1, 20);
        force_status = COPY_MRAM_ERR;
        force_status_valid = 1'b1;
        boundary(20, 1'b1);
        wait_settled();
        expect_ev(EV_REDO_ABORT, 1, 1);
        force_status = COPY_NODE_BAD;
        force_status_valid = 1'b1;
        boundary(20, 1'b1);
        wait_settled();
        expect_ev(EV_REDO_ABORT, 3, 1);
        if (jobs[int'(JOB_CAPTURE)] < 2) fail("no capture after NODE_BAD");
        run_normal(2, 20);
        if (sb_commits != 3) fail($sformatf("%0d commits, expected 3", sb_commits));
      end

      // Node copy rate at latency 40 with no backpressure
      "perf": begin
        fast = 1'b1;
        run_normal(4, 120);
        $display("rate: node copy %0d arena beats in %0d cycles, %0.2f beats per cycle",
                 perf_beats, perf_cycles, real'(perf_beats) / real'(perf_cycles));
      end

      // Dense tries with random latency and backpressure
      "dense": begin
        run_normal(4, 128);
        if (sb_commits != 4) fail($sformatf("%0d commits, expected 4", sb_commits));
        if (order_nodes < 4 * 71) fail("dense tries smaller than expected");
      end

      // Node copy rate on dense tries at latency 40 with no backpressure
      "dense_perf": begin
        fast = 1'b1;
        run_normal(4, 128);
        $display("rate: dense node copy %0d arena beats in %0d cycles, %0.2f beats per cycle",
                 perf_beats, perf_cycles, real'(perf_beats) / real'(perf_cycles));
      end

      // Consolidation: every step of the chain model runs
      "consol": begin
        run_normal(16, 24);
        if (sb_commits != 16) fail($sformatf("%0d commits, expected 16", sb_commits));
        for (int k = 1; k < 8; k++)
        if (n_step[k] == 0 && k != 6) fail($sformatf("step %0d never ran", k));
        if (sb_applies == 0) fail("no hour applied");
        if (count_ev(EV_REDO_ABORT, -1) != 0) fail("abort in a clean run");
        check_lost();
        if (exp_lost_addr.size() != 0) fail("lost lines in a clean run");
      end

      // Consolidation with failing line tags: lost marks, events and folds
      "consol_lost": begin
        run_normal(3, 24);
        corrupt_tags(3);
        run_normal(10, 24);
        wait_settled();
        check_lost();
        if (exp_lost_addr.size() == 0) fail("no line lost after tag corruption");
        if (count_ev(EV_REDO_ABORT, -1) != 0) fail("abort after a lost line");
      end

      // Write error during a merge: halt with the commit superblock current
      "consol_err": begin
        run_normal(2, 24);
        err_on_merge = 1'b1;
        run_normal(3, 24);
        wait_settled();
        if (err_sb_mark < 0) fail("no merge started");
        expect_ev(EV_REDO_ABORT, 1, 1);
        if (sb_writes != err_sb_mark)
          fail($sformatf("%0d superblocks after the merge error", sb_writes - err_sb_mark));
        if (hold_job || hold_commit) fail("halted controller holds the boundary");
      end

      // Restore to the chain of the second of three commits, then commit on
      // it: sequence and slot follow the restored superblock, the chain
      // grows from the restored one and allocation resumes at its head. With
      // the consolidator the first superblock after the resume is a step on
      // the restored chain, which the superblock checker follows.
      "resume": begin
        logic   [127:0] img  [16];
        longint         seq;
        int             slot;
        int             len;
        int             commits;
        run_normal(3, 20);
        restore_to(2, urand(0, 1));
        seq = sb_last_seq;
        slot = sb_last_slot;
        if (sb_seq != 64'(seq) || redo_status[RST_SB_SLOT] != 1'(slot) ||
            redo_status[RST_CHAIN_LSB+:3] != 3'(exp_chain.size()))
          fail("status does not show the restored superblock");
        commits = sb_commits;
        run_normal(1, 20);
        if (sb_commits != commits + 1) fail("no commit after the resume");
        // The checker has followed the sequence and slot of every superblock
        // since the resume. Without the consolidator the commit is the only
        // one, so it is decoded here once more.
        if (!CONSOL) begin
          for (int k = 0; k < 16; k++) img[k] = mram_rd(longint'(1 - slot) * 'h1000 + 16 * k);
          if (longint'(img[0][63:0]) != seq + 1)
            fail($sformatf("superblock after the resume has sequence %0d in slot %0d, expected %0d",
                           img[0][63:0], 1 - slot, seq + 1));
          len = int'(img[4][8:6]);
          if (len != hist_chain[2].size() + 1 || !chain_equal(img, len))
            fail("chain after the resume does not extend the restored one");
          for (int i = 0; i < hist_chain[2].size(); i++) begin
            ent_rec_t e;
            e = decode_ent(img[5+i]);
            if (e.gen != hist_chain[2][i].gen || e.arena != hist_chain[2][i].arena)
              fail($sformatf("restored entry %0d changed by the commit", i));
          end
          if (fpos_place(img[1][31:0]) <= hist_alloc[2] || fpos_place(img[1][31:0]) != alloc_pos)
            fail("head after the resume does not continue from the restored head");
          if (img[1][63:32] != hist_img[2][128+32+:32]) fail("tail after the resume moved");
        end
        run_normal(3, 20);
        if (count_ev(EV_REDO_ABORT, -1) != 0) fail("abort after the resume");
        if (!CONSOL && sb_applies == 0) fail("no apply on the resumed chain");
      end

      // Restore to the third of three commits with its newest entry left out,
      // whose release meets a read error. The engine's status of the release
      // stays up, and the merges and applies after it must not take it for
      // their own: checkpoints go on with no abort.
      "release": begin
        int commits;
        int merges;
        run_normal(3, 20);
        release_err = 1'b1;
        restore_to(3, urand(0, 1), 1);
        wait_settled();
        if (n_release != 1) fail($sformatf("%0d releases, expected 1", n_release));
        if (release_sbs != 0) fail($sformatf("%0d release superblocks missing", release_sbs));
        if (!apply_mram_err) fail("release status not held");
        commits = sb_commits;
        merges = n_merge_start;
        run_normal(4, 20);
        if (sb_commits != commits + 4)
          fail($sformatf("%0d commits after the release, expected 4", sb_commits - commits));
        if (count_ev(EV_REDO_ABORT, -1) != 0) fail("abort after the release");
        if (CONSOL && n_merge_start == merges) fail("no merge after the release");
        if (!CONSOL && sb_applies == 0) fail("no apply after the release");
      end

      // Restore to the second of three commits, then checkpoints larger
      // than the restored free list: the resumed committer aborts on
      // exhaustion, applies restored entries until P places are free and
      // commits again on the next boundaries
      "resume_exhaust": begin
        int commits;
        run_normal(3, 20);
        restore_to(2, urand(0, 1));
        for (int k = 0; k < 6 && count_ev(EV_REDO_ABORT, 2) == 0; k++) begin
          boundary(150, 1'b1);
          wait_settled();
        end
        expect_ev(EV_REDO_ABORT, 2, 1);
        expect_ev(EV_POINT_LOST, 2, 1);
        if (exp_chain.size() != 0 && free_places < protected_lines)
          fail("apply loop stopped early on the resumed chain");
        check_recovery();
        alloc_pos = committed_pos;
        commits = sb_commits;
        run_normal(2, 20);
        if (sb_commits != commits + 2)
          fail($sformatf("%0d commits after the exhaustion on the resumed chain, expected 2",
                         sb_commits - commits));
      end

      // A failed restore stops the apply of entry 0 after its returns have
      // filled the tail ring line of the mark superblock. The committer goes
      // on from the kept chain and applies entry 0 again from that tail.
      "keep_apply": begin
        int n;
        run_normal(4, 30);
        hold_apply = 1'b1;
        boundary(30, 1'b1);
        n = 0;
        while (!run_held && n < 200000) begin
          step();
          n++;
        end
        if (!run_held) fail("no apply held");
        if ((taken_pos % RING_PTRS) == 0 || (tail_pos / RING_PTRS) == (taken_pos / RING_PTRS))
          fail("the apply did not fill the tail ring line of the mark superblock");
        keep_stop();
        hold_apply = 1'b0;
        keep_resume();
        run_normal(3, 30);
        if (sb_applies < 2) fail($sformatf("%0d applies after the resume, expected 2", sb_applies));
        pool_audit("after the apply ran again");
      end

      // The final apply superblock fails three times, then a failed restore
      // stops the committer. It goes on from the chain without entry 0 and
      // must keep the lines that the apply returned.
      "keep_final": begin
        int n;
        run_normal(4, 30);
        err_on_final = 1'b1;
        boundary(30, 1'b1);
        n = 0;
        while ((err_on_final || err_sb_writes != 0) && n < 200000) begin
          step();
          n++;
        end
        repeat (200) step();
        if (!sb_last_err) fail("final apply superblock did not fail");
        keep_stop();
        keep_resume();
        run_normal(3, 30);
        pool_audit("after the resume from a failed final superblock");
      end

      // A restore leaves two entries out, and their release is interrupted
      // twice: by a failed restore, then by a good restore that also drops
      // an entry of its own. Every entry is released once in the end.
      "release_again": begin
        ent_rec_t pend[$];
        int       len;
        int       n;
        run_normal(4, 20);
        len = hist_chain[4].size();
        if (len < 3) fail($sformatf("chain of %0d entries, expected at least 3", len));
        for (int i = 2; i < len; i++) pend.push_back(hist_chain[4][i]);
        hold_release = 1'b1;
        hold_after = 3;
        restore_to(4, urand(0, 1), len - 2);
        for (int pass = 0; pass < 2; pass++) begin
          n = 0;
          while (!run_held && n < 200000) begin
            step();
            n++;
          end
          if (!run_held) fail("no release held");
          keep_stop();
          if (pass == 0) begin
            rel_q = pend;
            release_sbs = 2;
            keep_resume();
          end
        end
        hold_release = 1'b0;
        keep = 1'b0;
        restore_to(4, urand(0, 1), len - 1, 2);
        wait_settled();
        if (rel_q.size() != 0) fail($sformatf("%0d dropped entries never released", rel_q.size()));
        if (release_sbs != 0) fail($sformatf("%0d release superblocks missing", release_sbs));
        pool_audit("after the releases");
        run_normal(2, 20);
        pool_audit("after two commits on the restored chain");
      end

      // A restore takes the place of the replay after a rollback dropped the
      // committed T(g). Its lines are released from its arena.
      "drop_restore": begin
        run_normal(2, 20);
        rb_cross = 1'b1;
        step();
        rb_cross = 1'b0;
        while (!rb_cross_done) step();
        if (!drop_valid) fail("no drop superblock");
        keep_stop();
        keep = 1'b0;
        restore_newest(urand(0, 1));
        wait_settled();
        if (drop_valid) fail("dropped trie not released after the restore");
        if (jobs[int'(JOB_FOLD_FREE)] != 0) fail("FOLD_FREE after the restore");
        pool_audit("after the release of the dropped trie");
        run_normal(2, 20);
        pool_audit("after two commits on the restored chain");
      end

      // A lost trie comes before the FOLD_FREE of a dropped T(g), whose lines
      // are then released from its arena
      "drop_lost": begin
        run_normal(2, 20);
        rb_cross = 1'b1;
        step();
        rb_cross = 1'b0;
        while (!rb_cross_done) step();
        if (!drop_valid) fail("no drop superblock");
        trie_lost = 1'b1;
        step();
        trie_lost = 1'b0;
        rb_done = 1'b1;
        step();
        rb_done = 1'b0;
        wait_settled();
        if (drop_valid) fail("dropped trie not released after the lost trie");
        if (jobs[int'(JOB_FOLD_FREE)] != 0) fail("FOLD_FREE after the lost trie");
        alloc_pos = committed_pos;
        exp_commit_valid = 1'b0;
        boundary(20, 1'b0);
        wait_settled();
        run_normal(2, 20);
        pool_audit("after the release of the dropped trie");
      end

      default: fail($sformatf("unknown test %s", test));
    endcase

    wait_settled();
    if (n_cnt_commit != count_ev(EV_REDO_COMMIT, -1) || n_irq_commit != n_cnt_commit)
      fail("commit counter, interrupt and events disagree");
    if (errors == 0) begin
      $display("PASS: tb_commit %s, %0d superblocks, %0d commits, %0d applies, %s", test,
               sb_writes, sb_commits, sb_applies, $sformatf("%0d nodes in order, %0d cycles",
                                                            order_nodes, cyc));
      $finish;
    end else begin
      $display("FAIL: tb_commit %s, %0d errors", test, errors);
      $fatal(1);
    end
  end

endmodule
