// =============================================================================
// cases_stream.svh : checkpoints under a saturating L2 write stream
// =============================================================================

localparam int     STREAM_PERIOD = 2000;
localparam int     STREAM_RATIO = 2;
localparam int     STREAM_PAGES = 64;
localparam int     STREAM_RING_PAGES = 64;
localparam int     STREAM_LATENCY = 20;
localparam int     STREAM_FIRST_LATENCY = 40;
localparam int     STREAM_SET = 16;
localparam int     STREAM_FIRST_SET = 384;
localparam longint STREAM_CYCLES = 300000;
localparam int     STREAM_POLL = 32;
localparam int     STREAM_ADVANCE_SLACK = 8;

// Slot format time per page (10.1), background shares of the DRAM channels
// and the write path's own figures (9). The specification bounds the wait of
// each checkpoint read but gives no time for the rest of a checkpoint (memory
// latencies, MRAM writes, the consolidation steps a commit waits for) or for
// the quiesce handshakes. STREAM_COMMIT_MARGIN is a test allowance for these.
localparam int     STREAM_FORMAT_PAGE = 3584;
localparam int     STREAM_COMMIT_MARGIN = 4000;
localparam real    STREAM_SHARE_WRITE = 2.0 / 16.0;
localparam real    STREAM_SHARE_READ = 1.0 / 16.0 + 2.0 / 12.0;
localparam real    STREAM_LOGGED_CYCLES = 4.0;
localparam real    STREAM_FIRST_CYCLES = 12.0;
localparam int     STREAM_STAMP_TOP = 127;

longint stream_commit_gap;
int     stream_boundary_advances;

// Longest wait of a background read of the given beats (9)
function automatic int stream_read_wait(input int beats);
  return 16 * (beats > 2 ? beats : 2) + 8;
endfunction

// -----------------------------------------------------------------------------
// Stream monitor
// -----------------------------------------------------------------------------
bit     stream_on;
bit     stream_counting;
longint stream_begin;
longint stream_end;
int     stream_aw;
int     stream_aw_drain;
int     stream_b;
int     stream_b_bad;
int     stream_aw_low;
longint stream_aw_low_first;
int     stream_handshake_cycles;
bit     stream_ack_seen;
longint stream_rise;
longint stream_ack;
longint stream_fall;
int     stream_advances;
longint stream_gap_min;
longint stream_gap_max;
longint stream_ack_wait_max;
longint stream_handshake_max;
int     stream_interval_aw;
int     stream_interval_aw_min;
longint stream_last_commit;
longint stream_commit_gap_max;
int     stream_commits;
int     stream_stamp;
int     stream_late_request;
int     stream_early_request;
int     stream_late_advance;
int     stream_late_commit;

initial begin
  stream_on = 0;
  stream_counting = 0;
  stream_ack_seen = 0;
end

task automatic stream_reset_counts();
  stream_aw               = 0;
  stream_aw_drain         = 0;
  stream_b                = 0;
  stream_b_bad            = 0;
  stream_aw_low           = 0;
  stream_aw_low_first     = -1;
  stream_handshake_cycles = 0;
  stream_advances         = 0;
  stream_gap_min          = -1;
  stream_gap_max          = -1;
  stream_ack_wait_max     = 0;
  stream_handshake_max    = 0;
  stream_interval_aw      = 0;
  stream_interval_aw_min  = -1;
  stream_commit_gap_max   = 0;
  stream_commits          = 0;
  stream_late_request     = 0;
  stream_early_request    = 0;
  stream_late_advance     = 0;
  stream_late_commit      = 0;
endtask

