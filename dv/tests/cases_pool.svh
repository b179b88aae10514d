// =============================================================================
// cases_pool.svh : free-list recovery after lost ring lines
// =============================================================================

localparam int PB_PAGES      = 2;
localparam int PB_REGION1    = 8;
localparam int PB_UNDO_PAGES = 64;
localparam int PB_RING_PAGES = 16;
localparam int PB_PERIOD     = 2000;
localparam int PB_RATIO      = 2;
localparam int PB_SWEEP      = PB_PERIOD * PB_RATIO;
localparam int PB_BAD_LINES  = 4;
// The run ends within the 32 boundary snapshots of the reference model, so the
// capture entry is still compared where nothing commits after it
localparam int PB_RUN_GENS   = 22;
localparam int PB_POLL       = 1000;
localparam int PB_RUN_LIMIT  = 600000;
localparam int PB_FAULTS     = 4;

// Traffic
bit          pb_stop;
bit          pb_done;
int          pb_order      [MCK_LINES];

// Log entries read so far
int          pb_serial;
bit          pb_overflow;
int          pb_faults;
int          pb_commits;
int          pb_capture_gen;
int          pb_exhausts;
int          pb_lost;
int          pb_applied;
int          pb_bad_seen   [PB_BAD_LINES];
longint      pb_gap_max;

// Exhaustion abort with no commit after it yet
bit          pb_open;
bit          pb_open_late;
int          pb_open_gen;
int          pb_open_lost;
int          pb_open_applied;
longint      pb_open_cycle;

// Generation and advance count at the start, for the generation of a logged GIN
int          pb_gen0;
int          pb_adv0;

// Audit accounts
int          pb_free_n     [MCK_POOL];
int          pb_held_n     [MCK_POOL];
bit          pb_bad_ptr    [MCK_POOL];

function automatic int pb_bad_line(input int i);
  return 21 + 3 * i;
endfunction

task automatic pb_fault(input string msg);
  pb_faults++;
  if (pb_faults <= PB_FAULTS) fail(msg);
endtask

