// =============================================================================
// tb_copier.sv : unit testbench for the redo copier
// =============================================================================

`timescale 1ns / 1ps

module tb_copier;
  import fj_cpr_pkg::*;
  import fj_copier_pkg::*;

  localparam int WATCHDOG = 3_000_000;
  localparam logic [23:0] META_BASE = 24'h00_0100;
  localparam logic [23:0] SLOT_PAGES = 24'd64;
  localparam logic [23:0] INT_NODES = 24'd64;
  localparam ma_t POOL_BASE = 30'h0100_0000;
  localparam ma_t TAG_BASE = 30'h0200_0000;
  localparam int MAX_LEAVES = 380;
  localparam int MAX_INTS = 63;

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

  function automatic int rnd_range(input int lo, input int hi);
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

  // Nothing is offered while in reset or in the cycles right after it
  task automatic check_reset_quiet(input string when);
    if (job_done || claim_valid || drop_valid || pclaim_valid || fold_valid || ret_valid ||
        dram_ar_valid || mram_aw_valid || mram_w_valid || cnt_copied)
      fail($sformatf("output valid %s", when));
  endtask

  // ---------------------------------------------------------------------------
  // CRC-32C and line contents
  // ---------------------------------------------------------------------------
  // Bytewise reflected CRC-32C, written out here so that it shares no code
  // with the design.
  function automatic logic [31:0] crc_add(input logic [31:0] c_in, input logic [7:0] byte_v);
    logic [31:0] c;
    c = c_in ^ {24'd0, byte_v};
    for (int j = 0; j < 8; j++) begin
      if (c[0]) c = (c >> 1) ^ 32'h82F6_3B78;
      else c = c >> 1;
    end
    return c;
  endfunction

  function automatic logic [31:0] crc_sector(input logic [95:0] payload, input logic [31:0] pos);
    logic [31:0] c;
    c = 32'hFFFF_FFFF;
    for (int i = 0; i < 12; i++) c = crc_add(c, payload[8*i+:8]);
    for (int i = 0; i < 4; i++) c = crc_add(c, pos[8*i+:8]);
    return ~c;
  endfunction

  function automatic logic [31:0] crc_tag(input logic [511:0] data, input logic [127:0] tag);
    logic [31:0] c;
    c = 32'hFFFF_FFFF;
    for (int i = 0; i < 64; i++) c = crc_add(c, data[8*i+:8]);
    for (int i = 0; i < 12; i++) c = crc_add(c, tag[8*i+:8]);
    for (int i = 0; i < 4; i++) c = crc_add(c, 8'h00);
    return ~c;
  endfunction

  function automatic logic [31:0] crc_check_string();
    logic [31:0] c;
    c = 32'hFFFF_FFFF;
    for (int i = 0; i < 9; i++) c = crc_add(c, 8'h31 + 8'(i));
    return ~c;
  endfunction

  function automatic logic [127:0] line_beat(input logic [31:0] beat_addr);
    logic [127:0] b;
    for (int k = 0; k < 4; k++) begin
      b[32*k+:32] = (beat_addr * 32'h9E37_79B1) ^ (32'h85EB_CA6B * (k + 3)) ^
          {beat_addr[15:0], beat_addr[31:16]};
    end
    return b;
  endfunction

  // ---------------------------------------------------------------------------
  // Memories
  // ---------------------------------------------------------------------------
  // Both are kept by 16-byte beat address. DRAM beats not written hold the
  // line pattern above.
  logic [127:0] dram[logic [31:0]];
  logic [127:0] mram[logic [31:0]];

  function automatic logic [127:0] dram_read(input logic [31:0] beat_addr);
    if (dram.exists(beat_addr)) return dram[beat_addr];
    return line_beat(beat_addr);
  endfunction

  function automatic logic [511:0] dram_line(input line_t line);
    logic [511:0] d;
    for (int b = 0; b < 4; b++) d[128*b+:128] = dram_read({line, 2'(b)});
    return d;
  endfunction

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  cfg_t cfg;

  task automatic set_cfg();
    cfg = '0;
    cfg.meta_base = META_BASE;
    cfg.meta_slot_pages = SLOT_PAGES;
    cfg.meta_int_nodes = INT_NODES;
    cfg.mram_pool_base = POOL_BASE;
    cfg.mram_tag_base = TAG_BASE;
    cfg.mram_pool_lines = 24'h10_0000;
    cfg.region[0] = {24'h00_40F0, 24'd300};
    cfg.region[1] = {24'h12_3400, 24'd40};
    cfg.region[2] = {24'h00_0000, 24'd0};
    cfg.region[3] = {24'hAB_0007, 24'd3};
  endtask

  // ---------------------------------------------------------------------------
  // Trie generator
  // ---------------------------------------------------------------------------
  // The trie of the job is kept here per line: valid entries with their
  // stored pointer. Nodes take random numbers so that the walk order differs
  // from the node order.
  typedef struct packed {
    bit    valid;
    mptr_t ptr;
  } ent_t;

  ent_t  trie_ent                 [line_t];
  page_t trie_pages               [     $];
  int    l1_num                   [logic    [ 7:0]];
  int    l2_num                   [logic    [15:0]];
  int    leaf_num                 [page_t];
  int    int_count;
  int    leaf_count;
  bit    forwarded                [line_t];
  mptr_t preset_ptr = 24'h08_0000;

  function automatic logic [31:0] slot_beat(input int slot, input int byte_off);
    logic [35:0] a;
    a = {META_BASE + 24'(slot) * SLOT_PAGES, 12'h000} + 36'(byte_off);
    return a[35:4];
  endfunction

  function automatic logic [31:0] int_beat(input int slot, input int node, input int sector);
    return slot_beat(slot, node * 1024 + sector * 16);
  endfunction

  function automatic logic [31:0] leaf_beat(input int slot, input int node, input int sector);
    return slot_beat(slot, int'(INT_NODES) * 1024 + node * 512 + sector * 16);
  endfunction

  function automatic logic [127:0] make_sector(input logic [95:0] payload, input logic [1:0] pool,
                                               input int node, input int sector);
    logic [31:0] pos;
    pos = {pool, 24'(node), 6'(sector)};
    return {crc_sector(payload, pos), payload};
  endfunction

  task automatic shuffle(inout int arr[$]);
    for (int i = arr.size() - 1; i > 0; i--) begin
      int j;
      int t;
      j = rnd_range(0, i);
      t = arr[i];
      arr[i] = arr[j];
      arr[j] = t;
    end
  endtask

  // page_pct: chance of a page being in the trie, line_pct: chance of a line
  task automatic build_trie(input int slot, input int page_pct, input int line_pct,
                            input int preset_pct, input int fwd_pct);
    int numbers[$];
    int ints_needed;
    logic [95:0] node_sec[int];
    logic [95:0] leaf_sec[int];
    int key;
    logic [7:0] l1_keys[$];
    logic [15:0] l2_keys[$];

    trie_ent.delete();
    trie_pages.delete();
    l1_num.delete();
    l2_num.delete();
    leaf_num.delete();
    forwarded.delete();

    // Pages and entries
    for (int r = 0; r < NUM_REGIONS; r++) begin
      for (int p = 0; p < int'(cfg.region[r].pages); p++) begin
        page_t page;
        int used;
        page = cfg.region[r].base + 24'(p);
        if (rnd_range(0, 99) >= page_pct) continue;
        if (leaf_num.num() >= MAX_LEAVES) continue;
        if (!l2_num.exists(page[23:8]) && (l1_num.num() + l2_num.num() + 2 > MAX_INTS)) continue;
        used = 0;
        for (int k = 0; k < 64; k++) begin
          line_t line;
          line = {page, 6'(k)};
          if (rnd_range(0, 99) < line_pct) begin
            ent_t e;
            e.valid = 1'b1;
            e.ptr   = '0;
            if (rnd_range(0, 99) < preset_pct) begin
              e.ptr = preset_ptr;
              preset_ptr = preset_ptr + 1;
            end
            trie_ent[line] = e;
            if (e.ptr == '0 && rnd_range(0, 99) < fwd_pct) forwarded[line] = 1'b1;
            used++;
          end else if (rnd_range(0, 99) < 3) begin
            // A stale pointer in an entry that is not valid
            ent_t e;
            e.valid = 1'b0;
            e.ptr = preset_ptr;
            preset_ptr = preset_ptr + 1;
            trie_ent[line] = e;
            used++;
          end
        end
        if (used == 0) continue;
        trie_pages.push_back(page);
        leaf_num[page] = 0;
        l1_num[page[23:16]] = 0;
        l2_num[page[23:8]] = 0;
      end
    end

    // Node numbers
    numbers.delete();
    for (int i = 1; i <= leaf_num.num(); i++) numbers.push_back(i);
    shuffle(numbers);
    foreach (leaf_num[pg]) leaf_num[pg] = numbers.pop_front();
    leaf_count  = leaf_num.num() + 1 + rnd_range(0, 3);

    ints_needed = l1_num.num() + l2_num.num();
    numbers.delete();
    for (int i = 1; i <= ints_needed; i++) numbers.push_back(i);
    shuffle(numbers);
    foreach (l1_num[k]) l1_num[k] = numbers.pop_front();
    foreach (l2_num[k]) l2_num[k] = numbers.pop_front();
    int_count = ints_needed + 1 + rnd_range(0, 2);

    // Empty nodes, then entries
    // Sectors keyed by node * 64 + sector
    for (int n = 0; n < int_count; n++) for (int s = 0; s < 64; s++) node_sec[n*64+s] = '0;
    for (int n = 0; n < leaf_count; n++) for (int s = 0; s < 32; s++) leaf_sec[n*64+s] = '0;

    foreach (l1_num[k]) begin
      key = int'(k) / 4;
      node_sec[key][24*(int'(k)%4)+:24] = 24'(l1_num[k]);
    end
    foreach (l2_num[k]) begin
      key = l1_num[k[15:8]] * 64 + int'(k[7:0]) / 4;
      node_sec[key][24*(int'(k[7:0])%4)+:24] = 24'(l2_num[k]);
    end
    foreach (leaf_num[pg]) begin
      key = l2_num[pg[23:8]] * 64 + int'(pg[7:0]) / 4;
      node_sec[key][24*(int'(pg[7:0])%4)+:24] = 24'(leaf_num[pg]);
    end

    foreach (trie_ent[line]) begin
      logic [47:0] raw;
      raw = '0;
      raw[0] = trie_ent[line].valid;
      raw[8:2] = 7'(rnd_range(0, 127));
      raw[32:9] = trie_ent[line].ptr;
      key = leaf_num[line[29:6]] * 64 + int'(line[5:1]);
      leaf_sec[key][48*int'(line[0])+:48] = raw;
    end

    for (int n = 0; n < int_count; n++) begin
      for (int s = 0; s < 64; s++)
      dram[int_beat(slot, n, s)] = make_sector(node_sec[n*64+s], 2'd1, n, s);
    end
    for (int n = 0; n < leaf_count; n++) begin
      for (int s = 0; s < 32; s++)
      dram[leaf_beat(slot, n, s)] = make_sector(leaf_sec[n*64+s], 2'd0, n, s);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                           job_valid;
  logic                           job_ready;
  copy_job_t                      job;
  logic                           job_done;
  copy_stat_e                     job_status;
  logic                           abort;
  logic                           claim_valid;
  logic                           claim_ready;
  claim_tag_t                     claim_tag;
  line_t                          claim_line;
  logic       [CLAIM_ENTRIES-1:0] claim_granted;
  logic                           drop_valid;
  claim_tag_t                     drop_tag;
  logic                           pclaim_valid;
  logic                           pclaim_ready;
  line_t                          pclaim_line;
  claim_tag_t                     pclaim_tag;
  logic                           prsp_valid;
  claim_rsp_t                     prsp;
  logic                           fold_valid;
  logic                           fold_ready;
  fold_req_t                      fold;
  logic                           ret_valid;
  logic                           ret_ready;
  mptr_t                          ret_ptr;
  logic                           dram_ar_valid;
  logic                           dram_ar_ready;
  mem_a_t                         dram_ar;
  logic                           dram_r_valid;
  mem_r_t                         dram_r;
  logic                           mram_aw_valid;
  logic                           mram_aw_ready;
  mem_a_t                         mram_aw;
  logic                           mram_w_valid;
  logic                           mram_w_ready;
  mem_w_t                         mram_w;
  logic                           mram_b_valid;
  mem_b_t                         mram_b;
  logic                           mram_ar_valid;
  mem_a_t                         mram_ar;
  logic                           idle;
  logic                           cnt_copied;

  fj_copier dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_cfg             (cfg),
      .i_job_valid       (job_valid),
      .o_job_ready       (job_ready),
      .i_job             (job),
      .o_job_done        (job_done),
      .o_job_status      (job_status),
      .i_abort           (abort),
      .i_halt            (1'b0),
      .o_claim_valid     (claim_valid),
      .i_claim_ready     (claim_ready),
      .o_claim_tag       (claim_tag),
      .o_claim_line      (claim_line),
      .i_claim_granted   (claim_granted),
      .o_claim_drop_valid(drop_valid),
      .o_claim_drop_tag  (drop_tag),
      .o_pclaim_valid    (pclaim_valid),
      .i_pclaim_ready    (pclaim_ready),
      .o_pclaim_line     (pclaim_line),
      .o_pclaim_tag      (pclaim_tag),
      .i_pclaim_rsp_valid(prsp_valid),
      .i_pclaim_rsp      (prsp),
      .o_fold_valid      (fold_valid),
      .i_fold_ready      (fold_ready),
      .o_fold            (fold),
      .o_ret_valid       (ret_valid),
      .i_ret_ready       (ret_ready),
      .o_ret_ptr         (ret_ptr),
      .o_dram_ar_valid   (dram_ar_valid),
      .i_dram_ar_ready   (dram_ar_ready),
      .o_dram_ar         (dram_ar),
      .i_dram_r_valid    (dram_r_valid),
      .i_dram_r          (dram_r),
      .o_mram_aw_valid   (mram_aw_valid),
      .i_mram_aw_ready   (mram_aw_ready),
      .o_mram_aw         (mram_aw),
      .o_mram_w_valid    (mram_w_valid),
      .i_mram_w_ready    (mram_w_ready),
      .o_mram_w          (mram_w),
      .i_mram_b_valid    (mram_b_valid),
      .i_mram_b          (mram_b),
      .o_mram_ar_valid   (mram_ar_valid),
      .i_mram_ar_ready   (1'b0),
      .o_mram_ar         (mram_ar),
      .i_mram_r_valid    (1'b0),
      .i_mram_r          ('0),
      .o_idle            (idle),
      .o_cnt_copied      (cnt_copied)
  );

  // ---------------------------------------------------------------------------
  // Model knobs
  // ---------------------------------------------------------------------------
  int dram_lat_min;
  int dram_lat_max;
  int mram_lat_min;
  int mram_lat_max;
  int grant_min;
  int grant_max;
  int walker_min;
  int walker_max;
  int ready_pct;
  int fail_after;
  int mram_err_at;
  int line_err_at;
  bit dram_ooo;

  task automatic knobs_random();
    dram_lat_min = 8;
    dram_lat_max = 60;
    mram_lat_min = 4;
    mram_lat_max = 50;
    grant_min = 0;
    grant_max = 12;
    walker_min = 1;
    walker_max = 8;
    ready_pct = 70;
    fail_after = -1;
    mram_err_at = -1;
    line_err_at = -1;
    dram_ooo = 0;
  endtask

  task automatic knobs_budget();
    dram_lat_min = 40;
    dram_lat_max = 40;
    mram_lat_min = 40;
    mram_lat_max = 40;
    grant_min = 2;
    walker_min = 3;
    void'($value$plusargs("GRANT_DELAY=%d", grant_min));
    void'($value$plusargs("WALKER_LAT=%d", walker_min));
    grant_max   = grant_min;
    walker_max  = walker_min;
    ready_pct   = 100;
    fail_after  = -1;
    mram_err_at = -1;
    line_err_at = -1;
    dram_ooo    = 0;
  endtask

  // Late grants as behind a write in flight, and line reads that return out
  // of order with random latency, as on a shared DRAM port
  task automatic knobs_late();
    knobs_budget();
    dram_lat_min = 20;
    dram_lat_max = 120;
    grant_min    = 0;
    grant_max    = 40;
    walker_min   = 1;
    walker_max   = 12;
    void'($value$plusargs("LATE_GRANT_MAX=%d", grant_max));
    void'($value$plusargs("LATE_DRAM_MAX=%d", dram_lat_max));
    dram_ooo = 1;
  endtask

  function automatic bit coin();
    return (ready_pct >= 100) || (rnd_range(0, 99) < ready_pct);
  endfunction

  // ---------------------------------------------------------------------------
  // Interceptor claim model
  // ---------------------------------------------------------------------------
  bit    cl_open         [CLAIM_ENTRIES];
  line_t cl_line         [CLAIM_ENTRIES];
  int    cl_grant_at     [CLAIM_ENTRIES];
  int    cl_beats        [CLAIM_ENTRIES];
  bit    cl_read         [CLAIM_ENTRIES];
  bit    cl_pclaimed     [CLAIM_ENTRIES];
  int    claim_count     [       line_t];
  line_t last_claim_line;
  bit    any_claim;

  function automatic bit granted_now(input int t);
    return cl_open[t] && (cyc >= cl_grant_at[t]);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      claim_ready   <= 1'b0;
      claim_granted <= '0;
      for (int t = 0; t < CLAIM_ENTRIES; t++) cl_open[t] = 0;
    end else begin
      // Drop first: a tag dropped in this cycle may not be claimed again yet
      if (drop_valid) begin
        if (!cl_open[drop_tag]) fail($sformatf("drop of tag %0d that is not open", drop_tag));
        else if (!granted_now(drop_tag))
          fail($sformatf("drop of tag %0d before its grant", drop_tag));
        else if (cl_read[drop_tag] && cl_beats[drop_tag] != 4) begin
          fail($sformatf("drop of tag %0d before its line data is in", drop_tag));
        end
        cl_open[drop_tag] = 0;
      end
      if (claim_valid && claim_ready) begin
        if (cl_open[claim_tag]) fail($sformatf("claim on open tag %0d", claim_tag));
        cl_open[claim_tag] = 1;
        cl_line[claim_tag] = claim_line;
        cl_grant_at[claim_tag] = cyc + rnd_range(grant_min, grant_max);
        cl_beats[claim_tag] = 0;
        cl_read[claim_tag] = 0;
        cl_pclaimed[claim_tag] = 0;
        if (claim_count.exists(claim_line)) claim_count[claim_line]++;
        else claim_count[claim_line] = 1;
        if (any_claim && claim_line <= last_claim_line) begin
          fail($sformatf("claim of line %h out of address order", claim_line));
        end
        any_claim = 1;
        last_claim_line = claim_line;
      end
      claim_ready <= coin();
      for (int t = 0; t < CLAIM_ENTRIES; t++)
      claim_granted[t] <= cl_open[t] && (cyc + 1 >= cl_grant_at[t]);
    end
  end

  // ---------------------------------------------------------------------------
  // Walker claim model
  // ---------------------------------------------------------------------------
  typedef struct packed {
    int         due;
    claim_rsp_t rsp;
  } prsp_t;

  prsp_t prsp_q    [     $];
  mptr_t next_ptr;
  mptr_t alloc_ptr [line_t];
  line_t alloc_line[mptr_t];
  int    allocs;

  always @(posedge clk) begin
    if (!rst_n) begin
      pclaim_ready <= 1'b0;
      prsp_valid   <= 1'b0;
      prsp_q.delete();
    end else begin
      if (pclaim_valid && pclaim_ready) begin
        prsp_t a;
        if (!cl_open[pclaim_tag] || !granted_now(
                pclaim_tag
            ) || cl_line[pclaim_tag] != pclaim_line) begin
          fail($sformatf("walker claim of line %h without a granted interceptor claim", pclaim_line
               ));
        end
        if (cl_pclaimed[pclaim_tag]) fail("second walker claim under one interceptor claim");
        cl_pclaimed[pclaim_tag] = 1;
        a.due = cyc + rnd_range(walker_min, walker_max) - 1;
        a.rsp.tag = pclaim_tag;
        a.rsp.ptr = '0;
        if (!trie_ent.exists(
                pclaim_line
            ) || !trie_ent[pclaim_line].valid || trie_ent[pclaim_line].ptr != '0) begin
          fail($sformatf("walker claim of line %h that has no entry to copy", pclaim_line));
          a.rsp.rsp = CLAIM_SKIP;
        end else if (forwarded.exists(pclaim_line) || alloc_ptr.exists(pclaim_line)) begin
          a.rsp.rsp = CLAIM_SKIP;
        end else if (fail_after >= 0 && allocs >= fail_after) begin
          a.rsp.rsp = CLAIM_FAIL;
        end else begin
          a.rsp.rsp = CLAIM_ALLOC;
          a.rsp.ptr = next_ptr;
          alloc_ptr[pclaim_line] = next_ptr;
          alloc_line[next_ptr] = pclaim_line;
          next_ptr = next_ptr + 1 + mptr_t'(rnd_range(0, 2));
          allocs++;
        end
        prsp_q.push_back(a);
      end

      // One answer a cycle, the first one due
      prsp_valid <= 1'b0;
      for (int i = 0; i < prsp_q.size(); i++) begin
        if (prsp_q[i].due <= cyc) begin
          prsp_valid <= 1'b1;
          prsp <= prsp_q[i].rsp;
          prsp_q.delete(i);
          break;
        end
      end
      pclaim_ready <= coin();
    end
  end

  // ---------------------------------------------------------------------------
  // DRAM model
  // ---------------------------------------------------------------------------
  typedef struct packed {
    int     due;
    int     beat;
    mem_a_t a;
  } dread_t;

  dread_t dr_q              [$];
  int     pick;
  int     dram_line_reads;
  int     dram_sector_beats;

  always @(posedge clk) begin
    if (!rst_n) begin
      dram_ar_ready <= 1'b0;
      dram_r_valid  <= 1'b0;
      dr_q.delete();
    end else begin
      if (dram_ar_valid && dram_ar_ready) begin
        dread_t d;
        int due;
        due = cyc + rnd_range(dram_lat_min, dram_lat_max) - 1;
        if (!dram_ooo && dr_q.size() > 0 && dr_q[$].due > due) due = dr_q[$].due;
        d.due  = due;
        d.beat = 0;
        d.a    = dram_ar;
        if (dram_ar.id[5:4] != 2'b10) fail($sformatf("DRAM read with IID %h", dram_ar.id));
        if (int'(dram_ar.addr[11:4]) + int'(dram_ar.len) > 255) fail("DRAM read crosses 4 KB");
        if (dram_ar.id[3]) begin
          int t;
          t = dram_ar.id[2:0];
          dram_line_reads++;
          if (dram_ar.len != 3 || dram_ar.addr[5:0] != 0) fail("line read is not one line");
          if (!cl_open[t] || !granted_now(t) || cl_line[t] != dram_ar.addr[35:6]) begin
            fail($sformatf("line %h read without a granted claim", dram_ar.addr[35:6]));
          end
          if (!alloc_ptr.exists(dram_ar.addr[35:6])) fail("line read without an allocation");
          cl_read[t] = 1;
        end
        dr_q.push_back(d);
      end
      dram_ar_ready <= coin();

      // With random timing, beats of bursts with different IDs interleave.
      // Bursts of one ID keep their order.
      dram_r_valid  <= 1'b0;
      pick = -1;
      if (ready_pct >= 100 && !dram_ooo) begin
        if (dr_q.size() > 0 && dr_q[0].due <= cyc) pick = 0;
      end else if (dram_ooo || rnd_range(0, 9) != 0) begin
        int eligible[$];
        eligible.delete();
        for (int i = 0; i < dr_q.size(); i++) begin
          bit older_same_id;
          older_same_id = 0;
          for (int k = 0; k < i; k++) if (dr_q[k].a.id == dr_q[i].a.id) older_same_id = 1;
          if (dr_q[i].due <= cyc && !older_same_id) eligible.push_back(i);
        end
        if (eligible.size() > 0) pick = eligible[rnd_range(0, eligible.size()-1)];
      end
      if (pick >= 0) begin
        mem_a_t a;
        logic [31:0] beat_addr;
        int beat;
        a = dr_q[pick].a;
        beat = dr_q[pick].beat;
        beat_addr = a.addr[35:4] + 32'(beat);
        dram_r_valid <= 1'b1;
        dram_r.id <= a.id;
        dram_r.data <= dram_read(beat_addr);
        dram_r.resp <= AXI_OKAY;
        dram_r.last <= (beat == int'(a.len));
        if (a.id[3]) begin
          cl_beats[a.id[2:0]]++;
          if (line_err_at >= 0 && dram_line_reads > line_err_at && beat == 1) begin
            dram_r.resp <= AXI_SLVERR;
            line_err_at = -1;
          end
        end else begin
          dram_sector_beats++;
        end
        if (beat == int'(a.len)) dr_q.delete(pick);
        else dr_q[pick].beat = beat + 1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // MRAM model
  // ---------------------------------------------------------------------------
  typedef struct packed {
    int     due;
    mem_b_t b;
  } mb_t;

  mem_a_t mw_q             [$];
  mb_t    mb_q             [$];
  int     mw_beat;
  int     mram_aws;
  int     mram_b_ok;
  bit     mram_err_pending;
  int     first_b_cyc;
  int     last_b_cyc;

  always @(posedge clk) begin
    if (!rst_n) begin
      mram_aw_ready <= 1'b0;
      mram_w_ready  <= 1'b0;
      mram_b_valid  <= 1'b0;
      mw_q.delete();
      mb_q.delete();
      mw_beat = 0;
    end else begin
      if (mram_aw_valid && mram_aw_ready) begin
        if (mram_aw.addr[35:30] != 0) fail("MRAM address above 30 bits");
        if (int'(mram_aw.addr[11:4]) + int'(mram_aw.len) > 255) fail("MRAM write crosses 4 KB");
        mw_q.push_back(mram_aw);
        mram_aws++;
      end
      if (mram_w_valid && mram_w_ready) begin
        if (mw_q.size() == 0) begin
          fail("MRAM W beat before its AW");
        end else begin
          mem_a_t a;
          a = mw_q[0];
          if (mram_w.strb != '1) fail("MRAM W with partial strobes");
          mram[a.addr[35:4]+32'(mw_beat)] = mram_w.data;
          if (mram_w.last != (mw_beat == int'(a.len))) fail("MRAM W last in the wrong place");
          if (mw_beat == int'(a.len)) begin
            mb_t b;
            b.due = cyc + rnd_range(mram_lat_min, mram_lat_max) - 1;
            if (mb_q.size() > 0 && mb_q[$].due > b.due) b.due = mb_q[$].due;
            b.b.id   = a.id;
            b.b.resp = AXI_OKAY;
            if (mram_err_at >= 0 && mram_aws > mram_err_at) begin
              b.b.resp = AXI_SLVERR;
              mram_err_at = -1;
            end
            mb_q.push_back(b);
            mw_beat = 0;
            void'(mw_q.pop_front());
          end else begin
            mw_beat++;
          end
        end
      end
      // W is taken only behind an accepted AW, as the memory port's W order
      // queue does once it holds an entry.
      mram_aw_ready <= coin();
      mram_w_ready  <= coin() && (mw_q.size() > 0);

      mram_b_valid  <= 1'b0;
      if (mb_q.size() > 0 && mb_q[0].due <= cyc) begin
        mram_b_valid <= 1'b1;
        mram_b <= mb_q[0].b;
        if (mb_q[0].b.resp == AXI_OKAY) mram_b_ok++;
        if (first_b_cyc < 0) first_b_cyc = cyc;
        last_b_cyc = cyc;
        void'(mb_q.pop_front());
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Fold and return sinks
  // ---------------------------------------------------------------------------
  int           fold_seen     [logic [28:0]];
  int           folds;
  mptr_t        rets          [$];
  int           copied;
  logic  [28:0] last_fold;
  bit           fold_order_on;

  always @(posedge clk) begin
    if (!rst_n) begin
      fold_ready <= 1'b0;
      ret_ready  <= 1'b0;
    end else begin
      if (fold_valid && fold_ready) begin
        logic [28:0] key;
        key = {fold.page, fold.sector};
        if (fold.mask == '0) fail("fold with an empty mask");
        if (fold_seen.exists(key)) fold_seen[key] = fold_seen[key] | int'(fold.mask) | 4;
        else fold_seen[key] = int'(fold.mask);
        if (fold_order_on && folds > 0 && key <= last_fold)
          fail($sformatf("fold %h out of order", key));
        last_fold = key;
        folds++;
      end
      if (ret_valid && ret_ready) rets.push_back(ret_ptr);
      if (cnt_copied) copied++;
      fold_ready <= coin();
      ret_ready  <= coin();
    end
  end

  // ---------------------------------------------------------------------------
  // Claims in flight
  // ---------------------------------------------------------------------------
  // Open claims are summed over the cycles in which a line to copy waits at
  // the claim stage, and each claim's time from acceptance to drop is kept.
  bit     job_on;
  longint wait_cycles;
  longint wait_open_sum;
  longint hold_sum;
  int     holds;
  int     claimed_at    [CLAIM_ENTRIES];

  always @(posedge clk) begin
    if (rst_n && job_on) begin
      int open_now;
      open_now = 0;
      for (int t = 0; t < CLAIM_ENTRIES; t++) open_now += int'(cl_open[t]);
      if (dut.cand_valid) begin
        wait_cycles++;
        wait_open_sum += longint'(open_now);
      end
      if (claim_valid && claim_ready) claimed_at[claim_tag] = cyc;
      if (drop_valid) begin
        hold_sum += longint'(cyc - claimed_at[drop_tag]);
        holds++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Job driver and checks
  // ---------------------------------------------------------------------------
  int job_cycles;
  bit bad_trie;

  task automatic clear_job_state();
    claim_count.delete();
    alloc_ptr.delete();
    alloc_line.delete();
    fold_seen.delete();
    rets.delete();
    mram.delete();
    any_claim = 0;
    allocs = 0;
    folds = 0;
    copied = 0;
    mram_aws = 0;
    mram_b_ok = 0;
    dram_line_reads = 0;
    dram_sector_beats = 0;
    first_b_cyc = -1;
    last_b_cyc = -1;
    next_ptr = 24'h00_0101;
    wait_cycles = 0;
    wait_open_sum = 0;
    hold_sum = 0;
    holds = 0;
  endtask

  task automatic run_job(input copy_mode_e mode, input int slot, input int abort_at,
                         output copy_stat_e status);
    int start_cyc;
    bit aborted;
    clear_job_state();
    fold_order_on = (mode == JOB_FOLD || mode == JOB_FOLD_FREE) && !bad_trie;
    @(negedge clk);
    job.mode = mode;
    job.slot = slot_t'(slot);
    job.int_count = node_t'(int_count);
    job.leaf_count = node_t'(leaf_count);
    job_valid = 1'b1;
    @(posedge clk);
    while (!job_ready) @(posedge clk);
    start_cyc = cyc;
    job_on = 1;
    $display("job %s slot %0d at cycle %0d", mode.name(), slot, cyc);
    @(negedge clk);
    job_valid = 1'b0;
    aborted   = 0;
    while (!job_done) begin
      if (abort_at >= 0 && !aborted && cyc - start_cyc >= abort_at) begin
        abort   = 1'b1;
        aborted = 1;
      end else begin
        abort = 1'b0;
      end
      @(negedge clk);
    end
    abort = 1'b0;
    job_on = 0;
    status = job_status;
    job_cycles = cyc - start_cyc;
    repeat (3) @(negedge clk);
    if (!idle) fail("copier not idle after its job");
    for (int t = 0; t < CLAIM_ENTRIES; t++) if (cl_open[t]) fail($sformatf("tag %0d left open", t));
    if (prsp_q.size() != 0) fail("walker answers left after the job");
    if (dr_q.size() != 0 || mb_q.size() != 0 || mw_q.size() != 0)
      fail("memory traffic after the job");
  endtask

  // Every pool line written holds the DRAM line and a correct tag
  task automatic check_pool(input bit complete);
    foreach (alloc_ptr[line]) begin
      mptr_t p;
      logic [511:0] data;
      logic [511:0] got;
      logic [127:0] tag;
      logic [127:0] want;
      logic [31:0] base;
      p = alloc_ptr[line];
      base = {2'b00, POOL_BASE} >> 4;
      base = base + {p, 2'b00};
      if (!mram.exists(base)) begin
        if (complete) fail($sformatf("line %h not written to pool line %h", line, p));
        continue;
      end
      data = dram_line(line);
      for (int b = 0; b < 4; b++) got[128*b+:128] = mram.exists(base + b) ? mram[base+b] : 'x;
      if (got !== data) fail($sformatf("pool line %h holds wrong data for line %h", p, line));
      want = '0;
      want[29:0] = line;
      want[55:32] = p;
      want[127:96] = crc_tag(data, want);
      base = ({2'b00, TAG_BASE} >> 4) + 32'(p);
      if (!mram.exists(base)) fail($sformatf("tag of pool line %h missing", p));
      else if (mram[base] !== want)
        fail($sformatf("tag of pool line %h is %h, want %h", p, mram[base], want));
    end
  endtask

  task automatic check_copy_full();
    int expect_lines;
    expect_lines = 0;
    foreach (trie_ent[line]) begin
      bit to_copy;
      to_copy = trie_ent[line].valid && (trie_ent[line].ptr == '0);
      if (to_copy) begin
        if (!claim_count.exists(line)) fail($sformatf("line %h never claimed", line));
        else if (claim_count[line] != 1)
          fail($sformatf("line %h claimed %0d times", line, claim_count[line]));
        if (!forwarded.exists(line)) expect_lines++;
      end
    end
    foreach (claim_count[line]) begin
      if (!trie_ent.exists(line) || !trie_ent[line].valid || trie_ent[line].ptr != '0) begin
        fail($sformatf("line %h claimed but has no entry to copy", line));
      end
    end
    if (allocs != expect_lines) fail($sformatf("%0d allocations, want %0d", allocs, expect_lines));
    if (copied != allocs) fail($sformatf("%0d lines counted as copied, want %0d", copied, allocs));
    if (mram_aws != 2 * allocs) fail($sformatf("%0d MRAM writes for %0d lines", mram_aws, allocs));
    check_pool(1);
  endtask

  task automatic check_folds();
    int want;
    want = 0;
    foreach (trie_ent[line]) begin
      logic [28:0] key;
      int mask;
      key = {line[29:6], line[5:1]};
      if (!trie_ent[line].valid) continue;
      mask = 0;
      for (int b = 0; b < 2; b++) begin
        line_t l;
        l = {line[29:1], 1'(b)};
        if (trie_ent.exists(l) && trie_ent[l].valid) mask |= (1 << b);
      end
      if (line[0] && (mask & 1)) continue;
      want++;
      if (!fold_seen.exists(key)) fail($sformatf("no fold for sector %h", key));
      else if (fold_seen[key] != mask)
        fail($sformatf("fold of sector %h mask %0d, want %0d", key, fold_seen[key], mask));
    end
    if (fold_seen.num() != want)
      fail($sformatf("%0d sectors folded, want %0d", fold_seen.num(), want));
  endtask

  task automatic check_rets();
    int want[mptr_t];
    foreach (trie_ent[line]) if (trie_ent[line].ptr != '0) want[trie_ent[line].ptr] = 1;
    if (rets.size() != want.num())
      fail($sformatf("%0d returns, want %0d", rets.size(), want.num()));
    foreach (rets[i]) begin
      if (!want.exists(rets[i])) fail($sformatf("return of pointer %h not in the trie", rets[i]));
      else want.delete(rets[i]);
    end
  endtask

  task automatic check_capture(input bit exact);
    int want;
    want = 0;
    for (int r = 0; r < NUM_REGIONS; r++) begin
      for (int p = 0; p < int'(cfg.region[r].pages); p++) begin
        for (int s = 0; s < 32; s++) begin
          logic [28:0] key;
          key = {cfg.region[r].base + 24'(p), 5'(s)};
          want++;
          if (!fold_seen.exists(key) || (fold_seen[key] & 3) != 3) begin
            fail($sformatf("capture missed sector %h", key));
          end else if (exact && fold_seen[key] != 3) begin
            fail($sformatf("sector %h captured twice", key));
          end
        end
      end
    end
    if (exact && fold_seen.num() != want)
      fail($sformatf("%0d sectors folded, want %0d", fold_seen.num(), want));
  endtask

  task automatic expect_status(input copy_stat_e got, input copy_stat_e want, input string what);
    if (got != want) fail($sformatf("%s: status %s, want %s", what, got.name(), want.name()));
  endtask

  // Flip one bit of a sector the walk will reach
  task automatic corrupt(input int slot, input bit in_leaf);
    page_t pg;
    pg = trie_pages[rnd_range(trie_pages.size()/3, trie_pages.size()-1)];
    if (in_leaf) begin
      dram[leaf_beat(slot, leaf_num[pg], rnd_range(0, 31))] ^= 128'(1) << rnd_range(0, 127);
    end else begin
      dram[int_beat(slot, l2_num[pg[23:8]], pg[7:0]/4)] ^= 128'(1) << rnd_range(0, 127);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin
    copy_stat_e st;
    int seed;
    int valid_lines;
    int line_pct;
    real rate;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 32'h1234_5677 ^ (32'(seed) * 32'h9E37_79B9);
    if (rng_state == 0) rng_state = 1;
    errors = 0;
    bad_trie = 0;
    cyc = 0;
    rst_n = 1'b0;
    job_valid = 1'b0;
    job = '0;
    abort = 1'b0;
    set_cfg();
    knobs_random();

    if (crc_check_string() != 32'hE306_9283) fail("testbench CRC-32C check value");

    repeat (5) begin
      @(negedge clk);
      check_reset_quiet("in reset");
    end
    rst_n = 1'b1;
    repeat (20) begin
      @(negedge clk);
      check_reset_quiet("after reset");
    end

    // Copy with random latencies and backpressure
    build_trie(0, 35, 30, 10, 15);
    $display("trie: %0d pages, %0d entries, int_count %0d, leaf_count %0d", trie_pages.size(),
             trie_ent.num(), int_count, leaf_count);
    run_job(JOB_COPY, 0, -1, st);
    expect_status(st, COPY_OK, "copy");
    check_copy_full();
    $display("copy: %0d lines in %0d cycles", allocs, job_cycles);

    // Fold and fold-free of the same trie
    run_job(JOB_FOLD, 0, -1, st);
    expect_status(st, COPY_OK, "fold");
    check_folds();
    if (rets.size() != 0 || claim_count.num() != 0) fail("fold made returns or claims");
    run_job(JOB_FOLD_FREE, 0, -1, st);
    expect_status(st, COPY_OK, "fold_free");
    check_folds();
    check_rets();

    // Capture
    run_job(JOB_CAPTURE, 0, -1, st);
    expect_status(st, COPY_OK, "capture");
    check_capture(1);
    if (dram_sector_beats != 0) fail("capture read the trie");

    // Walker fails part way
    build_trie(1, 30, 40, 5, 5);
    fail_after = 20;
    run_job(JOB_COPY, 1, -1, st);
    expect_status(st, COPY_EXHAUSTED, "exhaustion");
    if (allocs != 20) fail($sformatf("%0d allocations before exhaustion", allocs));
    foreach (claim_count[line]) if (claim_count[line] != 1) fail("line claimed twice");
    check_pool(0);
    fail_after = -1;

    // Abort part way
    run_job(JOB_COPY, 1, 600, st);
    expect_status(st, COPY_ABORTED, "abort");
    check_pool(0);

    // MRAM error response
    mram_err_at = 9;
    run_job(JOB_COPY, 1, -1, st);
    expect_status(st, COPY_MRAM_ERR, "MRAM error");
    if (copied >= allocs) fail("line with an MRAM error counted as copied");
    check_pool(0);

    // Line read error
    line_err_at = 5;
    run_job(JOB_COPY, 1, -1, st);
    expect_status(st, COPY_NODE_BAD, "line read error");
    line_err_at = -1;

    // Corrupt sectors
    build_trie(2, 30, 20, 10, 0);
    corrupt(2, 1);
    bad_trie = 1;
    run_job(JOB_FOLD, 2, -1, st);
    expect_status(st, COPY_NODE_BAD, "fold of a bad leaf");
    check_capture(0);
    run_job(JOB_COPY, 2, -1, st);
    expect_status(st, COPY_NODE_BAD, "copy of a bad leaf");
    check_pool(0);

    build_trie(0, 30, 20, 10, 0);
    corrupt(0, 0);
    run_job(JOB_FOLD_FREE, 0, -1, st);
    expect_status(st, COPY_NODE_BAD, "fold_free of a bad interior node");
    check_capture(0);

    // Interior count that leaves out the highest child
    build_trie(1, 20, 20, 0, 0);
    int_count = l1_num.num() + l2_num.num();
    run_job(JOB_FOLD, 1, -1, st);
    expect_status(st, COPY_NODE_BAD, "interior count below a child");
    check_capture(0);
    bad_trie = 0;

    // Throughput with fixed latencies and no backpressure
    knobs_budget();
    line_pct = 85;
    void'($value$plusargs("LINE_PCT=%d", line_pct));
    build_trie(0, 20, line_pct, 0, 0);
    valid_lines = 0;
    foreach (trie_ent[line]) if (trie_ent[line].valid) valid_lines++;
    run_job(JOB_COPY, 0, -1, st);
    expect_status(st, COPY_OK, "budget copy");
    check_copy_full();
    rate = real'(job_cycles) / real'(allocs);
    $display("rate: %0.2f cycles per line, %0.3f lines per cycle", rate, 1.0 / rate);
    $display("budget run: %0d lines, %0d cycles, %0d leaves, grant delay %0d, walker latency %0d",
             allocs, job_cycles, leaf_num.num(), grant_min, walker_min);
    if (line_pct >= 50 && rate > 8.0)
      fail($sformatf("copy rate %0.2f cycles per line above 8", rate));

    // Late grants and out-of-order line reads: all eight claims must stay
    // open while lines wait, so the rate follows the claim hold time
    knobs_late();
    build_trie(1, 20, line_pct, 0, 0);
    run_job(JOB_COPY, 1, -1, st);
    expect_status(st, COPY_OK, "late-grant copy");
    check_copy_full();
    begin
      real open_avg;
      real hold_avg;
      open_avg = real'(wait_open_sum) / real'(wait_cycles);
      hold_avg = real'(hold_sum) / real'(holds);
      rate = real'(job_cycles) / real'(allocs);
      $display(
          "rate: late grants %0.2f cycles per line, %0.2f claims open while lines wait, %0.1f cycles claim hold, %0.2f hold per 8",
          rate, open_avg, hold_avg, hold_avg / 8.0);
      $display(
          "late run: %0d lines, %0d cycles, grant delay 0 to %0d, DRAM latency %0d to %0d out of order",
          allocs, job_cycles, grant_max, dram_lat_min, dram_lat_max);
      if (open_avg < 7.5)
        fail($sformatf("%0.2f claims open on average while lines wait, want 8", open_avg));
      if (rate > 1.25 * hold_avg / 8.0 + 1.0)
        fail(
            $sformatf(
            "rate %0.2f cycles per line well above the claim hold bound %0.2f", rate, hold_avg / 8.0
            ));
    end

    if (errors == 0) $display("PASS seed %0d", seed);
    else $display("FAIL: %0d errors, seed %0d", errors, seed);
    $finish;
  end

endmodule