always @(posedge clk) begin
  bit handshake;
  if (rst_n && stream_counting) begin
    if (s_awvalid && s_awready) begin
      if (stream_on) stream_aw++;
      else stream_aw_drain++;
      stream_interval_aw++;
    end
    if (s_bvalid && s_bready) begin
      stream_b++;
      if (s_bresp != 2'b00) stream_b_bad++;
    end
  end
  if (rst_n && stream_on) begin
    // The L2 stalls new requests from the quiesce request until the cycle
    // after its acknowledge has fallen (3.5)
    handshake = quiesce_req === 1'b1 || quiesce_ack === 1'b1 || stream_ack_seen;
    if (handshake) stream_handshake_cycles++;
    else if (s_awvalid !== 1'b1) begin
      if (stream_aw_low == 0) stream_aw_low_first = cycle;
      stream_aw_low++;
    end
    stream_ack_seen = quiesce_ack === 1'b1;

    // Quiesce handshake and advance
    if (quiesce_req === 1'b1 && stream_rise < stream_fall) begin
      stream_rise = cycle;
      if (cycle - stream_fall < STREAM_PERIOD - PERIOD_SLACK) begin
        stream_early_request++;
        if (stream_early_request == 1)
          fail($sformatf("quiesce request %0d cycles after the advance at %0d, period %0d", cycle - stream_fall,
                         stream_fall, STREAM_PERIOD));
      end
      if (stream_gap_min < 0 || cycle - stream_fall < stream_gap_min) stream_gap_min = cycle - stream_fall;
      if (cycle - stream_fall > stream_gap_max) stream_gap_max = cycle - stream_fall;
    end
    if (quiesce_req === 1'b1 && quiesce_ack === 1'b1 && stream_ack < stream_rise) begin
      stream_ack = cycle;
      if (cycle - stream_rise > stream_ack_wait_max) stream_ack_wait_max = cycle - stream_rise;
    end
    if (quiesce_req !== 1'b1 && stream_rise > stream_fall) begin
      stream_fall = cycle;
      stream_advances++;
      if (cycle - stream_rise > stream_handshake_max) stream_handshake_max = cycle - stream_rise;
      if (stream_interval_aw_min < 0 || stream_interval_aw < stream_interval_aw_min)
        stream_interval_aw_min = stream_interval_aw;
      stream_interval_aw = 0;
    end
    if (quiesce_req !== 1'b1 && stream_rise < stream_fall && cycle - stream_fall == STREAM_PERIOD + PERIOD_SLACK + 1) begin
      stream_late_request++;
      if (stream_late_request == 1)
        fail($sformatf("no quiesce request %0d cycles after the advance at %0d, period %0d (STAMP %0d)",
                       cycle - stream_fall, stream_fall, STREAM_PERIOD, stream_stamp));
    end
    if (quiesce_req === 1'b1 && stream_ack > stream_rise && cycle - stream_ack == STREAM_ADVANCE_SLACK + 1) begin
      stream_late_advance++;
      if (stream_late_advance == 1)
        fail($sformatf("no advance %0d cycles after the quiesce acknowledge at %0d (STAMP %0d)",
                       cycle - stream_ack, stream_ack, stream_stamp));
    end

    // Redo commits, as the counter poll last saw them
    if (cycle - stream_last_commit == stream_commit_gap + STREAM_POLL + 1) begin
      stream_late_commit++;
      if (stream_late_commit == 1)
        fail($sformatf("no redo commit for %0d cycles since %0d, bound %0d (STAMP %0d, %0d commits in the stream)",
                       cycle - stream_last_commit, stream_last_commit, stream_commit_gap, stream_stamp,
                       stream_commits));
    end
  end
end

// -----------------------------------------------------------------------------
// Stream processes
// -----------------------------------------------------------------------------
bit stream_feeding;
int stream_lines[STREAM_FIRST_SET];
int stream_set;
int stream_late_boundary;
int stream_stamp_wrong;
int stream_gin_wrong;

initial stream_feeding = 0;

// Full-line writes, with the L2 queue kept full so that an AW is always on offer
task automatic stream_feed();
  int seq, k;
  k = 0;
  while (stream_feeding) begin
    u_l2.write_line(k % 16, {prot_line(stream_lines[k%stream_set]), 6'd0}, rand_line(), seq);
    k++;
  end
endtask

task automatic stream_poll_commits(input int c0, input int a0);
  int c, last, aborts, last_aborts, detail;
  bit found;
  logic [35:0] addr;
  last = c0;
  last_aborts = a0;
  while (stream_on) begin
    wait_cycles(STREAM_POLL);
    cnt_read(CNT_COMMITS, c);
    cnt_read(CNT_REDO_ABORTS, aborts);
    if (aborts != last_aborts) begin
      cr_find(EV_REDO_ABORT, -1, found, detail, addr);
      $display("[%0d] redo_write_stream: REDO_ABORT detail %0d (STAMP %0d)", cycle, detail, stream_stamp);
      last_aborts = aborts;
    end
    if (c != last) begin
      if (cycle - stream_last_commit > stream_commit_gap_max) stream_commit_gap_max = cycle - stream_last_commit;
      stream_commits += c - last;
      stream_last_commit = cycle;
      last = c;
    end
  end
endtask

// GIN, STAMP and GEN after every advance (3.5)
task automatic stream_watch_advances(output int boundaries, output int advances_max, output int stamp_max);
  logic [31:0] st, g, gin;
  int seen, last_gen, last_boundary, stamp, gen;
  string why;
  boundaries = 0;
  advances_max = 0;
  stamp_max = 0;
  stream_late_boundary = 0;
  stream_stamp_wrong = 0;
  stream_gin_wrong = 0;
  seen = u_ref.adv_count;
  last_boundary = seen;
  reg_read(R_GEN, g);
  last_gen = int'(g[15:0]);
  reg_read(R_STATUS, st);
  stream_stamp = int'(st[22:16]);
  while (stream_on) begin
    wait (u_ref.adv_count != seen || !stream_on);
    if (!stream_on) break;
    seen = u_ref.adv_count;
    wait_cycles(16);
    reg_read(R_STATUS, st);
    reg_read(R_GEN, g);
    reg_read(R_GIN, gin);
    check(u_ref.adv_count == seen, "a second advance came before STATUS was read");
    stamp = int'(st[22:16]);
    gen = int'(g[15:0]);

    // Interval number
    if (gin != 32'(u_ref.cur_gin)) begin
      stream_gin_wrong++;
      if (stream_gin_wrong == 1) fail($sformatf("GIN %0d after advance %0d, expected %0d", gin, seen, u_ref.cur_gin));
    end

    // Stamp and generation
    why = "";
    if (gen != last_gen) begin
      if (gen != last_gen + 1 || stamp != 0)
        why = $sformatf("GEN %0d after %0d with STAMP %0d at advance %0d", gen, last_gen, stamp, seen);
      boundaries++;
      last_boundary = seen;
      last_gen = gen;
    end else if (stamp != stream_stamp + 1) begin
      why = $sformatf("STAMP %0d after %0d with no redo boundary at advance %0d", stamp, stream_stamp, seen);
    end
    if (why != "") begin
      stream_stamp_wrong++;
      if (stream_stamp_wrong == 1) fail(why);
    end
    if (stamp > stamp_max) stamp_max = stamp;
    stream_stamp = stamp;

    // Redo boundary within its bound
    if (seen - last_boundary > advances_max) advances_max = seen - last_boundary;
    if (seen - last_boundary > stream_boundary_advances) begin
      stream_late_boundary++;
      if (stream_late_boundary == 1)
        fail($sformatf("no redo boundary in %0d advances (STAMP %0d, GEN %0d), bound %0d", seen - last_boundary,
                       stamp, gen, stream_boundary_advances));
    end
  end
endtask

// =============================================================================
// redo_write_stream
// =============================================================================
// After the start's capture has committed with the L2 idle, the L2 keeps full
// writes queued, to 16 lines in turn or, with +STREAM_FIRST, each to a new
// page over a set of 384 lines. Redo commits, redo boundaries and timed
// advances must keep their pace.
task automatic stream_start(input int pages, input int ratio, input int period, input int ring_pages);
  longint s_before;
  int w_before;
  logic [31:0] g;
  prog_layout(pages, ring_pages);
  reg_write(R_UNDO_PERIOD, 32'(period));
  prog_ratio(ratio);
  if (mck_consol != 0) reg_write(R_CONSOL_RATIO, 32'(mck_consol));
  prog_mram_sized(0, 0, 0);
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

task automatic stream_wait_commit(input int target, input int limit, input string what);
  int c, n;
  n = 0;
  cnt_read(CNT_COMMITS, c);
  while (c < target && n < limit) begin
    wait_cycles(64);
    n += 64;
    cnt_read(CNT_COMMITS, c);
  end
  check(c >= target, $sformatf("%s: %0d commits after %0d cycles, expected %0d", what, c, n, target));
endtask

task automatic t_redo_write_stream();
  bit taken, first_writes;
  int c0, a0, c1, c2, a1, g0, logged, boundaries, advances_max, stamp_max, pick, records0, records, open_cycles;
  int set, leaves, nodes, latency;
  bit new_leaf, new_mid, new_top;
  logic [29:0] line, other;
  longint cycles;
  logic [31:0] g;
  real rate, budget, first_cost, logged_cost;
  string mode;

  if (!$value$plusargs("STREAM_CYCLES=%d", cycles)) cycles = STREAM_CYCLES;
  first_writes = $test$plusargs("STREAM_FIRST");
  mode = first_writes ? $sformatf("first writes, seed %0d", seed) : $sformatf("seed %0d", seed);
  latency = first_writes ? STREAM_FIRST_LATENCY : STREAM_LATENCY;
  stream_start(STREAM_PAGES, STREAM_RATIO, STREAM_PERIOD, STREAM_RING_PAGES);
  u_dram.set_timing(latency, latency, 0, 0);
  u_mram.set_timing(STREAM_LATENCY, STREAM_LATENCY, 0, 0);

  // Distinct lines: one in every fourth page for seed 1, random for other
  // seeds, and for first writes the first lines of every page, a new page
  // for each write
  set = first_writes ? STREAM_FIRST_SET : STREAM_SET;
  stream_set = set;
  for (int i = 0; i < set; i++) begin
    do begin
      if (first_writes) pick = (i % STREAM_PAGES) * 64 + i / STREAM_PAGES;
      else pick = seed == 1 ? i * 64 * (STREAM_PAGES / STREAM_SET) + i : urand(mr_p);
      taken = 0;
      for (int k = 0; k < i; k++) if (stream_lines[k] == pick) taken = 1;
    end while (taken);
    stream_lines[i] = pick;
  end

  // Nodes of a trie that holds every line of the set (5.2)
  leaves = 0;
  nodes = 1;
  for (int i = 0; i < set; i++) begin
    line = prot_line(stream_lines[i]);
    new_leaf = 1;
    new_mid = 1;
    new_top = 1;
    for (int k = 0; k < i; k++) begin
      other = prot_line(stream_lines[k]);
      if (other[29:6] == line[29:6]) new_leaf = 0;
      if (other[29:14] == line[29:14]) new_mid = 0;
      if (other[29:22] == line[29:22]) new_top = 0;
    end
    leaves += int'(new_leaf);
    nodes += int'(new_mid) + int'(new_top);
  end

  // Pool lines held at once are at most the capture's P, five more chain
  // entries, the checkpoint in progress and two superblock steps of returns
  // behind the limit, each of these within the set (10.6, 10.13). The pool
  // holds them all, so that no exhaustion can occur.
  check(mr_pool_lines - 1 >= mr_p + 8 * set, $sformatf("pool of %0d lines for P %0d and a set of %0d lines",
        mr_pool_lines, mr_p, set));

  // A boundary is due REDO_RATIO advances after the last one, its slot is
  // formatted within the bound from then once the write-backs open at that
  // point have landed, and it comes with the next advance.
  // The copy starts one advance later, and every read of the checkpoint waits
  // at most its bound: each line, each leaf once and each interior node twice.
  stream_commit_gap = longint'(STREAM_FORMAT_PAGE) * u_ref.cfg_slot_pages + (STREAM_RATIO + 1) * STREAM_PERIOD +
      set * stream_read_wait(4) + leaves * stream_read_wait(32) + nodes * 2 * stream_read_wait(64) +
      STREAM_COMMIT_MARGIN;
  stream_boundary_advances = int'((stream_commit_gap + STREAM_PERIOD - 1) / STREAM_PERIOD) + 1;
  $display("redo_write_stream (%s): %0d lines in %0d leaves and %0d interior nodes, %0d slot pages, DRAM latency %0d",
           mode, set, leaves, nodes, u_ref.cfg_slot_pages, latency);
  $display("redo_write_stream (%s): commits at most %0d cycles apart, boundaries at most %0d advances apart",
           mode, stream_commit_gap, stream_boundary_advances);

  // Capture of the start committed with the L2 idle
  stream_wait_commit(1, 400000, "capture of the start");
  reg_read(R_GEN, g);
  g0 = int'(g[15:0]);
  check(g0 > 1, $sformatf("GEN %0d at the commit of the capture", g0));
  if (errors != 0) return;

  // Stream from just after an advance, checked from its first AW on offer
  pick = u_ref.adv_count;
  for (int n = 0; n < 2 * STREAM_PERIOD && u_ref.adv_count == pick; n++) @(posedge clk);
  check(u_ref.adv_count != pick, "no timed advance after the commit of the capture");
  wait_cycles(20);
  stream_reset_counts();
  stream_rise = -1;
  stream_ack = -1;
  stream_fall = q_fall_cycle;
  stream_ack_seen = 0;
  reg_write(R_ERRLOG_CLEAR, 0);
  cnt_read(CNT_COMMITS, c0);
  cnt_read(CNT_REDO_ABORTS, a0);
  stream_feeding = 1;
  stream_counting = 1;
  records0 = u_mon.records;
  fork
    stream_feed();
    begin
      while (s_awvalid !== 1'b1) @(posedge clk);
      stream_begin = cycle;
      stream_last_commit = cycle;
      stream_on = 1;
      $display("[%0d] redo_write_stream (%s): stream starts at GEN %0d after %0d commits", cycle, mode, g0, c0);
      fork
        stream_poll_commits(c0, a0);
        stream_watch_advances(boundaries, advances_max, stamp_max);
        begin
          wait_cycles(int'(cycles));
          stream_on = 0;
          stream_feeding = 0;
        end
      join
    end
  join
  stream_end = cycle;
  records = u_mon.records - records0;

  // Figures of the stream
  open_cycles = int'(stream_end - stream_begin) - stream_handshake_cycles;
  rate = stream_aw > 0 ? real'(open_cycles) / stream_aw : 0.0;
  logged_cost = STREAM_LOGGED_CYCLES / (1.0 - STREAM_SHARE_WRITE);
  first_cost = STREAM_FIRST_CYCLES / (1.0 - STREAM_SHARE_WRITE - STREAM_SHARE_READ);
  budget = stream_aw > 0 ? (logged_cost * (stream_aw - records) + first_cost * records) / stream_aw : 0.0;
  $display("redo_write_stream (%s): %0d cycles, %0d writes accepted, %0d records, %0d B responses (%0d not OKAY)",
           mode, stream_end - stream_begin, stream_aw, records, stream_b, stream_b_bad);
  $display("redo_write_stream (%s): AWVALID low in %0d cycles outside the quiesce handshakes (first at %0d), %0d cycles in handshakes",
           mode, stream_aw_low, stream_aw_low_first, stream_handshake_cycles);
  $display("redo_write_stream (%s): %0d advances, request %0d to %0d cycles after the advance, acknowledge within %0d, handshake within %0d cycles; %0d late requests, %0d early, %0d late advances",
           mode, stream_advances, stream_gap_min, stream_gap_max, stream_ack_wait_max, stream_handshake_max,
           stream_late_request, stream_early_request, stream_late_advance);
  $display("redo_write_stream (%s): %0d redo boundaries, at most %0d advances apart (bound %0d, %0d over it), STAMP at most %0d",
           mode, boundaries, advances_max, stream_boundary_advances, stream_late_boundary, stamp_max);
  $display("redo_write_stream (%s): %0d commits, at most %0d cycles apart (bound %0d, %0d gaps over it)", mode,
           stream_commits, stream_commit_gap_max, stream_commit_gap, stream_late_commit);
  $display("FIGURE redo_write_stream %s: %0.2f cycles per accepted write outside the handshakes, budget %0.2f (%0.2f per logged write, %0.2f per first write), fewest writes in one interval %0d : %s",
           mode, rate, budget, logged_cost, first_cost, stream_interval_aw_min, rate <= budget ? "PASS" : "FAIL");

  check(stream_aw_low == 0, $sformatf("AWVALID low in %0d cycles of the stream outside the quiesce handshakes, first at %0d",
        stream_aw_low, stream_aw_low_first));
  check(stream_interval_aw_min > 0, "an interval of the stream accepted no write");
  check(rate <= budget, $sformatf("%0.2f cycles per accepted write, budget %0.2f", rate, budget));
  check(stream_commits > 0 && stream_late_commit == 0, $sformatf(
        "%0d commits in the stream, %0d commit gaps over %0d cycles", stream_commits, stream_late_commit,
        stream_commit_gap));
  check(stream_late_boundary == 0 && stamp_max < STREAM_STAMP_TOP, $sformatf(
        "%0d redo boundaries late, STAMP up to %0d", stream_late_boundary, stamp_max));
  check(stream_late_request == 0 && stream_early_request == 0 && stream_late_advance == 0, $sformatf(
        "advances off the period: %0d late requests, %0d early requests, %0d late advances",
        stream_late_request, stream_early_request, stream_late_advance));
  check(stream_stamp_wrong == 0 && stream_gin_wrong == 0, $sformatf(
        "%0d advances with a wrong STAMP or GEN, %0d with a wrong GIN", stream_stamp_wrong, stream_gin_wrong));
  cnt_read(CNT_REDO_ABORTS, a1);
  check(a1 == a0, $sformatf("%0d redo aborts during the stream", a1 - a0));

  // Each commit also logs REDO_COMMIT (10.1)
  cnt_read(CNT_COMMITS, c1);
  cr_count(EV_REDO_COMMIT, -1, logged);
  cnt_read(CNT_COMMITS, c2);
  reg_read(R_ERRLOG_STATUS, g);
  check(g[16] || (logged >= c1 - c0 && logged <= c2 - c0), $sformatf(
        "%0d REDO_COMMIT entries logged for %0d to %0d commits", logged, c1 - c0, c2 - c0));

  // Drain, one more commit with the L2 idle, then the end checks
  l2_idle();
  stream_counting = 0;
  check(stream_b == stream_aw + stream_aw_drain, $sformatf("%0d B responses for %0d writes", stream_b,
        stream_aw + stream_aw_drain));
  check(stream_b_bad == 0, $sformatf("%0d write responses not OKAY", stream_b_bad));

  // A first write puts a five-beat record and four data beats on W (5.1.1),
  // so 384 writes span more than one interval and each write of the set is
  // the first to its line in its interval
  if (first_writes)
    check(u_mon.records - records0 == stream_aw + stream_aw_drain, $sformatf(
          "%0d records for %0d writes, each a first write", u_mon.records - records0, stream_aw + stream_aw_drain));
  cnt_read(CNT_COMMITS, c1);
  stream_wait_commit(c1 + 1, int'(stream_commit_gap) * 2, "commit after the stream");
  wait_redo_quiet(400000, "after the stream");
  compare_dram("redo_write_stream");
  redo_end("redo_write_stream");
endtask

// -----------------------------------------------------------------------------
// Registration
// -----------------------------------------------------------------------------
initial begin
  test_names.push_back("redo_write_stream");
end

initial begin : run_redo_write_stream
  wait (tests_go);
  if (test_name == "redo_write_stream") begin
    t_redo_write_stream();
    finish_test();
  end
end
