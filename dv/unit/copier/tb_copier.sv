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

  // Model array sizes: region pages, build slot beats, pool and preset pointers
  localparam int MAX_PAGES = 512;
  localparam int MAX_LINES = MAX_PAGES * 64;
  localparam int SLOT_BEATS = 3 * 64 * 256;
  localparam int INT_SECS = 72 * 64;
  localparam int LEAF_SECS = 400 * 32;
  localparam int MAX_PTR = 32768;
  localparam mptr_t PRESET_BASE = 24'h08_0000;
  localparam int PRESET_SPAN = 65536;
  localparam logic [31:0] SLOT_BEAT0 = {META_BASE, 8'h00};
  localparam logic [31:0] POOL_BEAT0 = {2'b00, POOL_BASE} >> 4;
  localparam logic [31:0] TAG_BEAT0 = {2'b00, TAG_BASE} >> 4;

  // ---------------------------------------------------------------------------
  // Device under test signals
  // ---------------------------------------------------------------------------
  logic                           job_valid;
  logic                           job_ready;
  copy_job_t                      job;
  logic                           job_done;
  copy_stat_e                     job_status;
  logic                           abort;
  logic                           halt;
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
  logic                           scan_valid;
  logic                           scan_ready;
  scan_req_t                      scan_req;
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
    if (job_done || claim_valid || drop_valid || pclaim_valid || scan_valid || fold_valid || ret_valid ||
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
  // Configuration and line numbering
  // ---------------------------------------------------------------------------
  // Model tables are indexed by the position of a page in the regions, so
  // that they stay plain arrays.
  cfg_t    cfg;
  page_t   region_base [NUM_REGIONS];
  int      region_size [NUM_REGIONS];
  int      region_pages;
  page_t page_at     [MAX_PAGES];

  task automatic set_cfg();
    int n;
    cfg = '0;
    cfg.meta_base = META_BASE;
    cfg.meta_slot_pages = SLOT_PAGES;
    cfg.meta_int_nodes = INT_NODES;
    cfg.mram_pool_base = POOL_BASE;
    cfg.mram_tag_base = TAG_BASE;
    cfg.mram_pool_lines = 24'h10_0000;
    region_base[0] = 24'h00_40F0;
    region_size[0] = 300;
    region_base[1] = 24'h12_3400;
    region_size[1] = 40;
    region_base[2] = 24'h00_0000;
    region_size[2] = 0;
    region_base[3] = 24'hAB_0007;
    region_size[3] = 3;
    cfg.region[0] = {region_base[0], 24'(region_size[0])};
    cfg.region[1] = {region_base[1], 24'(region_size[1])};
    cfg.region[2] = {region_base[2], 24'(region_size[2])};
    cfg.region[3] = {region_base[3], 24'(region_size[3])};
    n = 0;
    for (int r = 0; r < NUM_REGIONS; r++) begin
      for (int p = 0; p < region_size[r]; p++) begin
        page_at[n] = region_base[r] + 24'(p);
        n++;
      end
    end
    region_pages = n;
  endtask

  function automatic int page_index(input page_t page);
    int first;
    first = 0;
    for (int r = 0; r < NUM_REGIONS; r++) begin
      if (page >= region_base[r] && (page - region_base[r]) < 24'(region_size[r]))
        return first + int'(page - region_base[r]);
      first += region_size[r];
    end
    return -1;
  endfunction

  function automatic int line_index(input line_t line);
    int pi;
    pi = page_index(line[29:6]);
    if (pi < 0) return -1;
    return pi * 64 + int'(line[5:0]);
  endfunction

  function automatic line_t line_at(input int idx);
    return {page_at[idx/64], 6'(idx % 64)};
  endfunction

  // ---------------------------------------------------------------------------
  // Memories
  // ---------------------------------------------------------------------------
  // DRAM beats outside the build slots, and slot beats not written, hold the
  // line pattern above. MRAM keeps the pool and tag lines of each pointer.
  logic [127:0] slot_mem [SLOT_BEATS];
  bit           slot_set [SLOT_BEATS];
  logic [127:0] pool_mem [MAX_PTR*4];
  bit           pool_set [MAX_PTR*4];
  logic [127:0] tag_mem  [  MAX_PTR];
  bit           tag_set  [  MAX_PTR];

  function automatic logic [127:0] dram_read(input logic [31:0] beat_addr);
    logic [31:0] off;
    off = beat_addr - SLOT_BEAT0;
    if (beat_addr >= SLOT_BEAT0 && off < SLOT_BEATS && slot_set[off]) return slot_mem[off];
    return line_beat(beat_addr);
  endfunction

  task automatic dram_write(input logic [31:0] beat_addr, input logic [127:0] data);
    logic [31:0] off;
    off = beat_addr - SLOT_BEAT0;
    if (beat_addr < SLOT_BEAT0 || off >= SLOT_BEATS) begin
      fail("testbench DRAM write outside the build slots");
    end else begin
      slot_mem[off] = data;
      slot_set[off] = 1;
    end
  endtask

  function automatic logic [511:0] dram_line(input line_t line);
    logic [511:0] d;
    for (int b = 0; b < 4; b++) d[128*b+:128] = dram_read({line, 2'(b)});
    return d;
  endfunction

  task automatic mram_clear();
    for (int i = 0; i < MAX_PTR * 4; i++) pool_set[i] = 0;
    for (int i = 0; i < MAX_PTR; i++) tag_set[i] = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Trie generator
  // ---------------------------------------------------------------------------
  // The trie of the job is kept here per line: valid entries with their
  // stored pointer. Nodes take random numbers so that the walk order differs
  // from the node order.
  bit           ent_has     [MAX_LINES];
  bit           ent_valid   [MAX_LINES];
  mptr_t        ent_ptr     [MAX_LINES];
  bit           forwarded   [MAX_LINES];
  int           ent_total;
  page_t        trie_pages  [        $];
  int           leaf_num    [MAX_PAGES];
  int           l1_num      [      256];
  int           l2_num      [    65536];
  bit           l1_has      [      256];
  bit           l2_has      [    65536];
  logic  [ 7:0] l1_keys     [        $];
  logic  [15:0] l2_keys     [        $];
  int           int_count;
  int           leaf_count;
  mptr_t        preset_ptr = PRESET_BASE;
  int           numbers     [        $];
  bit           quick;
  logic  [95:0] node_sec    [ INT_SECS];
  logic  [95:0] leaf_sec    [LEAF_SECS];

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

  task automatic shuffle_numbers();
    int j;
    int t;
    for (int i = numbers.size() - 1; i > 0; i--) begin
      j = rnd_range(0, i);
      t = numbers[i];
      numbers[i] = numbers[j];
      numbers[j] = t;
    end
  endtask

  // page_pct: chance of a page being in the trie, line_pct: chance of a line
  task automatic build_trie(input int slot, input int page_pct, input int line_pct,
                            input int preset_pct, input int fwd_pct);
    int    ints_needed;
    int    key;
    int    pi;
    int    used;
    logic  [15:0] key2;
    int    li;
    page_t page;
    logic  [47:0] raw;

    // Quick runs take a quarter of the pages
    if (quick) page_pct = (page_pct + 3) / 4;

    for (int i = 0; i < MAX_LINES; i++) begin
      ent_has[i]   = 0;
      ent_valid[i] = 0;
      ent_ptr[i]   = '0;
      forwarded[i] = 0;
    end
    for (int i = 0; i < MAX_PAGES; i++) leaf_num[i] = 0;
    while (l1_keys.size() > 0) begin
      l1_has[l1_keys[0]] = 0;
      void'(l1_keys.pop_front());
    end
    while (l2_keys.size() > 0) begin
      l2_has[l2_keys[0]] = 0;
      void'(l2_keys.pop_front());
    end
    trie_pages.delete();
    ent_total = 0;

    // Pages and entries
    for (int r = 0; r < NUM_REGIONS; r++) begin
      for (int p = 0; p < region_size[r]; p++) begin
        page = region_base[r] + 24'(p);
        pi = page_index(page);
        if (rnd_range(0, 99) >= page_pct) continue;
        if (trie_pages.size() >= MAX_LEAVES) continue;
        if (!l2_has[page[23:8]] && (l1_keys.size() + l2_keys.size() + 2 > MAX_INTS)) continue;
        used = 0;
        for (int k = 0; k < 64; k++) begin
          li = pi * 64 + k;
          if (rnd_range(0, 99) < line_pct) begin
            ent_has[li]   = 1;
            ent_valid[li] = 1;
            ent_ptr[li]   = '0;
            if (rnd_range(0, 99) < preset_pct) begin
              ent_ptr[li] = preset_ptr;
              preset_ptr  = preset_ptr + 1;
            end
            if (ent_ptr[li] == '0 && rnd_range(0, 99) < fwd_pct) forwarded[li] = 1;
            used++;
          end else if (rnd_range(0, 99) < 3) begin
            // A stale pointer in an entry that is not valid
            ent_has[li] = 1;
            ent_ptr[li] = preset_ptr;
            preset_ptr  = preset_ptr + 1;
            used++;
          end
        end
        if (used == 0) continue;
        ent_total += used;
        trie_pages.push_back(page);
        if (!l1_has[page[23:16]]) begin
          l1_has[page[23:16]] = 1;
          l1_keys.push_back(page[23:16]);
        end
        if (!l2_has[page[23:8]]) begin
          l2_has[page[23:8]] = 1;
          l2_keys.push_back(page[23:8]);
        end
      end
    end
    if (preset_ptr - PRESET_BASE >= PRESET_SPAN) fail("testbench preset pointers out of range");

    // Node numbers
    numbers.delete();
    for (int i = 1; i <= trie_pages.size(); i++) numbers.push_back(i);
    shuffle_numbers();
    for (int i = 0; i < trie_pages.size(); i++) leaf_num[page_index(trie_pages[i])] = numbers[i];
    leaf_count = trie_pages.size() + 1 + rnd_range(0, 3);

    ints_needed = l1_keys.size() + l2_keys.size();
    numbers.delete();
    for (int i = 1; i <= ints_needed; i++) numbers.push_back(i);
    shuffle_numbers();
    for (int i = 0; i < l1_keys.size(); i++) l1_num[l1_keys[i]] = numbers[i];
    for (int i = 0; i < l2_keys.size(); i++) l2_num[l2_keys[i]] = numbers[l1_keys.size()+i];
    int_count = ints_needed + 1 + rnd_range(0, 2);

    // Empty nodes, then entries
    for (int i = 0; i < INT_SECS; i++) node_sec[i] = '0;
    for (int i = 0; i < LEAF_SECS; i++) leaf_sec[i] = '0;

    for (int i = 0; i < l1_keys.size(); i++) begin
      key = int'(l1_keys[i]) / 4;
      node_sec[key][24*(int'(l1_keys[i])%4)+:24] = 24'(l1_num[l1_keys[i]]);
    end
    for (int i = 0; i < l2_keys.size(); i++) begin
      key2 = l2_keys[i];
      key = l1_num[key2[15:8]] * 64 + int'(key2[7:0]) / 4;
      node_sec[key][24*(int'(key2[7:0])%4)+:24] = 24'(l2_num[key2]);
    end
    for (int i = 0; i < trie_pages.size(); i++) begin
      page = trie_pages[i];
      key = l2_num[page[23:8]] * 64 + int'(page[7:0]) / 4;
      node_sec[key][24*(int'(page[7:0])%4)+:24] = 24'(leaf_num[page_index(page)]);
    end

    for (int i = 0; i < region_pages * 64; i++) begin
      if (!ent_has[i]) continue;
      raw = '0;
      raw[0] = ent_valid[i];
      raw[8:2] = 7'(rnd_range(0, 127));
      raw[32:9] = ent_ptr[i];
      key = leaf_num[i/64] * 32 + (i % 64) / 2;
      leaf_sec[key][48*(i%2)+:48] = raw;
    end

    for (int n = 0; n < int_count; n++) begin
      for (int s = 0; s < 64; s++)
      dram_write(int_beat(slot, n, s), make_sector(node_sec[n*64+s], 2'd1, n, s));
    end
    for (int n = 0; n < leaf_count; n++) begin
      for (int s = 0; s < 32; s++)
      dram_write(leaf_beat(slot, n, s), make_sector(leaf_sec[n*32+s], 2'd0, n, s));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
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
      .i_halt            (halt),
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
      .o_scan_valid      (scan_valid),
      .i_scan_ready      (scan_ready),
      .o_scan            (scan_req),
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
  bit skip_err;
  bit mram_shut;
  bit dram_ooo;
  int scan_step;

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
    skip_err = 0;
    dram_ooo = 0;
    scan_step = 3;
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
    skip_err    = 0;
    dram_ooo    = 0;
    scan_step   = 3;
    void'($value$plusargs("SCAN_STEP=%d", scan_step));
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
  // The cycle numbers kept per tag are those of the clock edge at which the
  // copier samples the event.
  bit    cl_open          [CLAIM_ENTRIES];
  line_t cl_line          [CLAIM_ENTRIES];
  int    cl_grant_at      [CLAIM_ENTRIES];
  int    cl_grant_seen    [CLAIM_ENTRIES];
  int    cl_reads_at_grant[CLAIM_ENTRIES];
  int    cl_beats         [CLAIM_ENTRIES];
  bit    cl_read          [CLAIM_ENTRIES];
  int    cl_data_at       [CLAIM_ENTRIES];
  int    cl_drops_at_data [CLAIM_ENTRIES];
  int    claim_count      [    MAX_LINES];
  bit    line_granted     [    MAX_LINES];
  bit    line_read        [    MAX_LINES];
  int    line_pclaims     [    MAX_LINES];
  bit    line_offered     [    MAX_LINES];
  line_t last_claim_line;
  bit    any_claim;
  int    drops_total;
  int    drop_wait_max;
  int    dram_line_reads;
  mptr_t alloc_ptr        [    MAX_LINES];
  int    stop_cyc;

  function automatic bit granted_now(input int t);
    return cl_open[t] && (cl_grant_seen[t] >= 0);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      claim_ready   <= 1'b0;
      claim_granted <= '0;
      for (int t = 0; t < CLAIM_ENTRIES; t++) cl_open[t] = 0;
    end else begin
      for (int t = 0; t < CLAIM_ENTRIES; t++) begin
        if (cl_open[t] && claim_granted[t] && cl_grant_seen[t] < 0) begin
          cl_grant_seen[t] = cyc;
          cl_reads_at_grant[t] = dram_line_reads;
          line_granted[line_index(cl_line[t])] = 1;
        end
      end

      // Drop first: a tag dropped in this cycle may not be claimed again yet
      if (drop_valid) begin
        int t;
        int li;
        int wait_cycles;
        t = int'(drop_tag);
        li = line_index(cl_line[t]);
        if (!cl_open[t]) begin
          fail($sformatf("drop of tag %0d that is not open", t));
        end else if (!granted_now(t)) begin
          fail($sformatf("drop of tag %0d before its grant", t));
        end else if (cl_read[t] && cl_beats[t] != 4) begin
          fail($sformatf("drop of tag %0d before its line data is in", t));
        end else if (cl_read[t]) begin
          // The drop follows the buffered data whatever the walker has answered
          wait_cycles = cyc - cl_data_at[t] - (drops_total - cl_drops_at_data[t]);
          if (wait_cycles > drop_wait_max) drop_wait_max = wait_cycles;
          if (wait_cycles > 3)
            fail($sformatf("drop of tag %0d %0d cycles after its line data", t, wait_cycles));
        end
        if (cl_open[t] && !cl_read[t]) begin
          if (alloc_ptr[li] != '0)
            fail($sformatf("line %h allocated and dropped without a read", cl_line[t]));
          if (ready_pct >= 100 && (stop_cyc < 0 || cl_grant_seen[t] <= stop_cyc - 8))
            fail($sformatf("line %h granted and dropped without a read", cl_line[t]));
        end
        cl_open[t] = 0;
        drops_total++;
      end
      if (claim_valid && claim_ready) begin
        int t;
        int li;
        t  = int'(claim_tag);
        li = line_index(claim_line);
        if (cl_open[t]) fail($sformatf("claim on open tag %0d", t));
        cl_open[t] = 1;
        cl_line[t] = claim_line;
        cl_grant_at[t] = cyc + rnd_range(grant_min, grant_max);
        cl_grant_seen[t] = -1;
        cl_beats[t] = 0;
        cl_read[t] = 0;
        if (li < 0 || !ent_has[li] || !ent_valid[li] || ent_ptr[li] != '0) begin
          fail($sformatf("line %h claimed but has no entry to copy", claim_line));
        end else if (!line_offered[li]) begin
          fail($sformatf("line %h claimed but not offered by a scan", claim_line));
        end else begin
          claim_count[li]++;
          if (claim_count[li] > 1)
            fail($sformatf("line %h claimed %0d times", claim_line, claim_count[li]));
        end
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
  // Answers leave in due order, so they overtake each other when latencies
  // differ.
  int                            prsp_due  [           $];
  logic  [$bits(claim_rsp_t)-1:0] prsp_rsp  [           $];
  int                            prsp_line [           $];
  int                            prsp_pick;
  bit                            pc_out    [CLAIM_ENTRIES];
  mptr_t                         next_ptr;
  bit                            ptr_alloc [     MAX_PTR];
  int                            alloc_lines[          $];
  int                            allocs;
  int                            skips;

  // Leaf scans: each sector answers after the leaf fill, one sector every
  // scan_step cycles, as the walker steps through its leaf frame. A line
  // that a simulated forward took is left out by half of the scans, as if
  // the forward had written its pointer before the scan came by.
  bit                            scan_busy  [SCAN_ENTRIES];
  page_t                         scan_page_of[SCAN_ENTRIES];
  bit                            scan_hidden[   MAX_LINES];
  page_t                         last_scan_page;
  bit                            any_scan;
  int                            scans;
  int                            scan_lines;

  // The walker reads the leaf itself, and a sector that fails its CRC loses
  // the trie, so the scan fails
  function automatic bit leaf_bad(input int slot, input int node);
    logic [127:0] d;
    for (int sec = 0; sec < 32; sec++) begin
      d = dram_read(leaf_beat(slot, node, sec));
      if (d[127:96] != crc_sector(d[95:0], {2'd0, 24'(node), 6'(sec)})) return 1;
    end
    return 0;
  endfunction

  task automatic take_scan(input page_t page, input claim_tag_t tag);
    int pi;
    int li;
    int t0;
    bit bad;
    claim_rsp_t a;
    scan_ans_t ans;
    logic [1:0] mask;
    pi = page_index(page);
    if (job.mode != JOB_COPY) fail($sformatf("scan of %h outside a copy", page));
    if (int'(tag) >= SCAN_ENTRIES || scan_busy[tag]) fail($sformatf("scan on busy id %0d", tag));
    else begin
      scan_busy[tag] = 1;
      scan_page_of[tag] = page;
    end
    if (pi < 0 || leaf_num[pi] == 0) fail($sformatf("scan of %h, which has no leaf", page));
    if (any_scan && page <= last_scan_page) fail($sformatf("scan of %h out of address order", page));
    any_scan = 1;
    last_scan_page = page;
    scans++;
    bad = (pi >= 0) && leaf_bad(int'(job.slot), leaf_num[pi]);
    t0 = cyc + rnd_range(walker_min, walker_max) + rnd_range(dram_lat_min, dram_lat_max);
    for (int sec = 0; sec < 32; sec++) begin
      mask = '0;
      for (int k = 0; k < 2; k++) begin
        li = (pi < 0) ? -1 : pi * 64 + 2 * sec + k;
        if (li >= 0 && ent_has[li] && ent_valid[li] && ent_ptr[li] == '0) begin
          if (forwarded[li] && rnd_range(0, 1) == 0) scan_hidden[li] = 1;
          else mask[k] = 1'b1;
        end
      end
      if (bad || mask != '0 || sec == 31) begin
        ans = '0;
        ans.sector = 5'(sec);
        ans.mask = bad ? 2'b00 : mask;
        ans.last = bad || (sec == 31);
        ans.fail = bad;
        a.rsp = CLAIM_SCAN;
        a.ptr = mptr_t'(ans);
        a.tag = tag;
        prsp_due.push_back(t0 + scan_step * sec);
        prsp_rsp.push_back(a);
        prsp_line.push_back(-1);
        if (bad) break;
      end
    end
  endtask

  // Lines are offered to the copier when their answer leaves
  task automatic scan_answered(input claim_rsp_t a);
    scan_ans_t ans;
    logic [1:0] mask;
    int pi;
    ans = scan_ans_t'(a.ptr);
    mask = ans.mask;
    pi = page_index(scan_page_of[a.tag]);
    for (int k = 0; k < 2; k++) begin
      if (mask[k] && pi >= 0) begin
        line_offered[pi*64+2*int'(ans.sector)+k] = 1;
        scan_lines++;
      end
    end
    if (ans.last) scan_busy[a.tag] = 0;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      pclaim_ready <= 1'b0;
      scan_ready   <= 1'b0;
      prsp_valid   <= 1'b0;
      prsp_due.delete();
      prsp_rsp.delete();
      prsp_line.delete();
      for (int t = 0; t < CLAIM_ENTRIES; t++) pc_out[t] = 0;
      for (int t = 0; t < SCAN_ENTRIES; t++) scan_busy[t] = 0;
    end else begin
      if (scan_valid && scan_ready) take_scan(scan_req.page, scan_req.tag);
      if (pclaim_valid && pclaim_ready) begin
        claim_rsp_t a;
        int li;
        li = line_index(pclaim_line);
        a.tag = pclaim_tag;
        a.ptr = '0;
        a.rsp = CLAIM_SKIP;
        if (pc_out[pclaim_tag]) fail($sformatf("walker claim on tag %0d in flight", pclaim_tag));
        pc_out[pclaim_tag] = 1;
        if (li < 0 || !ent_has[li] || !ent_valid[li] || ent_ptr[li] != '0) begin
          fail($sformatf("walker claim of line %h that has no entry to copy", pclaim_line));
          li = 0;
        end else begin
          if (!line_granted[li])
            fail($sformatf("walker claim of line %h before its interceptor grant", pclaim_line));
          line_pclaims[li]++;
          if (line_pclaims[li] > 1) fail($sformatf("second walker claim of line %h", pclaim_line));
          if (forwarded[li] || alloc_ptr[li] != '0) begin
            a.rsp = CLAIM_SKIP;
            skips++;
          end else if (fail_after >= 0 && allocs >= fail_after) begin
            a.rsp = CLAIM_FAIL;
          end else begin
            a.rsp = CLAIM_ALLOC;
            a.ptr = next_ptr;
            if (int'(next_ptr) >= MAX_PTR) fail("testbench pool pointers out of range");
            else ptr_alloc[next_ptr] = 1;
            alloc_ptr[li] = next_ptr;
            alloc_lines.push_back(li);
            next_ptr = next_ptr + 1 + mptr_t'(rnd_range(0, 2));
            allocs++;
          end
        end
        prsp_due.push_back(cyc + rnd_range(walker_min, walker_max) - 1);
        prsp_rsp.push_back(a);
        prsp_line.push_back(li);
      end

      // One answer a cycle, the first one due. The search sets an index
      // instead of using break, because Icarus does not leave the loop on a
      // break from a block that declares variables and would send two.
      prsp_valid <= 1'b0;
      prsp_pick = -1;
      for (int i = 0; i < prsp_due.size(); i++) begin
        if (prsp_pick < 0 && prsp_due[i] <= cyc) prsp_pick = i;
      end
      if (prsp_pick >= 0) begin
        claim_rsp_t a;
        a = prsp_rsp[prsp_pick];
        // With slow answers and no backpressure the line is read first
        if (prsp_line[prsp_pick] >= 0 && walker_min > 20 && ready_pct >= 100 &&
            !line_read[prsp_line[prsp_pick]])
          fail($sformatf("line %h read after its walker answer", line_at(prsp_line[prsp_pick])));
        prsp_valid <= 1'b1;
        prsp <= a;
        if (a.rsp == CLAIM_SCAN) scan_answered(a);
        else pc_out[a.tag] = 0;
        prsp_due.delete(prsp_pick);
        prsp_rsp.delete(prsp_pick);
        prsp_line.delete(prsp_pick);
      end
      pclaim_ready <= coin();
      scan_ready   <= coin();
    end
  end

  // ---------------------------------------------------------------------------
  // DRAM model
  // ---------------------------------------------------------------------------
  int                        dr_due            [$];
  int                        dr_beat           [$];
  logic [$bits(mem_a_t)-1:0] dr_a              [$];
  int                        pick;
  int                        dram_sector_beats;
  int                        read_wait_max;
  int                        skip_errs;

  always @(posedge clk) begin
    if (!rst_n) begin
      dram_ar_ready <= 1'b0;
      dram_r_valid  <= 1'b0;
      dr_due.delete();
      dr_beat.delete();
      dr_a.delete();
    end else begin
      if (dram_ar_valid && dram_ar_ready) begin
        int due;
        int t;
        int li;
        int wait_cycles;
        due = cyc + rnd_range(dram_lat_min, dram_lat_max) - 1;
        if (!dram_ooo && dr_due.size() > 0 && dr_due[dr_due.size()-1] > due)
          due = dr_due[dr_due.size()-1];
        if (dram_ar.id[5:4] != 2'b10) fail($sformatf("DRAM read with IID %h", dram_ar.id));
        if (!dram_ar.id[3] && dram_ar.id[1:0] == 2'd3 && job.mode == JOB_COPY)
          fail($sformatf("leaf sector read at %h in a copy", dram_ar.addr));
        if (int'(dram_ar.addr[11:4]) + int'(dram_ar.len) > 255) fail("DRAM read crosses 4 KB");
        if (dram_ar.id[3]) begin
          t  = int'(dram_ar.id[2:0]);
          li = line_index(dram_ar.addr[35:6]);
          if (dram_ar.len != 3 || dram_ar.addr[5:0] != 0) fail("line read is not one line");
          if (!cl_open[t] || !granted_now(t) || cl_line[t] != dram_ar.addr[35:6]) begin
            fail($sformatf("line %h read without a granted claim", dram_ar.addr[35:6]));
          end else begin
            // Without backpressure the read leaves two cycles after the
            // grant, later only behind reads of other lines
            wait_cycles = cyc - cl_grant_seen[t] - (dram_line_reads - cl_reads_at_grant[t]);
            if (wait_cycles > read_wait_max) read_wait_max = wait_cycles;
            if (ready_pct >= 100 && wait_cycles > 2)
              fail($sformatf("line %h read %0d cycles after its grant", cl_line[t], wait_cycles));
          end
          if (cl_read[t]) fail($sformatf("second line read under tag %0d", t));
          if (li >= 0) line_read[li] = 1;
          cl_read[t] = 1;
          dram_line_reads++;
        end
        dr_due.push_back(due);
        dr_beat.push_back(0);
        dr_a.push_back(dram_ar);
      end
      dram_ar_ready <= coin();

      // With random timing, beats of bursts with different IDs interleave.
      // Bursts of one ID keep their order.
      dram_r_valid  <= 1'b0;
      pick = -1;
      if (ready_pct >= 100 && !dram_ooo) begin
        if (dr_due.size() > 0 && dr_due[0] <= cyc) pick = 0;
      end else if (dram_ooo || rnd_range(0, 9) != 0) begin
        int eligible[$];
        bit older_same_id;
        mem_a_t ai;
        mem_a_t ak;
        eligible.delete();
        for (int i = 0; i < dr_due.size(); i++) begin
          older_same_id = 0;
          ai = dr_a[i];
          for (int k = 0; k < i; k++) begin
            ak = dr_a[k];
            if (ak.id == ai.id) older_same_id = 1;
          end
          if (dr_due[i] <= cyc && !older_same_id) eligible.push_back(i);
        end
        if (eligible.size() > 0) pick = eligible[rnd_range(0, eligible.size()-1)];
      end
      if (pick >= 0) begin
        mem_a_t a;
        logic [31:0] beat_addr;
        int beat;
        int t;
        int li;
        a = dr_a[pick];
        beat = dr_beat[pick];
        beat_addr = a.addr[35:4] + 32'(beat);
        dram_r_valid <= 1'b1;
        dram_r.id <= a.id;
        dram_r.data <= dram_read(beat_addr);
        dram_r.resp <= AXI_OKAY;
        dram_r.last <= (beat == int'(a.len));
        if (a.id[3]) begin
          t  = int'(a.id[2:0]);
          li = line_index(a.addr[35:6]);
          cl_beats[t]++;
          if (cl_beats[t] == 4) begin
            cl_data_at[t] = cyc;
            cl_drops_at_data[t] = drops_total;
          end
          if (beat == 1 && li >= 0 && forwarded[li] && skip_err) begin
            dram_r.resp <= AXI_SLVERR;
            skip_errs++;
          end else if (line_err_at >= 0 && dram_line_reads > line_err_at && beat == 1 &&
                       li >= 0 && !forwarded[li]) begin
            dram_r.resp <= AXI_SLVERR;
            line_err_at = -1;
          end
        end else begin
          dram_sector_beats++;
        end
        if (beat == int'(a.len)) begin
          dr_due.delete(pick);
          dr_beat.delete(pick);
          dr_a.delete(pick);
        end else begin
          dr_beat[pick] = beat + 1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // MRAM model
  // ---------------------------------------------------------------------------
  // Every write must land on the pool line or tag of a pointer that the
  // walker model allocated, so a discarded buffer cannot reach MRAM unseen.
  logic [$bits(mem_a_t)-1:0] mw_q       [$];
  int                        mb_due     [$];
  logic [$bits(mem_b_t)-1:0] mb_b       [$];
  int                        mw_beat;
  int                        mram_aws;
  int                        mram_b_ok;
  int                        first_b_cyc;
  int                        last_b_cyc;

  task automatic mram_store(input logic [31:0] beat_addr, input logic [127:0] data);
    logic [31:0] off;
    if (beat_addr >= POOL_BEAT0 && beat_addr - POOL_BEAT0 < MAX_PTR * 4) begin
      off = beat_addr - POOL_BEAT0;
      pool_mem[off] = data;
      pool_set[off] = 1;
    end else if (beat_addr >= TAG_BEAT0 && beat_addr - TAG_BEAT0 < MAX_PTR) begin
      off = beat_addr - TAG_BEAT0;
      tag_mem[off] = data;
      tag_set[off] = 1;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      mram_aw_ready <= 1'b0;
      mram_w_ready  <= 1'b0;
      mram_b_valid  <= 1'b0;
      mw_q.delete();
      mb_due.delete();
      mb_b.delete();
      mw_beat = 0;
    end else begin
      if (mram_aw_valid && mram_aw_ready) begin
        logic [31:0] beat_addr;
        logic [31:0] p;
        beat_addr = mram_aw.addr[35:4];
        if (mram_aw.addr[35:30] != 0) fail("MRAM address above 30 bits");
        if (int'(mram_aw.addr[11:4]) + int'(mram_aw.len) > 255) fail("MRAM write crosses 4 KB");
        if (beat_addr >= POOL_BEAT0 && beat_addr - POOL_BEAT0 < MAX_PTR * 4) begin
          p = (beat_addr - POOL_BEAT0) >> 2;
          if (beat_addr[1:0] != 0 || mram_aw.len != 3) fail("pool write is not one line");
        end else if (beat_addr >= TAG_BEAT0 && beat_addr - TAG_BEAT0 < MAX_PTR) begin
          p = beat_addr - TAG_BEAT0;
          if (mram_aw.len != 0) fail("tag write is not one beat");
        end else begin
          p = 0;
          fail($sformatf("MRAM write at %h outside the pool lines and tags", mram_aw.addr));
        end
        if (!ptr_alloc[p]) fail($sformatf("MRAM write for pool line %h never allocated", p));
        mw_q.push_back(mram_aw);
        mram_aws++;
      end
      if (mram_w_valid && mram_w_ready) begin
        if (mw_q.size() == 0) begin
          fail("MRAM W beat before its AW");
        end else begin
          mem_a_t a;
          mem_b_t b;
          a = mw_q[0];
          if (mram_w.strb != '1) fail("MRAM W with partial strobes");
          mram_store(a.addr[35:4] + 32'(mw_beat), mram_w.data);
          if (mram_w.last != (mw_beat == int'(a.len))) fail("MRAM W last in the wrong place");
          if (mw_beat == int'(a.len)) begin
            int due;
            due = cyc + rnd_range(mram_lat_min, mram_lat_max) - 1;
            if (mb_due.size() > 0 && mb_due[mb_due.size()-1] > due) due = mb_due[mb_due.size()-1];
            b.id   = a.id;
            b.resp = AXI_OKAY;
            if (mram_err_at >= 0 && mram_aws > mram_err_at) begin
              b.resp = AXI_SLVERR;
              mram_err_at = -1;
            end
            mb_due.push_back(due);
            mb_b.push_back(b);
            mw_beat = 0;
            void'(mw_q.pop_front());
          end else begin
            mw_beat++;
          end
        end
      end
      // W is taken only behind an accepted AW, as the memory port's W order
      // queue does once it holds an entry.
      mram_aw_ready <= coin() && !mram_shut;
      mram_w_ready  <= coin() && (mw_q.size() > 0);

      mram_b_valid  <= 1'b0;
      if (mb_due.size() > 0 && mb_due[0] <= cyc) begin
        mem_b_t b;
        b = mb_b[0];
        mram_b_valid <= 1'b1;
        mram_b <= b;
        if (b.resp == AXI_OKAY) mram_b_ok++;
        if (first_b_cyc < 0) first_b_cyc = cyc;
        last_b_cyc = cyc;
        void'(mb_due.pop_front());
        void'(mb_b.pop_front());
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Fold and return sinks
  // ---------------------------------------------------------------------------
  // Folds are kept by page position and sector, with bit 2 marking a repeat
  int           fold_seen     [MAX_PAGES*32];
  int           fold_keys;
  int           folds;
  mptr_t        rets          [           $];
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
        int pi;
        int k;
        key = {fold.page, fold.sector};
        pi  = page_index(fold.page);
        if (fold.mask == '0) fail("fold with an empty mask");
        if (pi < 0) begin
          fail($sformatf("fold of page %h outside the regions", fold.page));
        end else begin
          k = pi * 32 + int'(fold.sector);
          if (fold_seen[k] != 0) begin
            fold_seen[k] = fold_seen[k] | int'(fold.mask) | 4;
          end else begin
            fold_seen[k] = int'(fold.mask);
            fold_keys++;
          end
        end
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
  longint wait_cycles_sum;
  longint wait_open_sum;
  longint hold_sum;
  int     holds;
  int     claimed_at       [CLAIM_ENTRIES];

  always @(posedge clk) begin
    if (rst_n && job_on) begin
      int open_now;
      open_now = 0;
      for (int t = 0; t < CLAIM_ENTRIES; t++) open_now += int'(cl_open[t]);
      if (dut.cand_valid) begin
        wait_cycles_sum++;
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
  int halt_at;

  task automatic clear_job_state();
    for (int i = 0; i < MAX_LINES; i++) begin
      claim_count[i]  = 0;
      line_granted[i] = 0;
      line_read[i]    = 0;
      line_pclaims[i] = 0;
      alloc_ptr[i]    = '0;
      scan_hidden[i]  = 0;
      line_offered[i] = 0;
    end
    any_scan = 0;
    scans = 0;
    scan_lines = 0;
    for (int i = 0; i < MAX_PTR; i++) ptr_alloc[i] = 0;
    for (int i = 0; i < MAX_PAGES * 32; i++) fold_seen[i] = 0;
    alloc_lines.delete();
    rets.delete();
    mram_clear();
    any_claim = 0;
    allocs = 0;
    skips = 0;
    fold_keys = 0;
    folds = 0;
    copied = 0;
    mram_aws = 0;
    mram_b_ok = 0;
    dram_line_reads = 0;
    dram_sector_beats = 0;
    skip_errs = 0;
    drops_total = 0;
    drop_wait_max = 0;
    read_wait_max = 0;
    stop_cyc = -1;
    first_b_cyc = -1;
    last_b_cyc = -1;
    next_ptr = 24'h00_0101;
    wait_cycles_sum = 0;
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
        if (stop_cyc < 0) stop_cyc = cyc;
      end else begin
        abort = 1'b0;
      end
      if (halt_at >= 0 && cyc - start_cyc >= halt_at) begin
        halt = 1'b1;
        if (stop_cyc < 0) stop_cyc = cyc;
      end
      @(negedge clk);
    end
    abort = 1'b0;
    halt = 1'b0;
    job_on = 0;
    status = job_status;
    job_cycles = cyc - start_cyc;
    repeat (3) @(negedge clk);
    if (!idle) fail("copier not idle after its job");
    for (int t = 0; t < CLAIM_ENTRIES; t++) if (cl_open[t]) fail($sformatf("tag %0d left open", t));
    if (prsp_due.size() != 0) fail("walker answers left after the job");
    for (int t = 0; t < SCAN_ENTRIES; t++) if (scan_busy[t]) fail($sformatf("scan %0d left open", t));
    if (dr_due.size() != 0 || mb_due.size() != 0 || mw_q.size() != 0)
      fail("memory traffic after the job");
  endtask

  // Engine stop: the copier is halted with claims open and MRAM takes no new
  // write, as behind the cluster's stop gate. The job cannot end, but every
  // claim, walker claim, scan and line read must close, and nothing may stay
  // offered, so that the cluster can drain and reset the unit.
  task automatic run_stop(input int slot, input int stop_at);
    int start_cyc;
    int open_at_stop;
    int n;
    bit quiet;
    clear_job_state();
    @(negedge clk);
    job.mode = JOB_COPY;
    job.slot = slot_t'(slot);
    job.int_count = node_t'(int_count);
    job.leaf_count = node_t'(leaf_count);
    job_valid = 1'b1;
    @(posedge clk);
    while (!job_ready) @(posedge clk);
    start_cyc = cyc;
    job_on = 1;
    @(negedge clk);
    job_valid = 1'b0;

    // Stop once a granted claim is open
    open_at_stop = 0;
    while (!job_done && (cyc - start_cyc < stop_at || open_at_stop == 0)) begin
      open_at_stop = 0;
      for (int t = 0; t < CLAIM_ENTRIES; t++) if (granted_now(t)) open_at_stop++;
      @(negedge clk);
    end
    if (job_done) fail("stop: job ended before the stop");
    halt = 1'b1;
    mram_shut = 1;
    stop_cyc = cyc;

    // Drain without MRAM
    n = 0;
    quiet = 0;
    while (!quiet && n < 20000) begin
      @(negedge clk);
      n++;
      quiet = !claim_valid && !drop_valid && !pclaim_valid && !scan_valid && !dram_ar_valid &&
          (prsp_due.size() == 0) && (dr_due.size() == 0) && (mw_q.size() == 0) &&
          (mb_due.size() == 0);
      for (int t = 0; t < CLAIM_ENTRIES; t++) if (cl_open[t]) quiet = 0;
      for (int t = 0; t < SCAN_ENTRIES; t++) if (scan_busy[t]) quiet = 0;
    end
    if (!quiet) fail($sformatf("stop: requests still open %0d cycles after the stop", n));
    if (job_done) fail("stop: job ended with MRAM writes held back");
    $display("stop: %0d granted claims open at the stop, drained in %0d cycles", open_at_stop, n);

    // The cluster resets the unit once drained
    repeat (5) @(posedge clk);
    rst_n = 1'b0;
    halt = 1'b0;
    mram_shut = 0;
    job_on = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (20) begin
      @(negedge clk);
      check_reset_quiet("after the stop reset");
    end
  endtask

  // Every pool line written holds the DRAM line and a correct tag
  task automatic check_pool(input bit complete);
    int li;
    mptr_t p;
    line_t line;
    logic [511:0] data;
    logic [511:0] got;
    logic [127:0] want;
    for (int i = 0; i < alloc_lines.size(); i++) begin
      li = alloc_lines[i];
      p = alloc_ptr[li];
      line = line_at(li);
      if (!pool_set[int'(p)*4]) begin
        if (complete) fail($sformatf("line %h not written to pool line %h", line, p));
        continue;
      end
      data = dram_line(line);
      for (int b = 0; b < 4; b++)
      got[128*b+:128] = pool_set[int'(p)*4+b] ? pool_mem[int'(p)*4+b] : 'x;
      if (got !== data) fail($sformatf("pool line %h holds wrong data for line %h", p, line));
      want = '0;
      want[29:0] = line;
      want[55:32] = p;
      want[127:96] = crc_tag(data, want);
      if (!tag_set[p]) fail($sformatf("tag of pool line %h missing", p));
      else if (tag_mem[p] !== want)
        fail($sformatf("tag of pool line %h is %h, want %h", p, tag_mem[p], want));
    end
  endtask

  task automatic check_copy_full();
    int expect_lines;
    expect_lines = 0;
    for (int i = 0; i < region_pages * 64; i++) begin
      if (ent_has[i] && ent_valid[i] && ent_ptr[i] == '0 && !scan_hidden[i]) begin
        if (claim_count[i] != 1)
          fail($sformatf("line %h claimed %0d times, want once", line_at(i), claim_count[i]));
        if (!forwarded[i]) expect_lines++;
      end
    end
    if (scans != trie_pages.size()) fail($sformatf("%0d scans for %0d leaves", scans, trie_pages.size()));
    if (allocs != expect_lines) fail($sformatf("%0d allocations, want %0d", allocs, expect_lines));
    if (copied != allocs) fail($sformatf("%0d lines counted as copied, want %0d", copied, allocs));
    if (mram_aws != 2 * allocs) fail($sformatf("%0d MRAM writes for %0d lines", mram_aws, allocs));
    check_pool(1);
  endtask

  task automatic check_folds();
    int want;
    int mask;
    int base;
    int key;
    want = 0;
    for (int i = 0; i < region_pages * 64; i++) begin
      if (!ent_has[i] || !ent_valid[i]) continue;
      base = i - (i % 2);
      mask = 0;
      if (ent_has[base] && ent_valid[base]) mask |= 1;
      if (ent_has[base+1] && ent_valid[base+1]) mask |= 2;
      if ((i % 2 == 1) && (mask & 1)) continue;
      want++;
      key = (i / 64) * 32 + (i % 64) / 2;
      if (fold_seen[key] == 0) fail($sformatf("no fold for sector %h", {line_at(i)} >> 1));
      else if (fold_seen[key] != mask)
        fail($sformatf("fold of sector %h mask %0d, want %0d", {line_at(i)} >> 1, fold_seen[key],
                       mask));
    end
    if (fold_keys != want) fail($sformatf("%0d sectors folded, want %0d", fold_keys, want));
  endtask

  bit ret_want[PRESET_SPAN];

  task automatic check_rets();
    int want;
    int off;
    want = 0;
    for (int i = 0; i < PRESET_SPAN; i++) ret_want[i] = 0;
    for (int i = 0; i < region_pages * 64; i++) begin
      if (ent_has[i] && ent_ptr[i] != '0) begin
        ret_want[int'(ent_ptr[i]-PRESET_BASE)] = 1;
        want++;
      end
    end
    if (rets.size() != want) fail($sformatf("%0d returns, want %0d", rets.size(), want));
    for (int i = 0; i < rets.size(); i++) begin
      off = int'(rets[i] - PRESET_BASE);
      if (rets[i] < PRESET_BASE || off >= PRESET_SPAN || !ret_want[off])
        fail($sformatf("return of pointer %h not in the trie", rets[i]));
      else ret_want[off] = 0;
    end
  endtask

  task automatic check_capture(input bit exact);
    for (int i = 0; i < region_pages * 32; i++) begin
      if ((fold_seen[i] & 3) != 3) begin
        fail($sformatf("capture missed sector %h", {page_at[i/32], 5'(i % 32)}));
      end else if (exact && fold_seen[i] != 3) begin
        fail($sformatf("sector %h captured twice", {page_at[i/32], 5'(i % 32)}));
      end
    end
    if (exact && fold_keys != region_pages * 32)
      fail($sformatf("%0d sectors folded, want %0d", fold_keys, region_pages * 32));
  endtask

  task automatic expect_status(input copy_stat_e got, input copy_stat_e want, input string what);
    if (got != want) fail($sformatf("%s: status %s, want %s", what, got.name(), want.name()));
  endtask

  // Flip one bit of a sector the walk will reach
  task automatic corrupt(input int slot, input bit in_leaf);
    page_t pg;
    logic [31:0] beat_addr;
    pg = trie_pages[rnd_range(trie_pages.size()/3, trie_pages.size()-1)];
    if (in_leaf) beat_addr = leaf_beat(slot, leaf_num[page_index(pg)], rnd_range(0, 31));
    else beat_addr = int_beat(slot, l2_num[pg[23:8]], int'(pg[7:0]) / 4);
    dram_write(beat_addr, dram_read(beat_addr) ^ (128'(1) << rnd_range(0, 127)));
  endtask

  task automatic report_rate(input string name);
    real rate;
    real hold_avg;
    rate = real'(job_cycles) / real'(allocs);
    hold_avg = real'(hold_sum) / real'(holds);
    $display("rate: %s %0.2f cycles per line, %0.1f cycles claim hold, %0d scans", name, rate, hold_avg,
             scans);
    $display(
        "%s run: %0d lines, %0d cycles, grant delay %0d to %0d, walker latency %0d to %0d, DRAM latency %0d to %0d, read wait %0d, drop wait %0d",
        name, allocs, job_cycles, grant_min, grant_max, walker_min, walker_max, dram_lat_min,
        dram_lat_max, read_wait_max, drop_wait_max);
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin
    copy_stat_e st;
    int seed;
    int line_pct;
    real rate;
    real open_avg;
    real hold_avg;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    quick = $test$plusargs("quick");
    rng_state = 32'h1234_5677 ^ (32'(seed) * 32'h9E37_79B9);
    if (rng_state == 0) rng_state = 1;
    errors = 0;
    bad_trie = 0;
    halt_at = -1;
    mram_shut = 0;
    cyc = 0;
    rst_n = 1'b0;
    job_valid = 1'b0;
    job = '0;
    abort = 1'b0;
    halt = 1'b0;
    job_on = 0;
    for (int i = 0; i < SLOT_BEATS; i++) slot_set[i] = 0;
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
             ent_total, int_count, leaf_count);
    run_job(JOB_COPY, 0, -1, st);
    expect_status(st, COPY_OK, "copy");
    check_copy_full();
    $display("copy: %0d lines in %0d cycles, %0d skipped", allocs, job_cycles, skips);

    // Fold and fold-free of the same trie
    run_job(JOB_FOLD, 0, -1, st);
    expect_status(st, COPY_OK, "fold");
    check_folds();
    if (rets.size() != 0 || any_claim) fail("fold made returns or claims");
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

    // Line read error on an allocated line
    line_err_at = 5;
    run_job(JOB_COPY, 1, -1, st);
    expect_status(st, COPY_NODE_BAD, "line read error");
    if (line_err_at >= 0) fail("no line read error given");
    line_err_at = -1;

    // Read errors on lines that a forward took first change nothing
    build_trie(1, 30, 40, 5, 30);
    skip_err = 1;
    run_job(JOB_COPY, 1, -1, st);
    expect_status(st, COPY_OK, "read errors on skipped lines");
    check_copy_full();
    if (skip_errs == 0) fail("no read error given on a skipped line");
    $display("skip errors: %0d read errors on %0d skipped lines", skip_errs, skips);
    skip_err = 0;

    // Corrupt sectors
    build_trie(2, 30, 20, 10, 0);
    corrupt(2, 1);
    bad_trie = 1;
    run_job(JOB_FOLD, 2, -1, st);
    expect_status(st, COPY_NODE_BAD, "fold of a bad leaf");
    check_capture(0);
    // A copy leaves the leaves to the walker, which loses its trie on the bad
    // sector and fails the scan
    run_job(JOB_COPY, 2, -1, st);
    expect_status(st, COPY_EXHAUSTED, "copy of a bad leaf");
    check_pool(0);

    build_trie(0, 30, 20, 10, 0);
    corrupt(0, 0);
    run_job(JOB_FOLD_FREE, 0, -1, st);
    expect_status(st, COPY_NODE_BAD, "fold_free of a bad interior node");
    check_capture(0);

    // Interior count that leaves out the highest child
    build_trie(1, 20, 20, 0, 0);
    int_count = l1_keys.size() + l2_keys.size();
    run_job(JOB_FOLD, 1, -1, st);
    expect_status(st, COPY_NODE_BAD, "interior count below a child");
    check_capture(0);
    bad_trie = 0;

    // Throughput with fixed latencies, no backpressure, prompt grants and
    // prompt walker answers
    knobs_budget();
    line_pct = 85;
    void'($value$plusargs("LINE_PCT=%d", line_pct));
    build_trie(0, 20, line_pct, 0, 0);
    run_job(JOB_COPY, 0, -1, st);
    expect_status(st, COPY_OK, "budget copy");
    check_copy_full();
    report_rate("prompt");
    rate = real'(job_cycles) / real'(allocs);
    if (line_pct >= 50 && rate > 8.0)
      fail($sformatf("copy rate %0.2f cycles per line above 8", rate));

    // The same with grants 0 to 40 cycles late
    knobs_budget();
    grant_min = 0;
    grant_max = 40;
    build_trie(1, 20, line_pct, 0, 0);
    run_job(JOB_COPY, 1, -1, st);
    expect_status(st, COPY_OK, "late-grant copy");
    check_copy_full();
    report_rate("late grants");

    // Late grants and out-of-order line reads: all eight claims must stay
    // open while lines wait, so the rate follows the claim hold time
    knobs_late();
    build_trie(2, 20, line_pct, 0, 0);
    run_job(JOB_COPY, 2, -1, st);
    expect_status(st, COPY_OK, "out-of-order copy");
    check_copy_full();
    report_rate("out of order");
    open_avg = real'(wait_open_sum) / real'(wait_cycles_sum);
    hold_avg = real'(hold_sum) / real'(holds);
    rate = real'(job_cycles) / real'(allocs);
    $display("out of order run: %0.2f claims open while lines wait, %0.2f hold per 8", open_avg,
             hold_avg / 8.0);
    if (open_avg < 7.5)
      fail($sformatf("%0.2f claims open on average while lines wait, want 8", open_avg));
    if (rate > 1.25 * hold_avg / 8.0 + 1.0)
      fail($sformatf("rate %0.2f cycles per line well above the claim hold bound %0.2f", rate,
                     hold_avg / 8.0));

    // Walker answers that lag the line data: claims drop at the data and the
    // buffers wait for their answers
    knobs_budget();
    walker_min = 60;
    walker_max = 100;
    build_trie(0, 20, line_pct, 0, 10);
    run_job(JOB_COPY, 0, -1, st);
    expect_status(st, COPY_OK, "slow-answer copy");
    check_copy_full();
    report_rate("slow answers");

    // Abort and pause with prompt timing: every granted claim is read and
    // dropped
    knobs_budget();
    grant_max = 20;
    build_trie(1, 20, line_pct, 0, 10);
    run_job(JOB_COPY, 1, 3000, st);
    expect_status(st, COPY_ABORTED, "prompt abort");
    check_pool(0);
    if (allocs == 0) fail("abort before any line was copied");
    halt_at = 3000;
    run_job(JOB_COPY, 1, -1, st);
    halt_at = -1;
    check_pool(0);
    if (allocs == 0) fail("pause before any line was copied");
    $display("stops: %0d lines allocated before the pause", allocs);

    // Engine stop with claims open, then a full copy after the reset
    knobs_random();
    build_trie(2, 20, line_pct, 0, 10);
    run_stop(2, 2000);
    knobs_budget();
    run_job(JOB_COPY, 2, -1, st);
    expect_status(st, COPY_OK, "copy after the stop");
    check_copy_full();

    if (errors == 0) $display("PASS seed %0d", seed);
    else $display("FAIL: %0d errors, seed %0d", errors, seed);
    $finish;
  end

endmodule
