// =============================================================================
// redo_abort.svh : aborts with forwards in flight
// =============================================================================

// -----------------------------------------------------------------------------
// Pool lines handed out per checkpoint
// -----------------------------------------------------------------------------
// Each checkpoint attempt takes pool lines at the committed head in ring order
// (10.6). An epoch runs from one redo boundary to the next. Within it no pool
// line may be written twice by a forward or a copy, every line written must lie
// between the committed head and the tail, and none may be written once the
// abort has closed the forwarding window.
int     af_rank     [MCK_POOL];
int     af_data_ep  [MCK_POOL];
int     af_tag_ep   [MCK_POOL];
int     af_epoch;
bit     af_on;
int     af_places;
int     af_writes;
int     af_top;
int     af_dups;
int     af_outside;
int     af_late;
longint af_closed;
longint af_irq_rise;
bit     af_irq_prev;

initial begin
  af_epoch    = 0;
  af_on       = 0;
  af_dups     = 0;
  af_outside  = 0;
  af_late     = 0;
  af_closed   = -1;
  af_irq_rise = -1;
  af_irq_prev = 0;
  for (int i = 0; i < MCK_POOL; i++) begin
    af_rank[i]    = -1;
    af_data_ep[i] = -1;
    af_tag_ep[i]  = -1;
  end
end

// Ring order from the head of the current superblock to its tail
task automatic af_arm(input string what);
  logic [31:0] p;
  logic [511:0] d;
  int cur, k, last_k, w, n;
  bit line_ok;
  sb_decode_both();
  cur = -1;
  if (sb_ok[0] && (!sb_ok[1] || sb_seq[0] > sb_seq[1])) cur = 0;
  else if (sb_ok[1]) cur = 1;
  check(cur >= 0, {what, ": no valid superblock to take the committed head from"});
  for (int i = 0; i < MCK_POOL; i++) af_rank[i] = -1;
  af_places = 0;
  if (cur >= 0) begin
    p = sb_head[cur];
    n = 0;
    last_k = -1;
    line_ok = 0;
    while (p != sb_tail[cur] && n <= ring_lines() * 15) begin
      k = int'(p[30:4]);
      if (k != last_k) begin
        d = ring_line(k);
        line_ok = ring_line_ok(d);
        last_k = k;
      end
      if (line_ok) begin
        w = int'(d[32*int'(p[3:0])+:24]);
        if (w > 0 && w < MCK_POOL) begin
          check(af_rank[w] < 0, $sformatf("%s: pool line %0d listed twice between head and tail", what, w));
          af_rank[w] = af_places;
          af_places++;
        end
      end
      p = pos_next(p);
      n++;
    end
  end
  af_epoch++;
  af_writes = 0;
  af_top = -1;
  af_closed = -1;
  af_on = 1;
endtask

