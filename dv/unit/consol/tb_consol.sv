// =============================================================================
// tb_consol.sv : unit testbench for the consolidator
// =============================================================================

`timescale 1ns / 1ps

module tb_consol;
  import fj_cpr_pkg::*;

  localparam int SLOTS = 48;
  localparam int LINES = SLOTS * 64;
  localparam int POOL_LINES = 4096;
  localparam ma_t ARENA_BASE = 30'h0008_0000;
  localparam int ARENA_PAGES = 16;
  localparam int INT_NODES = 16;
  localparam int SLOT_PAGES = 12;
  localparam int MAX_LEAF = 64;
  localparam ma_t POOL_BASE = 30'h0010_0000;
  localparam ma_t TAG_BASE = 30'h0014_0000;
  localparam int WATCHDOG = 20_000_000;

  // Line states in a trie
  localparam int S_NONE = 0;
  localparam int S_VALID = 1;
  localparam int S_MARK = 2;
  localparam int S_RANGE = 3;

  // Root header CRC: as computed, inverted (marked), or with bit 0 flipped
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

  function automatic int rnd_pct(int pct);
    return int'(rnd() % 100) < pct;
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
  // DUT and MRAM model
  // ---------------------------------------------------------------------------
  cfg_t             cfg;
  logic             start;
  chain_ent_t       entry_a;
  chain_ent_t       entry_b;
  arena_t           arena_out;
  logic       [1:0] level;
  logic             done;
  chain_ent_t       result;
  logic             mram_err;
  logic             node_bad;
  logic             fold_valid;
  logic             fold_ready;
  fold_req_t        fold;
  logic             lost;
  line_t            lost_line;
  logic             ret_valid;
  logic             ret_ready;
  mptr_t            ret_ptr;
  logic             idle;

  logic             aw_valid;
  logic             aw_ready;
  mem_a_t           aw;
  logic             w_valid;
  logic             w_ready;
  mem_w_t           w;
  logic             b_valid;
  mem_b_t           b;
  logic             ar_valid;
  logic             ar_ready;
  mem_a_t           ar;
  logic             r_valid;
  mem_r_t           r;

  fj_consol u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_cfg          (cfg),
      .i_start        (start),
      .i_entry_a      (entry_a),
      .i_entry_b      (entry_b),
      .i_arena        (arena_out),
      .i_level        (level),
      .o_done         (done),
      .o_result       (result),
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

  function automatic logic [31:0] sec_crc(logic [95:0] payload, int pool, int node, int sector);
    logic [127:0] v;
    v = {2'(pool), 24'(node), 6'(sector), payload};
    return crc_beat(32'hFFFF_FFFF, v) ^ 32'hFFFF_FFFF;
  endfunction

  function automatic logic [127:0] make_tag(logic [511:0] data, line_t line, int ptr);
    logic [127:0] t;
    logic [ 31:0] c;
    t = '0;
    t[29:0] = line;
    t[55:32] = 24'(ptr);
    c = 32'hFFFF_FFFF;
    for (int k = 0; k < 4; k++) c = crc_beat(c, data[128*k+:128]);
    c = crc_beat(c, t);
    t[127:96] = c ^ 32'hFFFF_FFFF;
    return t;
  endfunction

  // ---------------------------------------------------------------------------
  // Arena layout
  // ---------------------------------------------------------------------------
  function automatic ma_t arena_base(int a);
    return ARENA_BASE + ma_t'(a * ARENA_PAGES * 4096);
  endfunction

  function automatic ma_t int_addr(int a, int n);
    return arena_base(a) + ma_t'(n * 1024);
  endfunction

  function automatic ma_t leaf_addr(int a, int n);
    return arena_base(a) + ma_t'(INT_NODES * 1024 + n * 512);
  endfunction

  function automatic ma_t int_hdr_addr(int a, int n);
    return arena_base(a) + ma_t'(SLOT_PAGES * 4096 + n * 16);
  endfunction

  function automatic ma_t leaf_hdr_addr(int a, int n);
    return arena_base(a) + ma_t'(SLOT_PAGES * 4096 + (INT_NODES + n) * 16);
  endfunction

  // ---------------------------------------------------------------------------
  // Scenario model: page slots in address order and two tries over them
  // ---------------------------------------------------------------------------
  int                            page_of        [     SLOTS];
  int                            st             [         2] [LINES];
  int                            ptr_of         [         2] [LINES];
  int                            tag_bad        [         2] [LINES];
  bit                            leaf_bad       [         2] [SLOTS];
  int                            bad_l2         [         2];
  int                            root_crc_of    [         2];
  bit                            ptr_used       [POOL_LINES];
  int                            arena_of       [         2];
  gen_t                          first_of       [         2];
  gen_t                          last_of        [         2];
  bit                            full_of        [         2];
  int                            ints_of        [         2];
  int                            leaves_of      [         2];
  bit                            bad_line_rd    [         2] [LINES];
  bit                            bad_leaf_rd    [         2] [SLOTS];

  // Expected result
  int                            exp_kind       [     LINES];
  int                            exp_ptr        [     LINES];
  bit                            exp_lost       [     LINES];
  int                            exp_ret        [POOL_LINES];
  bit                            exp_poison;
  int                            exp_root_crc;

  // Double error injected into the writer's leaf buffer
  bit                            wr_ecc_armed;
  bit                            wr_ecc_pending;
  bit                            wr_ecc_done;
  int                            wr_ecc_skip;
  int                            wr_ecc_addr;

  // Observed
  int                            got_ret        [POOL_LINES];
  line_t                         lost_seen      [     LINES];
  logic  [$bits(fold_req_t)-1:0] fold_seen      [     LINES];
  int                            n_lost;
  int                            n_fold;
  int                            aw_order;
  int                            int_hdr_order  [ INT_NODES];
  int                            leaf_hdr_order [  MAX_LEAF];
  int                            stray_aw;
  int                            r_beats;
  int                            fold_ready_pct;
  int                            ret_ready_pct;

  function automatic line_t line_at(int i);
    return line_t'({24'(page_of[i/64]), 6'(i % 64)});
  endfunction

  function automatic int slot_l2(int s);
    return page_of[s] >> 8;
  endfunction

  // Distinct pages over two root entries and several level 1 and level 2 nodes
  task automatic pick_pages();
    int p;
    int tmp;
    bit dup;
    int roots[2];
    int l1s  [3];
    roots[0] = int'(rnd() % 4);
    roots[1] = roots[0] + 1 + int'(rnd() % 100);
    l1s[0]   = int'(rnd() % 3);
    l1s[1]   = l1s[0] + 1 + int'(rnd() % 50);
    l1s[2]   = 200 + int'(rnd() % 56);
    for (int s = 0; s < SLOTS; s++) begin
      do begin
        p   = (roots[rnd()%2] << 16) | (l1s[rnd()%3] << 8) | int'(rnd() % 256);
        dup = 1'b0;
        for (int k = 0; k < s; k++) if (page_of[k] == p) dup = 1'b1;
      end while (dup);
      page_of[s] = p;
    end
    for (int i = 0; i < SLOTS; i++) begin
      for (int j = 0; j + 1 < SLOTS - i; j++) begin
        if (page_of[j] > page_of[j+1]) begin
          tmp = page_of[j];
          page_of[j] = page_of[j+1];
          page_of[j+1] = tmp;
        end
      end
    end
  endtask

  function automatic int take_ptr();
    int p;
    do p = 1 + int'(rnd() % (POOL_LINES - 1)); while (ptr_used[p]);
    ptr_used[p] = 1'b1;
    return p;
  endfunction

  // Fill trie t: page_pct of the slots hold a leaf, line_pct of their lines
  task automatic fill_trie(input int t, input int page_pct, input int line_pct, input int mark_pct,
                           input int range_pct);
    int i;
    for (int s = 0; s < SLOTS; s++) begin
      if (rnd_pct(page_pct)) begin
        for (int k = 0; k < 64; k++) begin
          i = s * 64 + k;
          if (rnd_pct(line_pct)) begin
            if (rnd_pct(mark_pct)) begin
              st[t][i] = S_MARK;
              ptr_of[t][i] = 0;
            end else if (rnd_pct(range_pct)) begin
              st[t][i] = S_RANGE;
              ptr_of[t][i] = POOL_LINES + int'(rnd() % 1000);
            end else begin
              st[t][i] = S_VALID;
              ptr_of[t][i] = take_ptr();
            end
          end
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Arena and pool images
  // ---------------------------------------------------------------------------
  function automatic bit slot_used(int t, int s);
    for (int k = 0; k < 64; k++) if (st[t][s*64+k] != S_NONE) return 1'b1;
    return 1'b0;
  endfunction

  // Node payload, filled by the caller
  logic [95:0] wn_pl[64];

  task automatic write_node(input ma_t a, input ma_t ha, input int pool, input int n,
                            input int beats, input int lvl, input int prefix, input gen_t gen,
                            input bit bad);
    logic [127:0] v;
    logic [127:0] hdr;
    logic [ 31:0] c;
    c = 32'hFFFF_FFFF;
    for (int s = 0; s < beats; s++) begin
      v = {sec_crc(wn_pl[s], pool, n, s), wn_pl[s]};
      u_mram.poke(a + ma_t'(16 * s), v);
      c = crc_beat(c, v);
    end
    hdr = '0;
    hdr[1:0] = 2'(lvl);
    hdr[31:8] = 24'(prefix);
    hdr[55:32] = 24'(n);
    hdr[79:64] = bad ? gen ^ 16'h0040 : gen;
    hdr[127:96] = crc_beat(c, hdr) ^ 32'hFFFF_FFFF;
    u_mram.poke(ha, hdr);
  endtask

  int leaf_num[SLOTS];
  int l1_num  [  256];
  int l2_num  [65536];

  task automatic write_trie(input int t);
    int n_leaf;
    int n_int;
    int a;
    int i;
    int l2;
    int l1;
    logic [95:0] pl[64];
    logic [47:0] ent[2];
    logic [511:0] d;
    logic [127:0] tg;
    a = arena_of[t];
    // Numbers: leaves in a scrambled order, interior nodes after the root
    n_leaf = 1;
    n_int = 1;
    for (int s = 0; s < SLOTS; s++) leaf_num[s] = 0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (slot_used(t, s)) begin
        leaf_num[s] = n_leaf;
        n_leaf++;
      end
    end
    for (int k = 0; k < 256; k++) l1_num[k] = 0;
    for (int s = 0; s < SLOTS; s++) begin
      l2_num[slot_l2(s)] = 0;
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (leaf_num[s] != 0) begin
        if (l1_num[page_of[s]>>16] == 0) begin
          l1_num[page_of[s]>>16] = n_int;
          n_int++;
        end
        if (l2_num[slot_l2(s)] == 0) begin
          l2_num[slot_l2(s)] = n_int;
          n_int++;
        end
      end
    end
    ints_of[t]   = n_int;
    leaves_of[t] = n_leaf;

    // Leaves and their lines
    for (int s = 0; s < SLOTS; s++) begin
      if (leaf_num[s] != 0) begin
        for (int k = 0; k < 32; k++) begin
          for (int e = 0; e < 2; e++) begin
            i = s * 64 + 2 * k + e;
            ent[e] = '0;
            if (st[t][i] != S_NONE) begin
              ent[e][0] = 1'b1;
              ent[e][1] = rnd() % 2;
              ent[e][8:2] = 7'(rnd());
              ent[e][32:9] = 24'(ptr_of[t][i]);
            end
            if (st[t][i] == S_VALID) begin
              d = {
                rnd(),
                rnd(),
                rnd(),
                rnd(),
                rnd(),
                rnd(),
                rnd(),
                rnd(),
                rnd(),
                rnd(),
                rnd(),
                rnd(),
                rnd(),
                rnd(),
                rnd(),
                rnd()
              };
              // Failing tags: a flipped data bit, a wrong line, a wrong pointer
              tg = make_tag(
                  d,
                  line_at(
                      i
                  ) ^ line_t'(tag_bad[t][i] == 2),
                  ptr_of[t][i] ^ int'(tag_bad[t][i] == 3)
              );
              if (tag_bad[t][i] == 1) d[rnd()%512] ^= 1'b1;
              for (int q = 0; q < 4; q++) begin
                u_mram.poke(POOL_BASE + ma_t'(ptr_of[t][i] * 64 + 16 * q), d[128*q+:128]);
              end
              u_mram.poke(TAG_BASE + ma_t'(ptr_of[t][i] * 16), tg);
            end
          end
          wn_pl[k] = {ent[1], ent[0]};
        end
        write_node(leaf_addr(a, leaf_num[s]), leaf_hdr_addr(a, leaf_num[s]), 0, leaf_num[s], 32, 0,
                   page_of[s], last_of[t], leaf_bad[t][s]);
      end
    end

    // Level 2 nodes
    for (int s = 0; s < SLOTS; s++) begin
      l2 = slot_l2(s);
      if (leaf_num[s] != 0 && leaf_num_first(s)) begin
        for (int k = 0; k < 64; k++) wn_pl[k] = '0;
        for (int q = 0; q < SLOTS; q++) begin
          if (leaf_num[q] != 0 && slot_l2(q) == l2) begin
            wn_pl[(page_of[q]&255)/4][24*((page_of[q]&255)%4)+:24] = 24'(leaf_num[q]);
          end
        end
        write_node(int_addr(a, l2_num[l2]), int_hdr_addr(a, l2_num[l2]), 1, l2_num[l2], 64, 1,
                   l2 << 8, last_of[t], bad_l2[t] == l2);
      end
    end

    // Level 1 nodes and the root
    for (int k = 0; k < 64; k++) pl[k] = '0;
    for (int r0 = 0; r0 < 256; r0++) begin
      if (l1_num[r0] != 0) begin
        for (int k = 0; k < 64; k++) wn_pl[k] = '0;
        for (int q = 0; q < SLOTS; q++) begin
          if (leaf_num[q] != 0 && (page_of[q] >> 16) == r0) begin
            l1 = (page_of[q] >> 8) & 255;
            wn_pl[l1/4][24*(l1%4)+:24] = 24'(l2_num[slot_l2(q)]);
          end
        end
        write_node(int_addr(a, l1_num[r0]), int_hdr_addr(a, l1_num[r0]), 1, l1_num[r0], 64, 2,
                   r0 << 16, last_of[t], 1'b0);
        pl[r0/4][24*(r0%4)+:24] = 24'(l1_num[r0]);
      end
    end
    for (int k = 0; k < 64; k++) wn_pl[k] = pl[k];
    write_node(int_addr(a, 0), int_hdr_addr(a, 0), 1, 0, 64, 3, 0, last_of[t], 1'b0);
    tg = u_mram.peek(int_hdr_addr(a, 0));
    if (root_crc_of[t] == ROOT_MARKED) tg[127:96] = ~tg[127:96];
    if (root_crc_of[t] == ROOT_CORRUPT) tg[96] = ~tg[96];
    u_mram.poke(int_hdr_addr(a, 0), tg);
  endtask

  // First slot of a level 2 node among the used ones
  function automatic bit leaf_num_first(int s);
    for (int q = 0; q < s; q++) if (leaf_num[q] != 0 && slot_l2(q) == slot_l2(s)) return 1'b0;
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Expected union, returns and lost lines
  // ---------------------------------------------------------------------------
  // State of line i on side t as the merge sees it: 0 none, 1 valid with
  // a good tag, 2 lost mark, 3 unknown, 4 valid with a failing tag
  function automatic int seen(int t, int i);
    int s;
    s = i / 64;
    if (root_crc_of[t] == ROOT_CORRUPT) return 0;
    if (bad_l2[t] == slot_l2(s) && slot_used(t, s)) return 0;
    if ((leaf_bad[t][s] || bad_leaf_rd[t][s]) && slot_used(t, s)) return 3;
    case (st[t][i])
      S_VALID: return (tag_bad[t][i] != 0 || bad_line_rd[t][i]) ? 4 : 1;
      S_MARK:  return 2;
      S_RANGE: return 3;
      default: return 0;
    endcase
  endfunction

  task automatic compute_expected();
    int sa;
    int sb;
    int keep;
    for (int p = 0; p < POOL_LINES; p++) exp_ret[p] = 0;
    for (int i = 0; i < LINES; i++) begin
      sa = seen(0, i);
      sb = seen(1, i);
      exp_kind[i] = 0;
      exp_ptr[i] = 0;
      exp_lost[i] = 1'b0;
      // The side that gives the line
      keep = (sb != 0) ? 1 : 0;
      if (sb != 0 && (sa == 1 || sa == 4)) exp_ret[ptr_of[0][i]]++;
      case ((sb != 0) ? sb : sa)
        1: begin
          exp_kind[i] = 1;
          exp_ptr[i]  = ptr_of[keep][i];
        end
        2: exp_kind[i] = 2;
        3: begin
          exp_kind[i] = 2;
          exp_lost[i] = 1'b1;
        end
        4: begin
          exp_kind[i] = 2;
          exp_lost[i] = 1'b1;
          exp_ret[ptr_of[keep][i]]++;
        end
        default: ;
      endcase
    end
    exp_poison = side_unknown(1) || (side_unknown(0) && !full_of[1]);
    if (wr_ecc_armed) exp_root_crc = ROOT_CORRUPT;
    else if (exp_poison) exp_root_crc = ROOT_MARKED;
    else exp_root_crc = ROOT_GOOD;
  endtask

  // A failed interior node, or a root that is marked or fails
  function automatic bit side_unknown(int t);
    return (bad_l2[t] >= 0 && l2_used(t, bad_l2[t])) || (root_crc_of[t] != ROOT_GOOD);
  endfunction

  function automatic bit l2_used(int t, int l2);
    for (int s = 0; s < SLOTS; s++) if (slot_l2(s) == l2 && slot_used(t, s)) return 1'b1;
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n) begin
      if (ret_valid && ret_ready) begin
        if (int'(ret_ptr) < POOL_LINES) got_ret[ret_ptr]++;
        else fail($sformatf("returned pointer %0d outside the pool", ret_ptr));
      end
      if (fold_valid && fold_ready && n_fold < LINES) begin
        fold_seen[n_fold] = fold;
        n_fold++;
      end
      if (r_valid) r_beats++;
      if (lost && n_lost < LINES) begin
        lost_seen[n_lost] = lost_line;
        n_lost++;
      end
      if (aw_valid && aw_ready) begin
        if (aw.addr < 36'(arena_base(
                int'(arena_out)
            )) || aw.addr >= 36'(arena_base(
                int'(arena_out) + 1
            ))) begin
          stray_aw++;
        end
        for (int n = 0; n < INT_NODES; n++) begin
          if (aw.addr == 36'(int_hdr_addr(int'(arena_out), n))) int_hdr_order[n] = aw_order;
        end
        for (int n = 0; n < MAX_LEAF; n++) begin
          if (aw.addr == 36'(leaf_hdr_addr(int'(arena_out), n))) leaf_hdr_order[n] = aw_order;
        end
        aw_order++;
      end
    end
  end

  always @(posedge clk) begin
    fold_ready <= rnd_pct(fold_ready_pct);
    ret_ready  <= rnd_pct(ret_ready_pct);
  end

  // ---------------------------------------------------------------------------
  // Double error in the writer's leaf buffer
  // ---------------------------------------------------------------------------
  // The first two check bits of one stored word (50 data bits) are flipped
  // right after it is written. The data stay intact, so every result line is
  // as expected, and only the root CRC and the node-bad flag show the error.
  always @(negedge clk) begin
    if (wr_ecc_pending) begin
      u_dut.u_wr.u_leaf_ram.flip_bit(6'(wr_ecc_addr), 6'd50);
      u_dut.u_wr.u_leaf_ram.flip_bit(6'(wr_ecc_addr), 6'd51);
      wr_ecc_pending = 1'b0;
      wr_ecc_done    = 1'b1;
    end else if (wr_ecc_armed && !wr_ecc_done && u_dut.u_wr.leaf_wr_en) begin
      if (wr_ecc_skip == 0) begin
        wr_ecc_addr    = int'(u_dut.u_wr.leaf_wr_addr);
        wr_ecc_pending = 1'b1;
      end else begin
        wr_ecc_skip--;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Result decode, independent of the RTL
  // ---------------------------------------------------------------------------
  int dec_kind[LINES];
  int dec_ptr[LINES];
  int dec_leaves;
  int dec_ints;
  int dec_leaf_next;

  // Reads a node, checks its sectors and header, and returns its payload
  logic [95:0] rn_pl[64];

  task automatic read_node(input string name, input ma_t a, input ma_t ha, input int pool,
                           input int n, input int beats, input int lvl, input int prefix,
                           input int root_crc);
    logic [127:0] v;
    logic [127:0] hdr;
    logic [ 31:0] c;
    c = 32'hFFFF_FFFF;
    for (int s = 0; s < 64; s++) rn_pl[s] = '0;
    for (int s = 0; s < beats; s++) begin
      v = u_mram.peek(a + ma_t'(16 * s));
      if (v[127:96] != sec_crc(v[95:0], pool, n, s)) begin
        fail($sformatf("%s: node %0d pool %0d sector %0d CRC", name, n, pool, s));
      end
      rn_pl[s] = v[95:0];
      c = crc_beat(c, v);
    end
    hdr = u_mram.peek(ha);
    c   = crc_beat(c, {32'd0, hdr[95:0]}) ^ 32'hFFFF_FFFF;
    case (root_crc)
      ROOT_MARKED: begin
        if (hdr[127:96] != ~c) fail($sformatf("%s: root CRC %h is not marked", name, hdr[127:96]));
      end
      ROOT_CORRUPT: begin
        if (hdr[127:96] == c || hdr[127:96] == ~c)
          fail($sformatf("%s: root CRC %h is correct or marked", name, hdr[127:96]));
      end
      default: begin
        if (hdr[127:96] != c) fail($sformatf("%s: node %0d pool %0d header CRC", name, n, pool));
      end
    endcase
    if (hdr[1:0] != 2'(lvl) || hdr[31:8] != 24'(prefix) || hdr[55:32] != 24'(n) ||
        hdr[79:64] != last_of[1] || hdr[7:2] != 0 || hdr[63:56] != 0 || hdr[95:80] != 0) begin
      fail($sformatf("%s: node %0d pool %0d header fields %h", name, n, pool, hdr));
    end
  endtask

  task automatic decode(input string name);
    logic [95:0] root[64];
    logic [95:0] n1[64];
    logic [95:0] n2[64];
    logic [95:0] lf[64];
    int c1;
    int c2;
    int cl;
    int page;
    int i;
    int slot;
    logic [47:0] e;
    for (int k = 0; k < LINES; k++) begin
      dec_kind[k] = 0;
      dec_ptr[k]  = 0;
    end
    dec_leaves = 0;
    dec_ints = 1;
    dec_leaf_next = 1;
    read_node(name, int_addr(arena_out, 0), int_hdr_addr(arena_out, 0), 1, 0, 64, 3, 0,
              exp_root_crc);
    for (int k = 0; k < 64; k++) root[k] = rn_pl[k];
    for (int x = 0; x < 256; x++) begin
      c1 = int'(root[x/4][24*(x%4)+:24]);
      if (c1 == 0) continue;
      if (c1 >= int'(result.ints)) begin
        fail($sformatf("%s: root child %0d past the count", name, c1));
        continue;
      end
      dec_ints++;
      if (int_hdr_order[c1] > int_hdr_order[0]) fail($sformatf("%s: root before a child", name));
      read_node(name, int_addr(arena_out, c1), int_hdr_addr(arena_out, c1), 1, c1, 64, 2, x << 16,
                ROOT_GOOD);
      for (int k = 0; k < 64; k++) n1[k] = rn_pl[k];
      for (int y = 0; y < 256; y++) begin
        c2 = int'(n1[y/4][24*(y%4)+:24]);
        if (c2 == 0) continue;
        if (c2 >= int'(result.ints)) begin
          fail($sformatf("%s: level 1 child %0d past the count", name, c2));
          continue;
        end
        dec_ints++;
        if (int_hdr_order[c2] > int_hdr_order[c1]) fail($sformatf("%s: parent before child", name));
        read_node(name, int_addr(arena_out, c2), int_hdr_addr(arena_out, c2), 1, c2, 64, 1,
                  (x << 16) | (y << 8), ROOT_GOOD);
        for (int k = 0; k < 64; k++) n2[k] = rn_pl[k];
        for (int z = 0; z < 256; z++) begin
          cl = int'(n2[z/4][24*(z%4)+:24]);
          if (cl == 0) continue;
          page = (x << 16) | (y << 8) | z;
          if (cl != dec_leaf_next) fail($sformatf("%s: leaf %0d out of address order", name, cl));
          dec_leaf_next = cl + 1;
          if (cl >= int'(result.leaves)) begin
            fail($sformatf("%s: leaf %0d past the count", name, cl));
            continue;
          end
          dec_leaves++;
          if (leaf_hdr_order[cl] > int_hdr_order[c2])
            fail($sformatf("%s: parent before leaf", name));
          read_node(name, leaf_addr(arena_out, cl), leaf_hdr_addr(arena_out, cl), 0, cl, 32, 0,
                    page, ROOT_GOOD);
          for (int k = 0; k < 64; k++) lf[k] = rn_pl[k];
          slot = -1;
          for (int s = 0; s < SLOTS; s++) if (page_of[s] == page) slot = s;
          if (slot < 0) begin
            fail($sformatf("%s: leaf for page %h that no input holds", name, page));
            continue;
          end
          for (int k = 0; k < 64; k++) begin
            e = lf[k/2][48*(k%2)+:48];
            i = slot * 64 + k;
            if (e[0]) begin
              dec_kind[i] = (e[32:9] == 0) ? 2 : 1;
              dec_ptr[i]  = int'(e[32:9]);
              if (e[8:1] != 0 || e[47:33] != 0)
                fail($sformatf("%s: entry %0d fields %h", name, i, e));
            end else if (e != 0) begin
              fail($sformatf("%s: invalid entry %0d not zero", name, i));
            end
          end
        end
      end
    end
    if (dec_leaf_next != int'(result.leaves)) begin
      fail($sformatf("%s: leaf count %0d, highest leaf %0d", name, result.leaves, dec_leaf_next - 1
           ));
    end
    if (dec_ints != int'(result.ints)) begin
      fail($sformatf("%s: interior count %0d, %0d found", name, result.ints, dec_ints));
    end
    // Interior numbers follow the write order, root last
    for (int n = 2; n < dec_ints; n++) begin
      if (int_hdr_order[n] < int_hdr_order[n-1])
        fail($sformatf("%s: interior %0d written early", name, n));
    end
  endtask

  // ---------------------------------------------------------------------------
  // One merge
  // ---------------------------------------------------------------------------
  int last_cycles;
  int last_lines;

  task automatic clear_model();
    for (int t = 0; t < 2; t++) begin
      for (int i = 0; i < LINES; i++) begin
        st[t][i] = S_NONE;
        ptr_of[t][i] = 0;
        tag_bad[t][i] = 0;
        bad_line_rd[t][i] = 1'b0;
      end
      for (int s = 0; s < SLOTS; s++) begin
        leaf_bad[t][s] = 1'b0;
        bad_leaf_rd[t][s] = 1'b0;
      end
      bad_l2[t]      = -1;
      full_of[t]     = 1'b0;
      root_crc_of[t] = ROOT_GOOD;
    end
    for (int p = 0; p < POOL_LINES; p++) ptr_used[p] = 1'b0;
    arena_of[0] = int'(rnd() % 8);
    do arena_of[1] = int'(rnd() % 8); while (arena_of[1] == arena_of[0]);
    first_of[0] = 16'(100 + rnd() % 50);
    last_of[0]  = first_of[0] + 16'(rnd() % 30);
    first_of[1] = last_of[0] + 16'd1 + 16'(rnd() % 3);
    last_of[1]  = first_of[1] + 16'(rnd() % 30);
    pick_pages();
  endtask

  task automatic run_merge(input string name, input bit expect_err);
    int t0;
    int n_ret;
    int li;
    int out;
    int nl;
    line_t ln;
    fold_req_t fr;
    do out = int'(rnd() % 8); while (out == arena_of[0] || out == arena_of[1]);
    arena_out = arena_t'(out);
    // Stale bytes in the result arena must all be overwritten
    for (int k = 0; k < ARENA_PAGES * 256; k++) u_mram.poke(arena_base(out) + ma_t'(16 * k), '1);
    compute_expected();
    if (expect_err) u_mram.fail_write(leaf_addr(out, 1));
    for (int p = 0; p < POOL_LINES; p++) got_ret[p] = 0;
    n_lost = 0;
    n_fold = 0;
    for (int n = 0; n < INT_NODES; n++) int_hdr_order[n] = -1;
    for (int n = 0; n < MAX_LEAF; n++) leaf_hdr_order[n] = -1;
    aw_order = 0;
    stray_aw = 0;
    r_beats = 0;

    entry_a = '0;
    entry_a.valid = 1'b1;
    entry_a.level = CKLVL_MINUTE;
    entry_a.full = full_of[0];
    entry_a.arena = arena_t'(arena_of[0]);
    entry_a.first_gen = first_of[0];
    entry_a.last_gen = last_of[0];
    entry_a.ints = node_t'(ints_of[0]);
    entry_a.leaves = node_t'(leaves_of[0]);
    entry_b = '0;
    entry_b.valid = 1'b1;
    entry_b.level = CKLVL_SECOND;
    entry_b.full = full_of[1];
    entry_b.arena = arena_t'(arena_of[1]);
    entry_b.first_gen = first_of[1];
    entry_b.last_gen = last_of[1];
    entry_b.ints = node_t'(ints_of[1]);
    entry_b.leaves = node_t'(leaves_of[1]);
    level = CKLVL_MINUTE;

    while (!idle) @(posedge clk);
    @(posedge clk);
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    t0 = cyc;
    while (!done) @(posedge clk);
    last_cycles = cyc - t0;
    @(posedge clk);
    repeat (5) @(posedge clk);

    if (u_mram.bad_access != 0) fail($sformatf("%s: MRAM model saw a protocol error", name));
    if (stray_aw != 0) fail($sformatf("%s: %0d writes outside the result arena", name, stray_aw));
    if (mram_err != expect_err) fail($sformatf("%s: MRAM error flag %0b", name, mram_err));
    if (expect_err) begin
      $display("%s: error flag seen after %0d cycles", name, last_cycles);
      return;
    end
    if (node_bad != (exp_poison || wr_ecc_armed))
      fail($sformatf("%s: node-bad flag %0b, expected %0b", name, node_bad,
                     exp_poison || wr_ecc_armed));
    if (wr_ecc_armed && !wr_ecc_done) fail($sformatf("%s: buffer error was not injected", name));
    if (!result.valid || result.level != CKLVL_MINUTE || result.arena != arena_out ||
        result.full != (full_of[0] | full_of[1]) || result.first_gen != first_of[0] ||
        result.last_gen != last_of[1] || result.rsvd0 != 0 || result.rsvd1 != 0) begin
      fail($sformatf("%s: result entry %h", name, result));
    end

    decode(name);
    nl = 0;
    for (int i = 0; i < LINES; i++) begin
      if (exp_kind[i] != 0) nl++;
      if (dec_kind[i] != exp_kind[i] || dec_ptr[i] != exp_ptr[i]) begin
        fail($sformatf(
             "%s: line %h kind %0d ptr %0d, expected kind %0d ptr %0d (A %0d/%0d, B %0d/%0d)",
             name,
             line_at(
                 i
             ),
             dec_kind[i],
             dec_ptr[i],
             exp_kind[i],
             exp_ptr[i],
             seen(
                 0, i
             ),
             ptr_of[0][i],
             seen(
                 1, i
             ),
             ptr_of[1][i]
             ));
      end
    end
    last_lines = nl;

    n_ret = 0;
    for (int p = 0; p < POOL_LINES; p++) begin
      n_ret += got_ret[p];
      if (got_ret[p] != exp_ret[p]) begin
        fail($sformatf(
             "%s: pointer %0d returned %0d times, expected %0d", name, p, got_ret[p], exp_ret[p]));
      end
    end

    li = 0;
    for (int i = 0; i < LINES; i++) begin
      if (exp_lost[i]) begin
        if (li >= n_lost || li >= n_fold) begin
          fail($sformatf("%s: lost line %h not reported", name, line_at(i)));
        end else begin
          if (lost_seen[li] != line_at(i)) begin
            fail($sformatf(
                 "%s: lost report %0d is %h, expected %h", name, li, lost_seen[li], line_at(i)));
          end
          ln = line_at(i);
          fr = fold_seen[li];
          if (fr.page != ln[29:6] || fr.sector != ln[5:1] || fr.mask != (ln[0] ? 2'b10 : 2'b01)) begin
            fail($sformatf("%s: fold %0d wrong", name, li));
          end
        end
        li++;
      end
    end
    if (n_lost != li || n_fold != li) begin
      fail($sformatf("%s: %0d lost and %0d folds, expected %0d", name, n_lost, n_fold, li));
    end
    $display("%s: %0d lines, %0d returns, %0d lost, poison %0b, root CRC %0d, %0d cycles", name,
             nl, n_ret, li, exp_poison, exp_root_crc, last_cycles);
  endtask

  // The result of the last merge becomes trie A of a new merge with a fresh
  // trie B, and is read as it was written. Pool pointers stay taken, so B
  // shares none with A.
  task automatic merge_again(input string name, input int a_root);
    int i;
    arena_of[0]    = int'(arena_out);
    last_of[0]     = last_of[1];
    ints_of[0]     = int'(result.ints);
    leaves_of[0]   = int'(result.leaves);
    full_of[0]     = result.full;
    root_crc_of[0] = a_root;
    for (int k = 0; k < LINES; k++) begin
      st[0][k]     = (dec_kind[k] == 1) ? S_VALID : (dec_kind[k] == 2) ? S_MARK : S_NONE;
      ptr_of[0][k] = dec_ptr[k];
      tag_bad[0][k] = 0;
      bad_line_rd[0][k] = 1'b0;
      st[1][k] = S_NONE;
      ptr_of[1][k] = 0;
      tag_bad[1][k] = 0;
      bad_line_rd[1][k] = 1'b0;
    end
    for (int q = 0; q < SLOTS; q++) begin
      leaf_bad[0][q] = 1'b0;
      leaf_bad[1][q] = 1'b0;
      bad_leaf_rd[0][q] = 1'b0;
      bad_leaf_rd[1][q] = 1'b0;
    end
    bad_l2[0] = -1;
    bad_l2[1] = -1;
    full_of[1] = 1'b0;
    root_crc_of[1] = ROOT_GOOD;
    do arena_of[1] = int'(rnd() % 8); while (arena_of[1] == arena_of[0]);
    first_of[1] = last_of[0] + 16'd1 + 16'(rnd() % 3);
    last_of[1]  = first_of[1] + 16'(rnd() % 30);
    fill_trie(1, 40, 30, 0, 0);
    for (int k = 0; k < 60; k++) begin
      i = any_line(0, S_VALID);
      if (i >= 0 && st[1][i] == S_NONE) begin
        st[1][i] = S_VALID;
        ptr_of[1][i] = take_ptr();
      end
    end
    write_trie(1);
    u_mram.clear_errors();
    wr_ecc_armed = 1'b0;
    run_merge(name, 1'b0);
  endtask

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------
  function automatic int any_line(int t, int want);
    int i;
    for (int k = 0; k < 4 * LINES; k++) begin
      i = int'(rnd() % LINES);
      if (st[t][i] == want) return i;
    end
    return -1;
  endfunction

  function automatic int any_slot(int t);
    int s;
    for (int k = 0; k < 400; k++) begin
      s = int'(rnd() % SLOTS);
      if (slot_used(t, s)) return s;
    end
    return -1;
  endfunction

  task automatic scenario(input string name, input int kind);
    int i;
    int s;
    clear_model();
    case (kind)
      // Dense tries with a large overlap, used for the rate
      9: begin
        fill_trie(0, 100, 80, 0, 0);
        fill_trie(1, 70, 50, 0, 0);
      end
      // One side empty
      7: fill_trie(0, 40, 30, 2, 0);
      8: fill_trie(1, 40, 30, 2, 0);
      default: begin
        fill_trie(0, 40, 30, (kind == 1) ? 10 : 0, (kind == 1) ? 5 : 0);
        fill_trie(1, 40, 30, (kind == 1) ? 10 : 0, (kind == 1) ? 5 : 0);
      end
    endcase
    // Both tries hold some of the same lines
    if (kind != 7 && kind != 8) begin
      for (int k = 0; k < 60; k++) begin
        i = any_line(0, S_VALID);
        if (i >= 0 && st[1][i] == S_NONE) begin
          st[1][i] = S_VALID;
          ptr_of[1][i] = take_ptr();
        end
      end
    end
    case (kind)
      // Failing tags: kept lines of both sides and lines that B replaces
      2: begin
        for (int k = 0; k < 12; k++) begin
          i = any_line(k % 2, S_VALID);
          if (i >= 0) tag_bad[k%2][i] = 1 + k % 3;
        end
      end
      // A failing leaf on each side
      3: begin
        s = any_slot(0);
        if (s >= 0) leaf_bad[0][s] = 1'b1;
        s = any_slot(1);
        if (s >= 0) leaf_bad[1][s] = 1'b1;
      end
      // A failing level 2 node in A, B not full, then B full, then in B
      4, 5: begin
        s = any_slot(0);
        if (s >= 0) bad_l2[0] = slot_l2(s);
        full_of[1] = (kind == 5);
      end
      6: begin
        s = any_slot(1);
        if (s >= 0) bad_l2[1] = slot_l2(s);
      end
      // A marked root in A, B not full, then B full
      12, 13: begin
        root_crc_of[0] = ROOT_MARKED;
        full_of[1] = (kind == 13);
      end
      // A marked root in B, with a failing leaf below it
      14: begin
        root_crc_of[1] = ROOT_MARKED;
        s = any_slot(1);
        if (s >= 0) leaf_bad[1][s] = 1'b1;
      end
      default: ;
    endcase
    write_trie(0);
    write_trie(1);
    u_mram.clear_errors();
    case (kind)
      // Error responses on a line read and on a leaf body read
      10: begin
        i = any_line(1, S_VALID);
        if (i >= 0) begin
          bad_line_rd[1][i] = 1'b1;
          u_mram.fail_read(POOL_BASE + ma_t'(ptr_of[1][i] * 64));
        end
        s = any_slot(0);
        if (s >= 0) begin
          bad_leaf_rd[0][s] = 1'b1;
          u_mram.fail_read(leaf_addr(arena_of[0], leaf_number(0, s)));
        end
      end
      default: ;
    endcase
    wr_ecc_armed   = (kind == 15);
    wr_ecc_pending = 1'b0;
    wr_ecc_done    = 1'b0;
    wr_ecc_skip    = int'(rnd() % 20);
    run_merge(name, kind == 11);
    wr_ecc_armed = 1'b0;
  endtask

  // Leaf number that write_trie gave slot s
  function automatic int leaf_number(int t, int s);
    int n;
    n = 1;
    for (int q = SLOTS - 1; q > s; q--) if (slot_used(t, q)) n++;
    return n;
  endfunction


  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  int seed;
  bit quick;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    quick = $test$plusargs("quick");
    rng_state = 32'h9E37_79B9 ^ 32'(seed * 7919);
    u_mram.rng_state = 32'h1234_5678 ^ 32'(seed);
    errors = 0;
    cyc = 0;
    start = 1'b0;
    wr_ecc_armed = 1'b0;
    wr_ecc_pending = 1'b0;
    wr_ecc_done = 1'b0;
    fold_ready_pct = 70;
    ret_ready_pct = 70;
    cfg = '0;
    cfg.meta_int_nodes = 24'(INT_NODES);
    cfg.meta_slot_pages = 24'(SLOT_PAGES);
    cfg.mram_arena_base = ARENA_BASE;
    cfg.mram_arena_pages = 18'(ARENA_PAGES);
    cfg.mram_pool_base = POOL_BASE;
    cfg.mram_pool_lines = 24'(POOL_LINES);
    cfg.mram_tag_base = TAG_BASE;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    // Icarus takes about a minute per case, so its quick run keeps four
    scenario("marks", 1);
    scenario("bad_tags", 2);
    scenario("bad_leaf", 3);
    scenario("bad_int_b", 6);
    if (!quick) begin
      scenario("clean", 0);
      scenario("bad_int_a", 4);
      scenario("bad_int_a_full", 5);
      scenario("empty_b", 7);
      scenario("empty_a", 8);
      scenario("read_err", 10);
      scenario("write_err", 11);
      scenario("marked_a", 12);
      merge_again("marked_a, merged again", ROOT_MARKED);
      scenario("marked_a_full", 13);
      scenario("marked_b", 14);
      scenario("wr_ecc", 15);
      merge_again("wr_ecc, merged again", ROOT_CORRUPT);
      for (int k = 0; k < 4; k++) scenario($sformatf("random_%0d", k), int'(rnd() % 7));
      // Rate at a fixed latency of 40 with no backpressure
      u_mram.lat_min = 40;
      u_mram.lat_max = 40;
      u_mram.ready_pct = 100;
      u_mram.stick_pct = 100;
      fold_ready_pct = 100;
      ret_ready_pct = 100;
      scenario("rate", 9);
      $display("rate: %0d lines in %0d cycles, %0d.%02d cycles per line, %0d read beats",
               last_lines, last_cycles, last_cycles / last_lines,
               (100 * last_cycles / last_lines) % 100, r_beats);
    end

    if (errors == 0) $display("PASS: seed %0d", seed);
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