// -----------------------------------------------------------------------------
// Start
// -----------------------------------------------------------------------------
// Two regions of two pages (P = 256), a pool of 2P + 1 lines and a free ring
// of 16 pages, with undo advances from the period
task automatic pb_start();
  longint s_before;
  int w_before, nodes, slot;
  logic [31:0] g;
  prog_layout(PB_PAGES, PB_UNDO_PAGES);
  prog_region(1, DATA_BASE + 36'(PB_REGION1 * 4096), PB_PAGES);
  meta_need(nodes, slot);
  prog_meta(META_BASE, slot, nodes);
  reg_write(R_UNDO_PERIOD, 32'(PB_PERIOD));
  prog_ratio(PB_RATIO);
  prog_mram_sized(2 * 2 * PB_PAGES * 64 + 1, PB_RING_PAGES * 960, 0);
  check(mr_p == 256 && mr_pool_lines == 2 * mr_p + 1 && mr_ring_pages == PB_RING_PAGES, $sformatf(
        "layout: P %0d, pool %0d lines, ring %0d pages", mr_p, mr_pool_lines, mr_ring_pages));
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
  pb_gen0 = mck_last_gen;
  pb_adv0 = u_ref.adv_count;
  check_start_mram(s_before, w_before);
  mck_check_older = 1;
  guard_refresh();
endtask

// Generation that held interval gin, from the GEN reads after each advance
function automatic int pb_gen_at(input int gin);
  for (int g = mck_last_gen; g > pb_gen0 && g > mck_last_gen - 64; g--)
  if (bnd_gen[g%64] == g && u_ref.start_gin + bnd_adv[g%64] - pb_adv0 <= gin) return g;
  return pb_gen0;
endfunction

// -----------------------------------------------------------------------------
// Traffic
// -----------------------------------------------------------------------------
// Every protected line once per redo interval, in a new order each time
task automatic pb_traffic();
  longint t0;
  int k, x;
  t0 = cycle;
  while (!pb_stop) begin
    for (int j = 0; j < mr_p; j++) pb_order[j] = j;
    for (int j = mr_p - 1; j > 0; j--) begin
      k = urand(j + 1);
      x = pb_order[j];
      pb_order[j] = pb_order[k];
      pb_order[k] = x;
    end
    for (int j = 0; j < mr_p; j++) begin
      while (cycle < t0 + longint'(j * PB_SWEEP / mr_p)) @(posedge clk);
      write_rand_line(j % 16, {prot_line(pb_order[j]), 6'd0});
    end
    t0 += PB_SWEEP;
  end
  pb_done = 1;
endtask

// -----------------------------------------------------------------------------
// Event log
// -----------------------------------------------------------------------------
// With 452 usable lines and checkpoints of at most P = 256 lines, the
// recovery after an exhaustion abort always reaches P usable places, by
// applies or with the chain empty. The checkpoint after it therefore commits,
// and it is that of the trie which took the folded lines, whose generation is
// GEN at the abort. The chain is empty only after such an apply, so every
// exhaustion abort meets a chain that is not empty and must be followed by
// at least one apply.
task automatic pb_event(input int code, input int detail, input int gin, input logic [35:0] addr);
  int g, i;
  case (code)
    EV_REDO_COMMIT: begin
      pb_commits++;
      if (pb_commits == 1) begin
        pb_capture_gen = detail;
        check(detail == pb_gen0 && pb_exhausts == 0, $sformatf(
              "first commit of generation %0d after %0d exhaustion aborts, expected the capture of %0d", detail,
              pb_exhausts, pb_gen0));
      end
      if (pb_open) begin
        if (pb_open_lost == 0 || pb_open_applied != pb_open_lost)
          pb_fault($sformatf({"exhaustion abort in generation %0d: commit of generation %0d follows %0d ",
                              "POINT_LOST (2) and %0d BASE_APPLIED, expected an apply of entry 0 first"},
                             pb_open_gen, detail, pb_open_lost, pb_open_applied));
        if (detail != pb_open_gen)
          pb_fault($sformatf("exhaustion abort in generation %0d: next commit is of generation %0d, expected %0d",
                             pb_open_gen, detail, pb_open_gen));
        if (cycle - pb_open_cycle > pb_gap_max) pb_gap_max = cycle - pb_open_cycle;
        pb_open = 0;
      end
    end

    EV_REDO_ABORT: begin
      if (detail != RA_EXHAUST) begin
        pb_fault($sformatf("REDO_ABORT with detail %0d at GIN %0d", detail, gin));
      end else begin
        g = pb_gen_at(gin);
        pb_exhausts++;
        if (pb_open)
          pb_fault($sformatf({"exhaustion aborts in generations %0d and %0d with no commit between them, ",
                              "%0d POINT_LOST (2) and %0d BASE_APPLIED after the first"},
                             pb_open_gen, g, pb_open_lost, pb_open_applied));
        pb_open = 1;
        pb_open_late = 0;
        pb_open_gen = g;
        pb_open_lost = 0;
        pb_open_applied = 0;
        pb_open_cycle = cycle;
      end
    end

    EV_POINT_LOST: begin
      pb_lost++;
      if (detail != 2 || addr != 0)
        pb_fault($sformatf("POINT_LOST detail %0d address %h", detail, addr));
      else if (!pb_open) pb_fault($sformatf("POINT_LOST (2) at GIN %0d with no exhaustion abort before it", gin));
      else pb_open_lost++;
    end

    EV_BASE_APPLIED: begin
      pb_applied++;
      if (!pb_open) pb_fault($sformatf("BASE_APPLIED (%0d) at GIN %0d with no exhaustion abort before it", detail,
                                       gin));
      else pb_open_applied++;
    end

    EV_RING_LINE_BAD: begin
      i = -1;
      for (int b = 0; b < PB_BAD_LINES; b++)
      if (addr == 36'(mr_ring_base) + 36'(pb_bad_line(b) * 64)) i = b;
      if (i < 0) pb_fault($sformatf("RING_LINE_BAD at %h, not a corrupted ring line", addr));
      else pb_bad_seen[i]++;
    end

    default: pb_fault($sformatf("event %0h detail %0d address %h at GIN %0d", code, detail, addr, gin));
  endcase
endtask

// Entries logged since the last poll, oldest first, by their serial numbers
task automatic pb_poll();
  logic [31:0] st, d0, d1, d2, d3;
  int count, next, newest, fresh;
  reg_read(R_ERRLOG_STATUS, st);
  count = int'(st[6:0]);
  next  = int'(st[13:8]);
  if (st[16] && !pb_overflow) begin
    pb_overflow = 1;
    pb_fault("error log OVERFLOW");
  end
  if (count == 0) return;
  reg_write(R_ERRLOG_INDEX, 32'((next - 1 + 64) % 64));
  reg_read(R_ERRLOG_DATA0 + 12'hC, d3);
  newest = int'(d3[31:16]);
  fresh = pb_serial < 0 ? count : (newest - pb_serial + 1 + 65536) % 65536;
  if (fresh > count) begin
    pb_fault($sformatf("%0d log entries since the last poll, %0d held", fresh, count));
    fresh = count;
  end
  for (int i = fresh; i >= 1; i--) begin
    reg_write(R_ERRLOG_INDEX, 32'((next - i + 64) % 64));
    reg_read(R_ERRLOG_DATA0, d0);
    reg_read(R_ERRLOG_DATA0 + 12'h4, d1);
    reg_read(R_ERRLOG_DATA0 + 12'h8, d2);
    reg_read(R_ERRLOG_DATA0 + 12'hC, d3);
    pb_event(int'(d0[7:0]), int'(d0[31:16]), int'(d1), {d3[3:0], d2});
  end
  pb_serial = (newest + 1) % 65536;
endtask

// One poll, then the bound on the commit after an open exhaustion abort. The
// boundary into g+2 waits for the commit of the checkpoint of T(g), so a GEN
// read one poll earlier bounds it.
task automatic pb_step(input int gen_before);
  wait_cycles(PB_POLL);
  pb_poll();
  if (pb_open && !pb_open_late && gen_before >= pb_open_gen + 2) begin
    pb_open_late = 1;
    pb_fault($sformatf("exhaustion abort in generation %0d: no commit of it by the boundary into %0d",
                       pb_open_gen, gen_before));
  end
endtask

// -----------------------------------------------------------------------------
// Free-list audit
// -----------------------------------------------------------------------------
// Every pointer 1 to 512 is free in the current superblock, held by its chain,
// or one of the 60 pointers that the start wrote to a corrupted ring line
task automatic pb_audit(input string what);
  logic [31:0] p;
  logic [511:0] d;
  int s, k, last_k, n, w, bad, lost, free_total, held_total;
  bit line_ok, known;
  mram_check(what, 1);
  s = sb_cur;
  if (s < 0) return;
  for (int i = 0; i < mr_pool_lines; i++) begin
    pb_free_n[i] = 0;
    pb_held_n[i] = 0;
    pb_bad_ptr[i] = 0;
  end
  for (int b = 0; b < PB_BAD_LINES; b++)
  for (int x = 0; x < 15; x++) pb_bad_ptr[pb_bad_line(b) * 15 + x + 1] = 1;

  // Free places from the head to the tail
  p = sb_head[s];
  n = 0;
  last_k = -1;
  line_ok = 0;
  while (p != sb_tail[s] && n <= ring_lines() * 15) begin
    k = int'(p[30:4]);
    if (k != last_k) begin
      d = ring_line(k);
      line_ok = ring_line_ok(d);
      last_k = k;
      if (!line_ok) begin
        known = 0;
        for (int b = 0; b < PB_BAD_LINES; b++) if (k == pb_bad_line(b)) known = 1;
        check(known, $sformatf("%s: ring line %0d before the tail fails its check", what, k));
      end
    end
    if (line_ok) begin
      w = int'(d[32*int'(p[3:0])+:24]);
      if (w != 0) pb_free_n[w]++;
    end
    p = pos_next(p);
    n++;
  end
  check(n <= ring_lines() * 15, $sformatf("%s: tail of slot %0d not reached from its head", what, s));

  // Pointers held by the chain
  for (int e = 0; e < sb_len[s] && e < MCK_CHAIN; e++)
  for (int j = 0; j < mr_p; j++) if (tr_ptr[s][e][j] != 0) pb_held_n[tr_ptr[s][e][j]]++;

  bad = 0;
  lost = 0;
  free_total = 0;
  held_total = 0;
  for (int i = 1; i < mr_pool_lines; i++) begin
    free_total += pb_free_n[i];
    held_total += pb_held_n[i];
    if (pb_bad_ptr[i] ? pb_free_n[i] + pb_held_n[i] == 0 : pb_free_n[i] + pb_held_n[i] == 1) begin
      if (pb_bad_ptr[i]) lost++;
      continue;
    end
    bad++;
    if (bad <= 3)
      fail($sformatf("%s: pool line %0d%s is free %0d times and held %0d times in slot %0d", what, i,
                     pb_bad_ptr[i] ? " of a corrupted ring line" : "", pb_free_n[i], pb_held_n[i], s));
  end
  check(bad == 0, $sformatf("%s: %0d pool lines neither free, held nor lost", what, bad));
  $display("[%0d] %s: slot %0d seq %0d chain %0d, %0d free, %0d held, %0d lost in corrupted ring lines", cycle,
           what, s, sb_seq[s], sb_len[s], free_total, held_total, lost);
endtask

// -----------------------------------------------------------------------------
// pool_bad_ring
// -----------------------------------------------------------------------------
// Four ring lines beyond the reach of the capture lose their 60 pointers,
// so a checkpoint of nearly P lines meets the limit after every commit.
task automatic t_pool_bad_ring();
  int g_stop, outcomes, n, ring_bad;
  longint t0;
  logic [31:0] st;

  pb_start();
  if (errors != 0) return;

  // One data bit flipped in each of the four ring lines
  for (int b = 0; b < PB_BAD_LINES; b++) begin
    u_mram.flip_bits(36'(mr_ring_base) + 36'(pb_bad_line(b) * 64 + 8), 3, 1);
    check(!ring_line_ok(ring_line(pb_bad_line(b))), $sformatf("ring line %0d still passes", pb_bad_line(b)));
  end
  reg_write(R_ERRLOG_CLEAR, 0);
  irq_clear_all();
  pb_serial = -1;
  pb_overflow = 0;
  pb_faults = 0;
  pb_commits = 0;
  pb_capture_gen = -1;
  pb_exhausts = 0;
  pb_lost = 0;
  pb_applied = 0;
  pb_gap_max = 0;
  pb_open = 0;
  for (int b = 0; b < PB_BAD_LINES; b++) pb_bad_seen[b] = 0;
  pb_stop = 0;
  pb_done = 0;
  fork
    pb_traffic();
  join_none

  // Redo boundaries under the traffic
  t0 = cycle;
  while ((pb_capture_gen < 0 || mck_last_gen < pb_capture_gen + PB_RUN_GENS) && cycle - t0 < PB_RUN_LIMIT)
    pb_step(mck_last_gen);
  check(pb_capture_gen >= 0 && mck_last_gen >= pb_capture_gen + PB_RUN_GENS, $sformatf(
        "GEN %0d after %0d cycles of traffic, capture of generation %0d", mck_last_gen, cycle - t0,
        pb_capture_gen));
  g_stop = mck_last_gen;
  pb_stop = 1;
  n = 0;
  while (!pb_done && n < 20) begin
    pb_step(mck_last_gen);
    n++;
  end
  check(pb_done, "traffic did not stop");
  l2_idle();
  pb_step(mck_last_gen);

  // Every checkpoint of T(capture + 1) to T(g_stop - 2) has ended, and no two
  // in a row were aborted for exhaustion
  outcomes = g_stop - 2 - pb_capture_gen;
  $display("[%0d] pool_bad_ring: GEN %0d, %0d commits, %0d exhaustion aborts, %0d applies, %0d POINT_LOST, longest abort to commit %0d cycles",
           cycle, mck_last_gen, pb_commits, pb_exhausts, pb_applied, pb_lost, pb_gap_max);
  check(pb_exhausts > 0, "no exhaustion abort, the stimulus did not reach the limit");
  check(pb_commits - 1 >= outcomes / 2, $sformatf(
        "%0d commits after the capture for the %0d checkpoints of generations %0d to %0d, expected at least %0d",
        pb_commits - 1, outcomes, pb_capture_gen + 1, g_stop - 2, outcomes / 2));
  for (int b = 0; b < PB_BAD_LINES; b++)
    check(pb_bad_seen[b] > 0, $sformatf("no RING_LINE_BAD for ring line %0d", pb_bad_line(b)));
  cnt_read(CNT_RING_BAD, ring_bad);
  check(ring_bad >= PB_BAD_LINES, $sformatf("counter 15 at %0d, %0d ring lines corrupted", ring_bad, PB_BAD_LINES));

  // Checkpoints of the last writes, with their recoveries, end by the boundary into g_stop + 4
  n = 0;
  while ((pb_open || pb_applied != pb_lost || mck_last_gen < g_stop + 4) && n < 8 * PB_SWEEP / PB_POLL) begin
    pb_step(mck_last_gen);
    n++;
  end
  if (!pb_open) wait_redo_quiet(200000, "pool_bad_ring: after the traffic");
  pb_poll();
  check(pb_faults == 0, $sformatf("%0d event sequence faults", pb_faults));
  check(pb_applied == pb_lost, $sformatf("%0d BASE_APPLIED for %0d POINT_LOST (2)", pb_applied, pb_lost));
  reg_read(R_REDO_STATUS, st);
  $display("[%0d] pool_bad_ring: REDO_STATUS %h, %0d exhaustion abort left without a commit", cycle, st, pb_open);
  pb_audit("pool_bad_ring: audit");
  redo_end("pool_bad_ring");
endtask

// -----------------------------------------------------------------------------
// Registration
// -----------------------------------------------------------------------------
initial begin
  test_names.push_back("pool_bad_ring");
end

initial begin : run_pool_bad_ring
  wait (tests_go);
  if (test_name == "pool_bad_ring") begin
    t_pool_bad_ring();
    finish_test();
  end
end