// Forward and copy writes to the pool and to the pool tags
always @(posedge clk) begin
  int p;
  if (rst_n && irq !== af_irq_prev && irq === 1'b1) af_irq_rise = cycle;
  af_irq_prev = irq === 1'b1;
  if (rst_n && af_on && m_awvalid && m_awready_dut && int'(m_awid[7:6]) <= MSRC_COPY) begin
    if (m_awaddr >= mr_pool_base && m_awaddr < mr_pool_base + 30'(mr_pool_lines * 64)) begin
      p = int'(m_awaddr - mr_pool_base) / 64;
      if (af_closed >= 0) begin
        af_late++;
        fail($sformatf("pool line %0d written by source %0d %0d cycles after the abort closed the window", p,
                       m_awid[7:6], cycle - af_closed));
      end
      if (af_data_ep[p] == af_epoch) begin
        af_dups++;
        fail($sformatf("pool line %0d handed out twice in one checkpoint (source %0d)", p, m_awid[7:6]));
      end else if (af_rank[p] < 0) begin
        af_outside++;
        fail($sformatf("pool line %0d written by source %0d is not free after the committed head", p,
                       m_awid[7:6]));
      end
      af_data_ep[p] = af_epoch;
      af_writes++;
      if (af_rank[p] > af_top) af_top = af_rank[p];
    end else if (m_awaddr >= mr_tag_base && m_awaddr < mr_tag_base + 30'(mr_pool_lines * 16)) begin
      p = int'(m_awaddr - mr_tag_base) / 16;
      if (af_tag_ep[p] == af_epoch) begin
        af_dups++;
        fail($sformatf("tag of pool line %0d written twice in one checkpoint (source %0d)", p, m_awid[7:6]));
      end
      af_tag_ep[p] = af_epoch;
    end
  end
end

// The committed entry of generation g holds exactly the first lines in ring order
task automatic af_commit_check(input int g, input string what);
  int e, n, bad;
  mram_check({what, ": commit"}, 1);
  e = rt_entry_of(g);
  check(e >= 0, $sformatf("%s: no chain entry ends at generation %0d", what, g));
  if (e < 0) return;
  n = tr_count[sb_cur][e];
  bad = 0;
  for (int j = 0; j < mr_p; j++) begin
    if (tr_ptr[sb_cur][e][j] == 0) continue;
    if (af_rank[tr_ptr[sb_cur][e][j]] < 0 || af_rank[tr_ptr[sb_cur][e][j]] >= n) begin
      bad++;
      if (bad <= 2)
        check(0, $sformatf("%s: line %h in pool line %0d, place %0d after the committed head, entry of %0d lines",
                           what, prot_line(j), tr_ptr[sb_cur][e][j], af_rank[tr_ptr[sb_cur][e][j]], n));
    end
  end
  check(bad == 0, $sformatf("%s: %0d pool lines of the entry not taken in ring order", what, bad));
  $display("%s: entry of generation %0d holds %0d lines, pool writes %0d, highest place %0d", what, g, n,
           af_writes, af_top);
endtask

// -----------------------------------------------------------------------------
// redo_abort_forward
// -----------------------------------------------------------------------------
localparam int AF_PAGES = 4;
localparam int AF_ERR_ROUNDS = 3;
localparam int AF_EXH_ROUNDS = 2;

// One ring size for every start, so that the superblocks of the earlier start
// keep their ring positions in range
localparam int AF_RING_PLACES = 4 * AF_PAGES * 64 + 1;

// Window and abort seen from outside: interrupt rise and REDO_STATUS[6] falling
task automatic af_watch_close(input longint since, input int limit);
  logic [31:0] st;
  int n;
  n = 0;
  reg_read(R_REDO_STATUS, st);
  while (st[6] && n < limit) begin
    wait_cycles(8);
    n += 12;
    reg_read(R_REDO_STATUS, st);
  end
  if (!st[6]) af_closed = cycle;
endtask

// First writes in the window to every line of T(g), in an order that changes
// leaf often, with the abort expected somewhere inside the stream. Gives the
// writes accepted between the abort's interrupt and the window closing, and
// those accepted after it.
task automatic af_stream(input int aborts0, input int rot, input string what, output int racing,
                         output int after);
  int v, n;
  int seq[MCK_LINES];
  longint t_abort;
  racing = 0;
  after = 0;
  t_abort = -1;
  af_irq_rise = -1;
  fork
    begin
      for (int i = 0; i < mr_p; i++)
        u_l2.write_line(i % 16, {prot_line(((i % AF_PAGES) * 64 + i / AF_PAGES + rot) % mr_p), 6'd0}, rand_line(),
                        seq[i]);
    end
    begin
      n = 0;
      cnt_read(CNT_REDO_ABORTS, v);
      while (v == aborts0 && n < 100000) begin
        wait_cycles(4);
        n += 8;
        cnt_read(CNT_REDO_ABORTS, v);
      end
      if (v != aborts0) t_abort = cycle;
      af_watch_close(cycle, 100000);
    end
  join
  l2_idle();
  check(t_abort >= 0, $sformatf("%s: no redo abort during %0d first writes in the window", what, mr_p));
  check(af_closed >= 0, $sformatf("%s: forwarding window still open after the abort", what));
  check(af_irq_rise >= 0 && af_irq_rise <= t_abort, $sformatf("%s: no interrupt at the abort", what));
  for (int i = 0; i < mr_p; i++) begin
    if (u_l2.t_acc[seq[i]%65536] >= af_irq_rise && u_l2.t_acc[seq[i]%65536] <= af_closed) racing++;
    if (u_l2.t_acc[seq[i]%65536] > af_closed) after++;
  end
  $display("%s: interrupt at %0d, window seen closed at %0d, %0d first writes accepted between, %0d after", what,
           af_irq_rise, af_closed, racing, after);
endtask

// Events, interrupts and registers after an abort of detail d
task automatic af_abort_checks(input int d, input int commits0, input int aborts0, input logic [31:0] seq0,
                               input int gt, input string what);
  logic [31:0] st, iq;
  wait_redo_quiet(200000, {what, ": fold after the abort"});
  expect_event(EV_REDO_ABORT, d, what);
  irq_expect(IRQ_REDO_ABORT, 1, what);
  reg_read(R_IRQ_STATUS, iq);
  check(!iq[IRQ_INTERVAL_ABORTED] && !iq[IRQ_TRACKING_LOST] && !iq[IRQ_REDO_COMMIT], $sformatf(
        "%s: IRQ_STATUS %h, a redo abort aborts no undo interval and commits nothing", what, iq));
  expect_counter(CNT_REDO_ABORTS, aborts0 + 1, {what, ": redo aborts"});
  expect_counter(CNT_COMMITS, commits0, {what, ": no commit for the aborted checkpoint"});
  if (d == RA_MRAM) reg_expect(R_SB_SEQ_LO, seq0, 32'hFFFF_FFFF, {what, ": SB_SEQ after the abort"});
  reg_read(R_STATUS, st);
  check(!st[ST_ABORTED], $sformatf("%s: STATUS %h, undo interval aborted", what, st));
  expect_retained({what, ": RETAINED"});
  reg_read(R_REDO_STATUS, st);
  check(!st[6] && !st[7] && !st[8], $sformatf("%s: REDO_STATUS %h after the abort", what, st));
  mram_check({what, ": after the abort"}, 1);
  check(rt_entry_of(gt) < 0, $sformatf("%s: aborted generation %0d is in the chain", what, gt));
  compare_dram(what);
endtask

// The forced boundary, then the checkpoint after it commits from the committed head
task automatic af_next_commit(input int commits0, input string what);
  logic [31:0] d;
  int g;
  wait_trie_idle(400);
  reg_read(R_GEN, d);
  g = int'(d[15:0]);
  checkpoint();
  reg_read(R_GEN, d);
  check(int'(d[15:0]) == g + 1, $sformatf("%s: GEN %0d after the advance that follows the abort, expected %0d",
        what, d[15:0], g + 1));
  wait_cycles(16);
  af_arm({what, ": forced boundary"});
  wait_commits(commits0 + 1, 300000, {what, ": commit after the abort"});
  af_commit_check(g, what);
endtask

task automatic t_redo_abort_forward();
  int g, gt, commits0, aborts0, k, racing, after, rounds_in_flight, x;
  logic [31:0] seq0;
  string name;
  rounds_in_flight = 0;

  // MRAM write errors on the k-th forward of the window
  redo_start_or_stop(AF_PAGES, 2, 0, AF_RING_PLACES);
  next_boundary("capture", g);
  wait_commits(1, 300000, "capture commit");
  for (int r = 0; r < AF_ERR_ROUNDS; r++) begin
    name = $sformatf("write error round %0d", r);
    k = (r * 89 + seed * 37) % (mr_p - 32);
    write_all_lines(1);
    l2_idle();
    gt = g;
    next_boundary({name, ": into the window"}, g);
    af_arm(name);
    cnt_read(CNT_COMMITS, commits0);
    cnt_read(CNT_REDO_ABORTS, aborts0);
    reg_read(R_SB_SEQ_LO, seq0);
    irq_clear_all();
    reg_write(R_ERRLOG_CLEAR, 0);
    u_mram.add_err_range(1, MSRC_FWD, 36'(mr_pool_base), 36'(mr_pool_base) + 36'(mr_pool_lines * 64), k, 1, 0);
    af_stream(aborts0, r * 17, name, racing, after);
    u_mram.clear_rules();
    $display("%s: error on forward %0d of %0d", name, k + 1, mr_p);
    if (racing > 0) rounds_in_flight++;
    af_on = 0;
    af_abort_checks(RA_MRAM, commits0, aborts0, seq0, gt, name);
    af_next_commit(commits0, name);
    g = g + 1;
    af_on = 0;
  end
  rt_stop("after the write error rounds");

  // Exhaustion: a pool of 2P + 1 + x lines leaves x lines for the third checkpoint
  for (int r = 0; r < AF_EXH_ROUNDS; r++) begin
    name = $sformatf("exhaustion round %0d", r);
    x = 8 + (r * 113 + seed * 41) % (mr_p - 40);
    redo_start_or_stop(AF_PAGES, 2, 2 * AF_PAGES * 64 + 1 + x, AF_RING_PLACES);
    next_boundary({name, ": capture"}, g);
    wait_commits(1, 300000, {name, ": capture commit"});
    write_all_lines(1);
    next_boundary({name, ": second"}, g);
    wait_commits(2, 300000, {name, ": second commit"});
    write_all_lines(1);
    l2_idle();
    gt = g;
    next_boundary({name, ": into the window"}, g);
    af_arm(name);
    check(af_places < mr_p, $sformatf("%s: %0d free places for %0d forwards", name, af_places, mr_p));
    cnt_read(CNT_COMMITS, commits0);
    cnt_read(CNT_REDO_ABORTS, aborts0);
    reg_read(R_SB_SEQ_LO, seq0);
    irq_clear_all();
    reg_write(R_ERRLOG_CLEAR, 0);
    af_stream(aborts0, r * 29, name, racing, after);
    $display("%s: %0d free places, %0d pool writes in the window", name, af_places, af_writes);
    if (racing > 0) rounds_in_flight++;
    af_on = 0;
    af_abort_checks(RA_EXHAUST, commits0, aborts0, seq0, gt, name);
    expect_event(EV_POINT_LOST, 2, {name, ": apply forced by exhaustion"});
    expect_event(EV_BASE_APPLIED, -1, {name, ": apply forced by exhaustion"});
    irq_expect(IRQ_POINT_LOST, 1, name);
    reg_read(R_REDO_STATUS, seq0);
    check(seq0[3], $sformatf("%s: base not valid after the forced apply (REDO_STATUS %h)", name, seq0));
    af_next_commit(commits0, name);
    af_on = 0;
    if (r + 1 < AF_EXH_ROUNDS) rt_stop(name);
  end
  $display("redo_abort_forward: %0d of %0d aborts with first writes accepted between the interrupt and the window closing, %0d pool writes seen late, %0d handed out twice, %0d outside the free list",
           rounds_in_flight, AF_ERR_ROUNDS + AF_EXH_ROUNDS, af_late, af_dups, af_outside);
  check(rounds_in_flight > 0, "no abort landed while first writes were being accepted");
  redo_end("redo_abort_forward");
endtask

// -----------------------------------------------------------------------------
// Selection
// -----------------------------------------------------------------------------
initial begin
  test_names.push_back("redo_abort_forward");
end

initial begin : run_redo_abort_forward
  wait (tests_go);
  if (test_name == "redo_abort_forward") begin
    t_redo_abort_forward();
    finish_test();
  end
end
