// =============================================================================
// cases_merge_loss.svh : merges of corrupted roots and pool exhaustion
// =============================================================================

localparam int ML_PAGES = 4;
localparam int ML_SET = 200;
localparam int ML_PERIOD = 2500;
localparam int ML_RATIO = 2;
localparam int ML_CONSOL = 32'h0202;
localparam int ML_GAP = 16;
localparam int ML_LEAVES = 2 * ML_PAGES;
localparam int ML_INTS = 3;

// Read waits of a checkpoint (10.1) and an allowance for the applies and
// merges, which have no bound of their own. The allowance is twice the
// 7.6 cycles per line of the apply unit at MRAM latency 40.
localparam int ML_LINE_READ = 72;
localparam int ML_LEAF_READ = 520;
localparam int ML_NODE_READ = 2 * 1032;
localparam int ML_MOVE = 16;
localparam int ML_SLOT_FORMAT = 3584;
localparam int ML_TAIL = 80000;

int ml_lines [ML_SET];
bit ml_stop;
bit ml_done;
bit ml_under [MCK_POOL];
int ml_ptr   [MCK_LINES];
int ml_ptr_n;
int ml_free  [MCK_POOL];
int ml_refs  [MCK_POOL];

// -----------------------------------------------------------------------------
// Start, traffic and trie walk
// -----------------------------------------------------------------------------
// Two regions of four pages in one megabyte, so every trie has one level-1
// and one level-2 node below its root
task automatic ml_start();
  longint s_before;
  int w_before, nodes, slot;
  logic [31:0] g;
  prog_region(0, DATA_BASE, ML_PAGES);
  prog_region(1, DATA_BASE + 36'(32 * 4096), ML_PAGES);
  for (int r = 2; r < 4; r++) prog_region(r, 36'd0, 0);
  prog_ring(RING_BASE, 64);
  meta_need(nodes, slot);
  prog_meta(META_BASE, slot, nodes);
  reg_write(R_UNDO_PERIOD, 32'(ML_PERIOD));
  prog_ratio(ML_RATIO);
  reg_write(R_CONSOL_RATIO, 32'(ML_CONSOL));
  prog_mram_sized(0, 0, 0);
  reg_write(R_IRQ_ENABLE, IRQ_ALL);
  mck_on = 1;
  one_gen_done = -1;
  for (int i = 0; i < 64; i++) bnd_gen[i] = -1;
  sb_decode_both();
  s_before = sb_max_valid();
  mck_start_slot = sb_max_slot();
  w_before = sbw_n;
  sbw_start = sbw_n;
  mck_check_older = 0;
  enable_engine();
  reg_read(R_GEN, g);
  mck_last_gen = int'(g[15:0]);
  mck_watch_seen = u_ref.adv_count;
  check_start_mram(s_before, w_before);
  mck_check_older = 1;
  guard_refresh();
endtask

task automatic ml_traffic();
  logic [35:0] a;
  int r;
  while (!ml_stop) begin
    a = {prot_line(ml_lines[urand(ML_SET)]), 6'd0};
    r = urand(16);
    if (r == 0) u_hint.push(a);
    else if (r == 1) read_line(urand(64), a);
    else if (r < 6) write_rand_legal(urand(64), a);
    else write_rand_line(urand(64), a);
    wait_cycles(1 + urand(2 * ML_GAP));
  end
  ml_done = 1;
endtask

function automatic int ml_child(input int a, input int n, input int k);
  return int'(mbeat(node_addr(a, 0, n) + 30'((k / 4) * 16)) >> (24 * (k % 4))) & 32'hFF_FFFF;
endfunction

// Pool pointers of an entry, read below its root whatever the header CRCs
// say. Lost marks and pointers outside the pool are left out.
task automatic ml_walk(input logic [127:0] en);
  int a, ints, leaves, c1, c2, lf, ptr;
  logic [127:0] sec;
  logic [47:0] le;
  a = ent_arena(en);
  ints = ent_ints(en);
  leaves = ent_leaves(en);
  ml_ptr_n = 0;
  for (int k1 = 0; k1 < 256; k1++) begin
    c1 = ml_child(a, 0, k1);
    if (c1 == 0 || c1 >= ints) continue;
    for (int k2 = 0; k2 < 256; k2++) begin
      c2 = ml_child(a, c1, k2);
      if (c2 == 0 || c2 >= ints) continue;
      for (int k3 = 0; k3 < 256; k3++) begin
        lf = ml_child(a, c2, k3);
        if (lf == 0 || lf >= leaves) continue;
        for (int x = 0; x < 64; x++) begin
          sec = mbeat(node_addr(a, 1, lf) + 30'((x / 2) * 16));
          le = x % 2 == 0 ? sec[47:0] : sec[95:48];
          ptr = int'(le[32:9]);
          if (!le[0] || ptr < 1 || ptr >= mr_pool_lines || ml_ptr_n >= MCK_LINES) continue;
          ml_ptr[ml_ptr_n] = ptr;
          ml_ptr_n++;
        end
      end
    end
  end
endtask

function automatic int ml_current();
  if (sb_ok[0] && (!sb_ok[1] || sb_seq[0] > sb_seq[1])) return 0;
  if (sb_ok[1]) return 1;
  return -1;
endfunction

function automatic int ml_entry(input int s, input int level, input int first, input int last);
  logic [127:0] en;
  if (s < 0) return -1;
  for (int e = 0; e < sb_len[s]; e++) begin
    en = sb_ent[s][e];
    if (int'(en[2:1]) == level && int'(en[31:16]) == first && ent_last(en) == last) return e;
  end
  return -1;
endfunction

// -----------------------------------------------------------------------------
// Corruption by entry identity
// -----------------------------------------------------------------------------
// Waits for a chain entry of the given level and generations after every
// superblock, until GEN passes gen_limit
task automatic ml_find(input int level, input int first, input int last, input int gen_limit,
                       output int s, output int e);
  int seen;
  logic [31:0] g;
  s = -1;
  e = -1;
  seen = -1;
  g = 0;
  while (e < 0 && int'(g[15:0]) <= gen_limit) begin
    if (sbw_done != seen) begin
      seen = sbw_done;
      sb_decode_both();
      s = ml_current();
      e = ml_entry(s, level, first, last);
    end
    if (e < 0) begin
      wait_cycles(64);
      reg_read(R_GEN, g);
    end
  end
endtask

// One bit of the root header flipped, after its pointers have been listed
task automatic ml_corrupt(input int s, input int e, input int k, input string what, output int lines);
  logic [127:0] en;
  logic [29:0] h;
  int a, b;
  string full;
  en = sb_ent[s][e];
  a = ent_arena(en);
  full = en[3] ? " full" : "";

  // Full checks stop, and once the last one queued has run, the decoder of
  // the write guard skips corrupted and marked roots
  mck_on = 0;
  wait_cycles(2);
  wait (!ck_pend_full && !ck_req);
  mck_skip_marked = 1;
  mck_bad_ent[k] = en[47:16];

  ml_walk(en);
  lines = ml_ptr_n;
  for (int i = 0; i < ml_ptr_n; i++) ml_under[ml_ptr[i]] = 1;
  h = hdr_addr(a, 0, 0);
  b = urand(128);
  u_mram.flip_bits(36'(h), b, 1);
  $display("[%0d] merge_root_loss: %s: [L%0d %0d-%0d%s] in arena %0d, bit %0d of its root header at %h flipped, %0d pool lines below it",
           cycle, what, en[2:1], en[31:16], ent_last(en), full, a, b, h, lines);
endtask

// -----------------------------------------------------------------------------
// Pool audit
// -----------------------------------------------------------------------------
// Every pool line is free between head and tail of the current superblock or
// held by one of its entries, exactly once, unless it was below a corrupted root
task automatic ml_audit(input string what);
  logic [31:0] p;
  logic [511:0] d;
  int cur, k, last_k, n, w, t, bad_lines, free_n, held_n, leaks, doubles, excused;
  bit line_ok;
  string first;
  sb_decode_both();
  cur = ml_current();
  check(cur >= 0, {what, ": no valid superblock"});
  if (cur < 0) return;
  for (int i = 0; i < mr_pool_lines; i++) begin
    ml_free[i] = 0;
    ml_refs[i] = 0;
  end

  // Ring from head to tail
  p = sb_head[cur];
  n = 0;
  last_k = -1;
  line_ok = 0;
  bad_lines = 0;
  free_n = 0;
  while (p != sb_tail[cur] && n <= ring_lines() * 15) begin
    k = int'(p[30:4]);
    if (k != last_k) begin
      d = ring_line(k);
      line_ok = ring_line_ok(d);
      if (!line_ok) bad_lines++;
      last_k = k;
    end
    w = int'(d[32*int'(p[3:0])+:24]);
    if (line_ok && w != 0) begin
      ml_free[w]++;
      free_n++;
    end
    p = pos_next(p);
    n++;
  end
  check(n <= ring_lines() * 15, $sformatf("%s: tail of slot %0d not reached from its head", what, cur));

  // Chain entries, read below marked and corrupted roots alike
  held_n = 0;
  for (int e = 0; e < sb_len[cur] && e < MCK_CHAIN; e++) begin
    ml_walk(sb_ent[cur][e]);
    for (int i = 0; i < ml_ptr_n; i++) ml_refs[ml_ptr[i]]++;
    held_n += ml_ptr_n;
  end

  leaks = 0;
  doubles = 0;
  excused = 0;
  first = "";
  for (int i = 1; i < mr_pool_lines; i++) begin
    t = ml_free[i] + ml_refs[i];
    if (t == 0 && ml_under[i]) begin
      excused++;
    end else if (t == 0) begin
      leaks++;
      if (first == "") first = $sformatf("pool line %0d is neither free nor held", i);
    end else if (t > 1) begin
      doubles++;
      if (first == "") first = $sformatf("pool line %0d is free %0d times and held %0d times", i, ml_free[i],
                                         ml_refs[i]);
    end
  end
  $display("[%0d] %s: slot %0d seq %0d, chain %0d, %0d pool lines free, %0d held, %0d out below the corrupted roots, %0d leaked, %0d in double use, %0d bad ring lines",
           cycle, what, cur, sb_seq[cur], sb_len[cur], free_n, held_n, excused, leaks, doubles, bad_lines);
  check(leaks == 0 && doubles == 0, $sformatf(
        "%s: %0d of %0d pool lines leaked and %0d in double use in slot %0d seq %0d, first: %s", what, leaks,
        mr_pool_lines - 1, doubles, cur, sb_seq[cur], first));
endtask

// -----------------------------------------------------------------------------
// merge_root_loss
// -----------------------------------------------------------------------------
task automatic t_merge_root_loss();
  int g0, s, e, lines1, lines2, c, c0, ab, ab0, commits, aborts, after_abort, det, seen;
  int gap_max, watch, max_gap, idle, n;
  longint t0, last_commit;
  bit found, aborted, marked1, marked2, stalled;
  logic [35:0] addr;
  logic [31:0] st, fp;
  logic [127:0] en;
  int pick[MCK_LINES];
  string name;
  name = "merge_root_loss";
  if (REDO_EN == 0 || CONSOLIDATOR_EN == 0) begin
    check(0, {name, " needs the consolidator"});
    return;
  end
  ml_start();
  if (errors != 0) finish_test();
  check(mr_p == 512 && mr_pool_lines == 3 * mr_p + 1, $sformatf("%s: P %0d and a pool of %0d lines", name, mr_p,
        mr_pool_lines));
  g0 = mck_last_gen;

  // Longest gap between two commits: the consolidation steps after a commit,
  // a full checkpoint that meets exhaustion, its fold, the applies of a whole
  // chain, the boundary with copy start and slot format, and a full
  // checkpoint that commits
  gap_max = 3 * 2 * mr_p * ML_MOVE + 2 * (mr_p * ML_LINE_READ + ML_LEAVES * ML_LEAF_READ + ML_INTS * ML_NODE_READ) +
      ML_LEAVES * ML_LEAF_READ + ML_INTS * ML_NODE_READ + MCK_CHAIN * mr_p * ML_MOVE +
      (ML_RATIO + 1) * ML_PERIOD + ML_SLOT_FORMAT * u_ref.cfg_slot_pages;
  watch = gap_max + ML_TAIL;

  // Random set of protected lines
  for (int j = 0; j < mr_p; j++) pick[j] = j;
  for (int i = 0; i < ML_SET; i++) begin
    s = i + urand(mr_p - i);
    ml_lines[i] = pick[s];
    pick[s] = pick[i];
  end
  for (int i = 0; i < MCK_POOL; i++) ml_under[i] = 0;
  ml_stop = 0;
  ml_done = 0;
  fork
    ml_traffic();
  join_none

  // Minute of the start capture and the next second. If an entry never
  // appears the case cannot be set up, and the test fails here.
  ml_find(1, g0, g0 + 1, g0 + 8, s, e);
  check(e >= 0 && s >= 0 && sb_ent[s][e >= 0 ? e : 0][3], $sformatf("%s: no full minute [L1 %0d-%0d] in the chain by generation %0d",
        name, g0, g0 + 1, g0 + 8));
  if (e < 0) finish_test();
  ml_corrupt(s, e, 0, "first root", lines1);
  check(lines1 == mr_p, $sformatf("%s: full minute holds %0d pool lines, expected %0d", name, lines1, mr_p));

  // Minute of one second, four generations on
  ml_find(1, g0 + 4, g0 + 4, g0 + 12, s, e);
  check(e >= 0, $sformatf("%s: no minute [L1 %0d-%0d] in the chain by generation %0d", name, g0 + 4, g0 + 4,
        g0 + 12));
  if (e < 0) finish_test();
  ml_corrupt(s, e, 1, "second root", lines2);

  // Commits go on through the merges and any exhaustion (10.8, 10.13.1)
  $display("[%0d] %s: watching %0d cycles, at most %0d cycles between commits", cycle, name, watch, gap_max);
  cnt_read(CNT_COMMITS, c0);
  cnt_read(CNT_REDO_ABORTS, ab0);
  c = c0;
  ab = ab0;
  t0 = cycle;
  last_commit = cycle;
  max_gap = 0;
  aborted = 0;
  after_abort = 0;
  marked1 = 0;
  marked2 = 0;
  stalled = 0;
  seen = sbw_done;
  while (cycle - t0 < longint'(watch)) begin
    wait_cycles(256);
    cnt_read(CNT_COMMITS, commits);
    cnt_read(CNT_REDO_ABORTS, aborts);
    if (commits != c) begin
      if (int'(cycle - last_commit) > max_gap) max_gap = int'(cycle - last_commit);
      last_commit = cycle;
      if (aborted) after_abort += commits - c;
      c = commits;
    end
    if (aborts != ab) begin
      aborted = 1;
      cr_find(EV_REDO_ABORT, -1, found, det, addr);
      $display("[%0d] %s: %0d REDO_ABORT since the second root, newest held with detail %0d, %0d commits", cycle,
               name, aborts - ab0, found ? det : -1, commits - c0);
      ab = aborts;
    end

    // Results of the merges that read a corrupted root carry a marked root (10.13.1)
    if (sbw_done != seen) begin
      seen = sbw_done;
      sb_decode_both();
      s = ml_current();
      for (int i = 0; s >= 0 && i < sb_len[s]; i++) begin
        en = sb_ent[s][i];
        if (!marked1 && en[2:1] == 2'd2 && int'(en[31:16]) == g0 && ent_last(en) > g0 + 1) begin
          marked1 = 1;
          check(root_marked(ent_arena(en)), $sformatf("%s: hour [L2 %0d-%0d] merged over the corrupted root is not marked",
                name, g0, ent_last(en)));
          $display("[%0d] %s: hour [L2 %0d-%0d] in seq %0d", cycle, name, g0, ent_last(en), sb_seq[s]);
        end
        if (!marked2 && en[2:1] == 2'd1 && int'(en[31:16]) == g0 + 4 && ent_last(en) > g0 + 4) begin
          marked2 = 1;
          check(root_marked(ent_arena(en)), $sformatf("%s: minute [L1 %0d-%0d] merged over the corrupted root is not marked",
                name, g0 + 4, ent_last(en)));
          $display("[%0d] %s: minute [L1 %0d-%0d] in seq %0d", cycle, name, g0 + 4, ent_last(en), sb_seq[s]);
        end
      end
    end

    if (cycle - last_commit > longint'(gap_max)) begin
      stalled = 1;
      reg_read(R_REDO_STATUS, st);
      reg_read(R_FREE_PLACES, fp);
      fail($sformatf("%s: no redo commit for %0d cycles, bound %0d, with %0d REDO_ABORT since the second root (REDO_STATUS %h, FREE_PLACES %0d)",
                     name, cycle - last_commit, gap_max, aborts - ab0, st, fp));
      break;
    end
  end
  if (int'(cycle - last_commit) > max_gap) max_gap = int'(cycle - last_commit);
  $display("[%0d] %s: %0d commits and %0d REDO_ABORT in %0d cycles, longest gap %0d, %0d commits after the first abort",
           cycle, name, c - c0, ab - ab0, cycle - t0, max_gap, after_abort);
  if (!stalled && aborted)
    check(after_abort >= 2, $sformatf("%s: %0d commits after the first REDO_ABORT", name, after_abort));
  if (!marked1 || !marked2)
    $display("[%0d] %s: merge result not seen: hour %0b, minute %0b", cycle, name, marked1, marked2);

  // Quiet MRAM port, then the audit
  ml_stop = 1;
  wait (ml_done);
  l2_idle();
  idle = 0;
  n = 0;
  while (idle < 256 && n < 50000) begin
    @(posedge clk);
    n++;
    if (mp_wr_open == 0 && mp_rd_open == 0 && m_awvalid !== 1'b1 && m_arvalid !== 1'b1) idle++;
    else idle = 0;
  end
  $display("[%0d] %s: MRAM port idle for %0d cycles before the audit", cycle, name, idle);
  ml_audit({name, ": end"});
  end_checks();
endtask

// -----------------------------------------------------------------------------
// Registration
// -----------------------------------------------------------------------------
initial begin
  test_names.push_back("merge_root_loss");
end

initial begin : run_merge_root_loss
  wait (tests_go);
  if (test_name == "merge_root_loss") begin
    t_merge_root_loss();
    finish_test();
  end
end
