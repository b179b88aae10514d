// =============================================================================
// cases_write.svh : write path, control and reset cases
// =============================================================================

// -----------------------------------------------------------------------------
// Old-line reads on the DRAM port
// -----------------------------------------------------------------------------
localparam int UNDO_READ_LOG = 64;

logic [35:0] undo_read_addr[UNDO_READ_LOG];
int          undo_read_count;

initial undo_read_count = 0;

always @(posedge clk) begin
  if (rst_n && d_arvalid && d_arready && d_arid[7:6] == 2'd1) begin
    if (undo_read_count < UNDO_READ_LOG) undo_read_addr[undo_read_count] = d_araddr;
    undo_read_count++;
  end
end

// -----------------------------------------------------------------------------
// old_read_after_advance
// -----------------------------------------------------------------------------
// The first write to a line waits behind an L2 read of it, and the interval
// advances before the read data returns. The region starts above line 0, so
// that an old-line read of line 0 lies outside every region.
task automatic t_old_read_after_advance();
  logic [35:0] base, line;
  logic [511:0] start_data, new_data, old;
  int rseq, wseq, gin0, prior, reads0, n;
  bit found, outside;
  base = DATA_BASE + 36'h1_0000;
  prog_layout(16, 32);
  prog_region(0, base, 16);
  prog_mram();
  enable_engine();
  u_dram.set_timing(10, 10, 0, 0);

  line = base + 36'h1C0;
  start_data = u_ref.shadow[u_ref.line_index(line)];
  check(u_dram.peek_line(line) === start_data, "line does not hold its reference contents at the start");
  gin0 = u_ref.cur_gin;
  reads0 = undo_read_count;

  // Slow L2 read, then the write held behind it
  u_dram.add_slow_reads(0, line, line + 36'd64, 150);
  u_l2.read_line(1, line, rseq);
  n = 0;
  while (u_l2.t_acc[rseq%65536] < 0 && n < 1000) begin
    @(posedge clk);
    n++;
  end
  wait_cycles(20);
  new_data = rand_line();
  u_l2.write_line(2, line, new_data, wseq);
  n = 0;
  while (u_l2.t_acc[wseq%65536] < 0 && n < 1000) begin
    @(posedge clk);
    n++;
  end
  check(u_l2.t_acc[wseq%65536] >= 0, "write to the line not accepted behind the read");

  // Advance while the write is held
  wait_cycles(6);
  prior = u_ref.advances;
  reg_write(R_CMD, 32'h1);
  wait_advance(prior, "advance behind the held write");
  check(!u_l2.c_done[rseq%65536], "L2 read finished before the advance");
  check(!u_l2.c_done[wseq%65536], "write finished before the advance");
  l2_idle();
  u_dram.clear_slow_reads();

  // One old-line read, of the line itself
  outside = 0;
  for (int i = reads0; i < undo_read_count && i < UNDO_READ_LOG; i++)
    if (undo_read_addr[i][35:6] != line[35:6]) begin
      outside = 1;
      $display("old_read_after_advance: old-line read at %h for a write to %h", undo_read_addr[i], line);
    end
  check(undo_read_count > reads0 && !outside, $sformatf(
        "%0d old-line reads, %0s at the written line %h", undo_read_count - reads0, outside ? "not all" : "all",
        line));

  // Record of the old interval holds the start contents
  record_old_data(line, gin0, found, old);
  check(found, $sformatf("no record for %h in interval %0d", line, gin0));
  check(!found || old === start_data, $sformatf(
        "record for %h in interval %0d holds %h, the line held %h at the start of the interval", line, gin0,
        old[127:0], start_data[127:0]));
  compare_dram("after the held write");

  // Rollback into the old interval
  rollback(2, 1);
  compare_dram("after the rollback");
  check(u_dram.peek_line(line) === start_data, $sformatf(
        "rollback left %h at %h, expected the start contents %h", u_dram.peek_line(line), line, start_data));
  end_checks();
endtask

// -----------------------------------------------------------------------------
// trie_loss_deadlock
// -----------------------------------------------------------------------------
localparam int LOSS_LINES = 4096;
// Bounds under L2 traffic from the interface specification, sections 9 and
// 10.1. A checkpoint copies at most every protected line with one background
// read of 4 beats, each issued within 16 x 4 + 8 cycles, and the committer's
// node reads take 60,000 cycles at most. The boundary after the capture is
// postponed from LOSS_RATIO advances on, and then waits for a slot format of
// 3,584 cycles a page and for the next advance.
localparam int LOSS_CKPT_MAX = LOSS_LINES * (16 * 4 + 8) + 60000;
localparam int LOSS_UNDO_PERIOD = 20000;
localparam int LOSS_RATIO = 4;

bit loss_watch;
int loss_reads_seen;
int loss_marked;
bit loss_traffic_stop;
bit loss_traffic_done;
int loss_commits;
longint loss_boundary_cycle;

initial begin
  loss_watch = 0;
  loss_reads_seen = 0;
  loss_marked = 0;
  loss_traffic_stop = 0;
  loss_traffic_done = 0;
end

// The interval of a trie read error is aborted, so the model is told at the read
always @(posedge clk) begin
  if (loss_watch && u_dram.n_err_reads != loss_reads_seen) begin
    loss_reads_seen = u_dram.n_err_reads;
    u_ref.lose_trie();
    loss_marked++;
  end
end

// Queued faster than the engine drains, until the test stops it
task automatic loss_traffic();
  logic [35:0] a;
  while (!loss_traffic_stop) begin
    a = DATA_BASE + 36'(urand(LOSS_LINES) * 64);
    if (urand(8) == 0) read_line(urand(64), a);
    else write_rand_legal(urand(64), a);
  end
  loss_traffic_done = 1;
endtask

// Records written and L2 writes answered within a window. A stall does not
// clear by itself, so the test ends there.
task automatic loss_progress(input int window, input string what);
  int records0, done0;
  bit moving;
  records0 = u_mon.records;
  done0 = u_l2.n_done;
  wait_cycles(window);
  moving = u_mon.records > records0 && u_l2.n_done > done0;
  check(moving, $sformatf("%s: %0d records and %0d L2 responses in %0d cycles, %0d L2 requests open", what,
        u_mon.records - records0, u_l2.n_done - done0, window, u_l2.n_out));
  if (!moving) finish_test();
endtask

// One SLVERR on a walker read while the L2 keeps the engine full
task automatic loss_step(input string what);
  int n, errs0, adv0;
  logic [31:0] g0, g1;
  irq_clear_all();
  reg_write(R_ERRLOG_CLEAR, 0);
  reg_read(R_GEN, g0);
  errs0 = u_dram.n_err_reads;
  u_dram.add_err(0, 2, 36'd0, 1, 1);
  n = 0;
  while (u_dram.n_err_reads == errs0 && n < 200000) begin
    @(posedge clk);
    n++;
  end
  check(u_dram.n_err_reads != errs0, {what, ": the walker read no trie sector"});
  if (u_dram.n_err_reads == errs0) finish_test();
  $display("trie_loss_deadlock %s: walker read error at cycle %0d, %0d L2 requests open", what, cycle,
           u_l2.n_out);

  // Forced boundary
  adv0 = u_ref.advances;
  n = 0;
  while (u_ref.advances == adv0 && n < 50000) begin
    @(posedge clk);
    n++;
  end
  check(u_ref.advances != adv0, {what, ": no forced checkpoint after the loss"});
  if (u_ref.advances == adv0) finish_test();
  loss_boundary_cycle = cycle;
  wait_cycles(20);
  reg_read(R_GEN, g1);
  check(g1[15:0] != g0[15:0], $sformatf("%s: GEN %0d after the forced checkpoint, %0d before", what, g1[15:0],
        g0[15:0]));
  u_ref.stamp = 0;
  u_ref.gen = int'(g1[15:0]);
  cnt_read(CNT_COMMITS, loss_commits);
  expect_event(EV_TRIE_LOST, -1, what);
  irq_expect(IRQ_TRACKING_LOST, 1, what);

  // Logging goes on
  for (int k = 0; k < 4; k++) loss_progress(5000, $sformatf("%s, window %0d", what, k));
endtask

task automatic t_trie_loss_deadlock();
  int nodes, slot, n, commits, losses;
  prog_region(0, DATA_BASE, 40);
  prog_region(1, DATA_BASE + 36'(40 * 4096), 24);
  for (int r = 2; r < 4; r++) prog_region(r, 36'd0, 0);
  prog_ring(RING_BASE, 64);
  meta_need(nodes, slot);
  prog_meta(META_BASE, slot, nodes);
  reg_write(R_UNDO_PERIOD, 32'(LOSS_UNDO_PERIOD));
  reg_write(R_QUIESCE_TIMEOUT, 32'd30000);
  prog_ratio(LOSS_RATIO);
  prog_mram_sized(3 * LOSS_LINES + 1, 0, 0);
  reg_write(R_IRQ_ENABLE, IRQ_ALL);
  enable_engine();
  losses = REDO_EN == 0 ? 2 : 1;

  fork
    loss_traffic();
  join_none
  n = 0;
  while (u_ref.aw_total < 1500 && n < 200000) begin
    @(posedge clk);
    n++;
  end
  check(u_l2.n_out >= 16, $sformatf("%0d L2 requests open before the loss", u_l2.n_out));
  loss_watch = 1;
  loss_step("first loss");
  for (int k = 1; k < losses; k++) begin
    wait_cycles(2000);
    loss_step($sformatf("loss %0d", k + 1));
  end

  // Logging goes on under the full build's capture and checkpoint work
  if (REDO_EN != 0)
    for (int k = 0; k < 10; k++) loss_progress(10000, $sformatf("%0d cycles after the loss", 20000 + 10000 * k));

  // The capture after the loss commits while the traffic goes on, and so
  // does the checkpoint of the next generation, whose boundary needs a slot
  // formatted under that traffic
  if (REDO_EN != 0) begin
    longint limit;
    limit = 0;
    for (int k = 1; k <= 2; k++) begin
      limit += LOSS_CKPT_MAX + (k == 2 ? 3584 * slot + (LOSS_RATIO + 1) * LOSS_UNDO_PERIOD : 0);
      cnt_read(CNT_COMMITS, commits);
      while (commits < loss_commits + k && cycle - loss_boundary_cycle < limit) begin
        wait_cycles(256);
        cnt_read(CNT_COMMITS, commits);
      end
      $display("trie_loss_deadlock: commit %0d after the loss %0d cycles after the forced boundary (bound %0d), %0d L2 requests open",
               k, cycle - loss_boundary_cycle, limit, u_l2.n_out);
      check(commits >= loss_commits + k, $sformatf(
            "commit %0d after the loss missing %0d cycles after the forced boundary under L2 traffic", k,
            cycle - loss_boundary_cycle));
      check(u_l2.n_out >= 16, $sformatf("%0d L2 requests open at commit %0d", u_l2.n_out, k));
      if (commits < loss_commits + k) break;
    end
  end

  // Traffic stops and every request is answered
  loss_traffic_stop = 1;
  n = 0;
  while (!loss_traffic_done && n < 100000) begin
    wait_cycles(64);
    n += 64;
  end
  check(loss_traffic_done, $sformatf("L2 traffic stalled after %0d accepted writes, %0d requests open",
        u_ref.aw_total, u_l2.n_out));
  if (!loss_traffic_done) finish_test();
  n = 0;
  while (u_l2.n_out != 0 && n < 100000) begin
    @(posedge clk);
    n++;
  end
  check(u_l2.n_out == 0, $sformatf("%0d L2 requests never answered", u_l2.n_out));

  // Redo checkpoints resume once the traffic has stopped
  if (REDO_EN != 0) begin
    n = 0;
    cnt_read(CNT_COMMITS, commits);
    while (commits <= loss_commits && n < 600000) begin
      wait_cycles(256);
      n += 256;
      cnt_read(CNT_COMMITS, commits);
    end
    check(commits > loss_commits, $sformatf("no redo checkpoint committed in %0d cycles after the traffic stopped",
          n));
  end
  loss_watch = 0;
  check(loss_marked == losses, $sformatf("%0d walker read errors, %0d injected", loss_marked, losses));
  l2_idle();
  expect_no_event(EV_QUIESCE_TIMEOUT, "traffic after the loss");
  irq_expect(IRQ_QUIESCE_TIMEOUT, 0, "traffic after the loss");
  compare_dram("after the trie loss");
  end_checks();
endtask

// -----------------------------------------------------------------------------
// rollback_two_boundaries
// -----------------------------------------------------------------------------
// A rollback inside generation 2 whose advance is the boundary into 3. A
// deeper rollback would reach back into generation 1, before the previous
// redo boundary, and is refused. Every recovery point of the next commit must
// then match memory at its boundary.
task automatic t_rollback_two_boundaries();
  logic [31:0] d, st;
  logic [35:0] lines[8];
  int g, gin1, gen1, c0, rises0, aborts0, n;
  redo_start_or_stop(16, 4, 0, 0);
  gin1 = u_ref.cur_gin;
  reg_read(R_GEN, d);
  gen1 = int'(d[15:0]);

  // The first boundary waits for the start capture, so let it finish
  n = 0;
  reg_read(R_REDO_STATUS, st);
  while (st[11] && n < 400000) begin
    wait_cycles(64);
    n += 64;
    reg_read(R_REDO_STATUS, st);
  end
  check(!st[11], $sformatf("start capture still running after %0d cycles", n));

  // Generation 1: eight lines written once, in its last interval
  for (int k = 0; k < 3; k++) begin
    wait_trie_idle(400);
    checkpoint();
  end
  wait_trie_idle(400);
  for (int i = 0; i < 8; i++) begin
    lines[i] = {prot_line(i * 97 + 5), 6'd0};
    write_rand_line(i, lines[i]);
  end
  l2_idle();
  next_boundary("into generation 2", g);
  check(g == gen1 + 1 && u_ref.cur_gin == gin1 + 4, $sformatf(
        "generation 2 begins at interval %0d with GEN %0d, expected %0d and %0d", u_ref.cur_gin, g, gin1 + 4,
        gen1 + 1));
  wait_commits(1, 400000, "checkpoint of the start capture");
  mram_check("after the first commit", 1);

  // Writes in generation 2 up to stamp 3
  reg_read(R_STATUS, st);
  n = 0;
  while (int'(st[22:16]) < 3 && n < 8) begin
    for (int i = 0; i < 8; i++) write_rand_line(i, {prot_line(i * 61 + 300 + n), 6'd0});
    l2_idle();
    checkpoint();
    reg_read(R_STATUS, st);
    n++;
  end
  for (int i = 0; i < 8; i++) write_rand_line(i, {prot_line(i * 61 + 400), 6'd0});
  l2_idle();
  check(int'(st[22:16]) == 3 && u_ref.cur_gin == gin1 + 7, $sformatf(
        "interval %0d stamp %0d before the first rollback, expected %0d and 3", u_ref.cur_gin, st[22:16], gin1 + 7));
  expect_retained("before the first rollback");

  // First rollback, inside generation 2
  rollback(3, 1);
  compare_dram("first rollback");
  adopt_stamp_gen();
  check(u_ref.gen == gen1 + 2 && u_ref.stamp == 0, $sformatf(
        "GEN %0d stamp %0d after the first rollback, expected a boundary into %0d", u_ref.gen, u_ref.stamp, gen1 + 2));
  reg_expect(R_STATUS, 32'h0200, 32'h0F00, "RETAINED after the first rollback");

  // Depths 4 and 3 reach before the boundary into generation 2
  for (int depth = 4; depth >= 3; depth--) begin
    rises0 = q_rises;
    reg_write(R_ERRLOG_CLEAR, 0);
    rollback(depth, 0);
    check(q_rises == rises0, $sformatf("rollback of depth %0d raised a quiesce", depth));
    expect_no_event(EV_ROLLBACK_DONE, $sformatf("refused depth %0d", depth));
    expect_no_event(EV_REDO_ABORT, $sformatf("refused depth %0d", depth));
    compare_dram($sformatf("refused depth %0d", depth));
  end

  // Depth 2 crosses the boundary into generation 3 only, and aborts the checkpoint of T(2)
  cnt_read(CNT_REDO_ABORTS, aborts0);
  reg_write(R_ERRLOG_CLEAR, 0);
  rollback(2, 1);
  compare_dram("depth 2");
  wait_counter(CNT_REDO_ABORTS, aborts0 + 1, 100000, "depth 2");
  expect_event(EV_REDO_ABORT, RA_ROLLBACK, "depth 2");
  adopt_stamp_gen();

  // Next commit: every recovery point against memory at its boundary
  redo_traffic(32, 2);
  l2_idle();
  cnt_read(CNT_COMMITS, c0);
  next_boundary("after the rollbacks", g);
  wait_commits(c0 + 1, 400000, "commit after the rollbacks");
  mram_check("commit after the rollbacks", 1);

  // Restore to the newest point
  for (int c = 0; c < 4; c++) reg_write(R_POLICY0 + 12'(4 * c), 32'(ACT_LOG));
  rs_prepare(0, 1, "restore after the rollbacks");
  rs_command(0, "restore after the rollbacks");
  rs_finish("restore after the rollbacks", 1);
  redo_end("rollback_two_boundaries");
endtask

// -----------------------------------------------------------------------------
// cmd_after_rollback
// -----------------------------------------------------------------------------
// A second register write right behind an accepted CMD.ROLLBACK. With the APB
// driver back to back, the two access phases are three cycles apart.
task automatic cmd_in_rollback(input logic [11:0] addr, input logic [31:0] data, input int gap,
                               input string what);
  int prior_adv, prior_rb, rises0, n, code;
  logic [31:0] d;

  // Fresh start, so that a failed case leaves nothing behind
  n = 0;
  while (quiesce_req === 1'b1 && n < 200000) begin
    @(posedge clk);
    n++;
  end
  reg_write(R_CTRL, 32'h0);
  u_ref.stopped();
  wait_redo_quiet(200000, {what, ": stop before the case"});
  u_ref.resync();
  basic_start(16, 32);

  for (int i = 0; i < 40; i++) write_rand_line(i % 16, DATA_BASE + 36'(urand(1024) * 64));
  l2_idle();
  checkpoint();
  for (int i = 0; i < 40; i++) write_rand_line(i % 16, DATA_BASE + 36'(urand(1024) * 64));
  l2_idle();
  irq_clear_all();
  reg_write(R_ERRLOG_CLEAR, 0);
  reg_write(R_PROG_ERR, 0);
  prior_adv = u_ref.advances;
  prior_rb = u_ref.rb_done;
  rises0 = q_rises;

  u_ref.rb_depth = 1;
  reg_write(R_CMD, 32'h102);
  if (gap > 0) wait_cycles(gap);
  reg_write(addr, data);

  n = 0;
  while (u_ref.rb_done == prior_rb && n < 200000) begin
    @(posedge clk);
    n++;
  end
  check(u_ref.rb_done != prior_rb, {what, ": rollback did not finish"});
  if (u_ref.rb_done == prior_rb) finish_test();
  wait_cycles(400);

  // Second write refused, rollback alone carried out. A restore in the
  // undo-only build may be refused as not built instead.
  reg_read(R_PROG_ERR, d);
  code = PE_BUSY;
  if (addr == R_CMD && data == 32'h4 && REDO_EN == 0 && d[7:0] == PE_NOT_BUILT) code = PE_NOT_BUILT;
  check(d[7:0] == code, $sformatf("%s: PROG_ERR %0d, expected BUSY (%0d)", what, d[7:0], PE_BUSY));
  irq_expect(IRQ_PROG_ERR, 1, what);
  expect_event(EV_PROG_ERR, code, what);
  check(u_ref.advances == prior_adv + 1 && q_rises == rises0 + 1, $sformatf(
        "%s: %0d advances and %0d quiesce requests, expected one each", what, u_ref.advances - prior_adv,
        q_rises - rises0));
  expect_event(EV_ROLLBACK_DONE, 1, what);
  irq_expect(IRQ_ROLLBACK_DONE, 1, what);
  expect_no_event(RS_EV_DONE, what);
  expect_no_event(RS_EV_FAILED, what);
  reg_expect(R_CTRL, 1, 32'h1, {what, ": CTRL.ENABLE"});
  reg_expect(R_STATUS, 32'h1, 32'h9F, {what, ": STATUS"});
  reg_expect(R_GIN, 32'(u_ref.cur_gin), 32'hFFFF_FFFF, {what, ": GIN"});
  compare_dram(what);
endtask

task automatic t_cmd_after_rollback();
  cmd_in_rollback(R_CMD, 32'h1, 0, "CHECKPOINT with one idle cycle");
  cmd_in_rollback(R_CMD, 32'h1, 1, "CHECKPOINT with two idle cycles");
  cmd_in_rollback(R_CMD, 32'h1, 2, "CHECKPOINT with three idle cycles");
  cmd_in_rollback(R_CMD, 32'h4, 0, "RESTORE");
  cmd_in_rollback(R_CMD, 32'h8, 0, "UNFREEZE");
  cmd_in_rollback(R_CMD, 32'h102, 0, "ROLLBACK");
  cmd_in_rollback(R_CTRL, 32'h0, 0, "CTRL.ENABLE = 0");
  end_checks();
endtask

// -----------------------------------------------------------------------------
// reset_one_cycle
// -----------------------------------------------------------------------------
// i_rst_n low for exactly one edge, with an APB read posted so that its setup
// phase is the first cycle after the reset
task automatic reset_pulse(input string what);
  logic [31:0] d;
  bit err;
  int seq, n, records0;
  check(u_l2.n_out > 0, {what, ": no L2 traffic in flight at the reset"});
  @(posedge clk);
  rst_n <= 1'b0;
  fork
    begin
      @(posedge clk);
      rst_n <= 1'b1;
    end
    u_apb.access(0, R_ID, 0, 0, d, err);
  join
  check(d == 32'h464A_4350 && !err && u_apb.last_waits == 0, $sformatf(
        "%s: APB read in the first cycle after the reset gave %h, error %0b, %0d wait states", what, d, err,
        u_apb.last_waits));
  u_ref.reset_state();
  u_ref.resync();
  records0 = u_mon.records;

  // Protected write accepted, passed through unlogged
  u_l2.write_line(1, DATA_BASE + 36'h40, rand_line(), seq);
  n = 0;
  while (u_l2.t_acc[seq%65536] < 0 && n < 400) begin
    @(posedge clk);
    n++;
  end
  check(n <= 257, $sformatf("%s: first write accepted %0d cycles after the reset", what, n));
  l2_idle();
  check(u_mon.records == records0, $sformatf("%s: %0d records for a write while disabled", what,
        u_mon.records - records0));
  compare_dram({what, ": write after the reset"});
  rst_reg_values({what, ": after the reset"});
endtask

task automatic t_reset_one_cycle();
  int records0;

  // In first writes
  basic_start(16, 32);
  set_dram_random(1);
  for (int i = 0; i < 150; i++) write_rand_legal(urand(64), DATA_BASE + 36'(urand(1024) * 64));
  wait_cycles(150);
  reset_pulse("reset in first writes");

  // In a checkpoint quiesce with writes queued
  basic_start(16, 32);
  for (int i = 0; i < 100; i++) write_rand_legal(urand(64), DATA_BASE + 36'(urand(1024) * 64));
  wait_cycles(60);
  reg_write(R_CMD, 32'h1);
  wait_cycles(3 + urand(8));
  reset_pulse("reset at a checkpoint");

  // Engine starts and logs again
  set_dram_random(0);
  basic_start(16, 32);
  records0 = u_mon.records;
  for (int i = 0; i < 32; i++) write_rand_line(i % 16, DATA_BASE + 36'(i * 64));
  l2_idle();
  check(u_mon.records == records0 + 32, $sformatf("%0d records for 32 first writes after the resets",
        u_mon.records - records0));
  checkpoint();
  for (int i = 0; i < 32; i++) write_rand_line(i % 16, DATA_BASE + 36'(i * 128));
  l2_idle();
  rollback(2, 1);
  compare_dram("rollback after the resets");
  end_checks();
endtask

// -----------------------------------------------------------------------------
// redo_req_in_rollback_drain
// -----------------------------------------------------------------------------
// A REDO request while a rollback waits for its accepted writes, before any
// replay read
task automatic t_redo_req_in_rollback_drain();
  int n, reads0, recov0, delay;
  longint rise;
  bit found;
  logic [31:0] d0, a;
  string name;
  name = "REDO in the rollback drain";
  rs_chain(2, 96);
  for (int c = 0; c < 4; c++) reg_write(R_POLICY0 + 12'(4 * c), 32'(ACT_LOG));
  reg_write(R_POLICY0, 32'(ACT_REDO));
  wait_redo_quiet(200000, {name, ": before the rollback"});
  rs_prepare(0, 1, name);

  // 120 first writes with slow DRAM, then the rollback
  u_dram.set_timing(60, 90, 0, 0);
  for (int i = 0; i < 120; i++) write_rand_line(i % 16, {prot_line(i * 2 + 1), 6'd0});
  n = 0;
  while (u_l2.n_out < 16 && n < 2000) begin
    @(posedge clk);
    n++;
  end
  check(u_l2.n_out >= 16, $sformatf("%s: %0d L2 requests open", name, u_l2.n_out));
  reads0 = u_mon.rb_reads;
  recov0 = u_mon.recov_writes;
  u_ref.rb_depth = 1;
  u_ref.rb_expect_fail = 1;
  reg_write(R_CMD, 32'h102);

  // Writes still queued in the L2 are held back until the restore is over
  u_l2.max_out = 0;
  n = 0;
  while (quiesce_req !== 1'b1 && n < 2000) begin
    @(posedge clk);
    n++;
  end
  check(quiesce_req === 1'b1 && quiesce_mode === 1'b1, {name, ": no rollback quiesce"});
  rise = cycle;
  delay = urand(61);
  wait_cycles(delay);
  check(u_mon.rb_reads == reads0 && u_mon.recov_writes == recov0, $sformatf(
        "%s: %0d replay reads and %0d write-backs before the event, %0d cycles after the quiesce rose", name,
        u_mon.rb_reads - reads0, u_mon.recov_writes - recov0, cycle - rise));
  $display("redo_req_in_rollback_drain: class 0 event %0d cycles after the quiesce rose, %0d L2 requests open",
           cycle - rise, u_l2.n_out);
  u_err.pulse(0, 0);

  rs_finish(name, 1);
  u_dram.set_timing(10, 10, 0, 0);
  find_event(EV_ERR_INTAKE, -1, 64, found, d0, a);
  check(found && d0[11:8] == 4'd0 && d0[13:12] == 2'd0, $sformatf("%s: ERR_INTAKE entry %h", name, d0));
  expect_event(EV_ROLLBACK_ABANDON, 1, name);
  expect_no_event(EV_ROLLBACK_DONE, name);
  expect_no_event(EV_ROLLBACK_REFUSED, name);
  irq_expect(IRQ_ROLLBACK_DONE, 0, name);

  // Queued writes go on after the release
  u_l2.max_out = 64;
  l2_idle();
  compare_dram({name, ": queued writes after the restore"});
  rs_resume(name);
  redo_end("redo_req_in_rollback_drain");
endtask

// -----------------------------------------------------------------------------
// undo_req_after_restore
// -----------------------------------------------------------------------------
// An UNDO request that waits for a restore is refused once it is served
task automatic t_undo_req_after_restore();
  int n, rises0;
  bit found;
  logic [31:0] d0, a, d;
  string name;
  name = "UNDO during a restore";
  rs_chain(2, 96);
  redo_traffic(64, 4);
  l2_idle();
  for (int c = 0; c < 4; c++) reg_write(R_POLICY0 + 12'(4 * c), 32'(ACT_LOG));
  reg_write(R_POLICY0 + 12'd8, 32'(ACT_UNDO) | 32'h100);

  // Class 2 event while the restore reads MRAM
  u_mram.set_timing(60, 60, 0, 0);
  rs_prepare(0, 1, name);
  rs_command(0, name);
  rs_wait_reads(8, name);
  u_err.pulse(5, 2);
  n = 0;
  while (quiesce_req === 1'b1 && n < RS_WAIT) begin
    reg_read(R_STATUS, d);
    if (d[RS_ST_RESTORE]) rs_seen_status = 1;
    n += 4;
  end
  check(quiesce_req !== 1'b1, {name, ": restore quiesce never released"});
  if (quiesce_req === 1'b1) finish_test();
  rises0 = q_rises;
  wait_cycles(300);

  // Refused once served, with no second quiesce
  check(q_rises == rises0 && quiesce_req !== 1'b1, $sformatf(
        "%s: %0d quiesce requests after the release of the restore", name, q_rises - rises0));
  find_event(EV_ERR_INTAKE, -1, 64, found, d0, a);
  check(found && d0[11:8] == 4'd5 && d0[13:12] == 2'd2, $sformatf("%s: ERR_INTAKE entry %h", name, d0));
  expect_event(EV_ROLLBACK_REFUSED, 1, name);
  expect_no_event(EV_ROLLBACK_DONE, name);
  irq_expect(IRQ_ROLLBACK_FAILED, 1, name);
  irq_expect(IRQ_ROLLBACK_DONE, 0, name);
  rs_finish(name, 1);
  u_mram.set_timing(10, 10, 0, 0);
  rs_resume(name);
  redo_end("undo_req_after_restore");
endtask

// -----------------------------------------------------------------------------
// Selection
// -----------------------------------------------------------------------------
initial begin
  test_names.push_back("old_read_after_advance");
  test_names.push_back("trie_loss_deadlock");
  test_names.push_back("rollback_two_boundaries");
  test_names.push_back("cmd_after_rollback");
  test_names.push_back("reset_one_cycle");
  test_names.push_back("redo_req_in_rollback_drain");
  test_names.push_back("undo_req_after_restore");
end

initial begin : run_old_read_after_advance
  wait (tests_go);
  if (test_name == "old_read_after_advance") begin
    t_old_read_after_advance();
    finish_test();
  end
end

initial begin : run_trie_loss_deadlock
  wait (tests_go);
  if (test_name == "trie_loss_deadlock") begin
    t_trie_loss_deadlock();
    finish_test();
  end
end

initial begin : run_rollback_two_boundaries
  wait (tests_go);
  if (test_name == "rollback_two_boundaries") begin
    t_rollback_two_boundaries();
    finish_test();
  end
end

initial begin : run_cmd_after_rollback
  wait (tests_go);
  if (test_name == "cmd_after_rollback") begin
    t_cmd_after_rollback();
    finish_test();
  end
end

initial begin : run_reset_one_cycle
  wait (tests_go);
  if (test_name == "reset_one_cycle") begin
    t_reset_one_cycle();
    finish_test();
  end
end

initial begin : run_redo_req_in_rollback_drain
  wait (tests_go);
  if (test_name == "redo_req_in_rollback_drain") begin
    t_redo_req_in_rollback_drain();
    finish_test();
  end
end

initial begin : run_undo_req_after_restore
  wait (tests_go);
  if (test_name == "undo_req_after_restore") begin
    t_undo_req_after_restore();
    finish_test();
  end
end
