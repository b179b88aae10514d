// =============================================================================
// cases_redo.svh : redo checkpoint, commit and restore cases
// =============================================================================

localparam int CR_IRQ_RESTORE_DONE = 14;
localparam int CR_IRQ_RESTORE_FAILED = 15;

// -----------------------------------------------------------------------------
// Shared steps
// -----------------------------------------------------------------------------
// redo_start with an undo period of its own
task automatic cr_start(input int pages, input int ratio, input int pool, input int period);
  longint s_before;
  int w_before;
  logic [31:0] g;
  prog_layout(pages, 32);
  reg_write(R_UNDO_PERIOD, 32'(period));
  prog_ratio(ratio);
  if (mck_consol != 0) reg_write(R_CONSOL_RATIO, 32'(mck_consol));
  prog_mram_sized(pool, 0, 0);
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

// Newest log entry with the code (detail < 0 matches any), its detail and 36-bit address
task automatic cr_find(input int code, input int detail, output bit found, output int got_detail,
                       output logic [35:0] addr);
  logic [31:0] st, d0, d2, d3;
  int count, next, idx;
  found = 0;
  got_detail = -1;
  addr = 0;
  reg_read(R_ERRLOG_STATUS, st);
  count = int'(st[6:0]);
  next  = int'(st[13:8]);
  for (int i = 1; i <= count; i++) begin
    idx = (next - i + 64) % 64;
    reg_write(R_ERRLOG_INDEX, 32'(idx));
    reg_read(R_ERRLOG_DATA0, d0);
    if (int'(d0[7:0]) != code || (detail >= 0 && int'(d0[31:16]) != detail)) continue;
    reg_read(R_ERRLOG_DATA0 + 12'h8, d2);
    reg_read(R_ERRLOG_DATA0 + 12'hC, d3);
    found = 1;
    got_detail = int'(d0[31:16]);
    addr = {d3[3:0], d2};
    return;
  end
endtask

// Entries of one code and detail (< 0 any) among the entries held
task automatic cr_count(input int code, input int detail, output int n);
  logic [31:0] st, d0;
  int count, next;
  n = 0;
  reg_read(R_ERRLOG_STATUS, st);
  count = int'(st[6:0]);
  next  = int'(st[13:8]);
  for (int i = 1; i <= count; i++) begin
    reg_write(R_ERRLOG_INDEX, 32'((next - i + 64) % 64));
    reg_read(R_ERRLOG_DATA0, d0);
    if (int'(d0[7:0]) == code && (detail < 0 || int'(d0[31:16]) == detail)) n++;
  end
endtask

// Boundaries and commits taken until the commit counter passes c0, at most
// rounds boundaries, each after writes to lines random lines
task automatic cr_commit_within(input int c0, input int rounds, input int lines, input string what,
                                output int taken);
  int g, c;
  taken = 0;
  cnt_read(CNT_COMMITS, c);
  while (c <= c0 && taken < rounds) begin
    for (int i = 0; i < lines; i++) write_rand_line(i % 16, {prot_line(urand(mr_p)), 6'd0});
    next_boundary($sformatf("%s, boundary %0d", what, taken + 1), g);
    copy_start();
    for (int t = 0; t < 400 && c <= c0; t++) begin
      wait_cycles(250);
      cnt_read(CNT_COMMITS, c);
      if (mp_wr_open == 0 && mp_rd_open == 0 && t > 40) break;
    end
    taken++;
  end
  check(c > c0, $sformatf("%s: no commit in %0d redo intervals (%0d undo advances)", what, taken,
        taken * u_ref.cfg_ratio));
endtask

// Redo state for a failure message
task automatic cr_state(input string what);
  logic [31:0] st, rst, gen;
  int aborts, commits, det;
  bit found;
  logic [35:0] a;
  reg_read(R_REDO_STATUS, st);
  reg_read(R_STATUS, rst);
  reg_read(R_GEN, gen);
  cnt_read(CNT_REDO_ABORTS, aborts);
  cnt_read(CNT_COMMITS, commits);
  cr_find(EV_REDO_ABORT, -1, found, det, a);
  $display("[%0d] %s: REDO_STATUS %h, STATUS %h, GEN %0d, %0d commits, %0d aborts, newest REDO_ABORT detail %0d, MRAM AW by source %0d %0d %0d %0d",
           cycle, what, st, rst, gen[15:0], commits, aborts, det, mp_aw[0], mp_aw[1], mp_aw[2], mp_aw[3]);
endtask

// =============================================================================
// redo_wb_reorder
// =============================================================================
// Bursts of first writes to consecutive lines, one checkpoint after each, until
// three redo boundaries have passed, with the DRAM completing IDs out of order
// and landing write data late
task automatic t_redo_wb_reorder();
  int g0, g1, n, start, commits, aborts, count3, count_any;
  logic [31:0] d;
  u_dram.set_reorder(1, 24);
  cr_start(16, 3, 0, 400000);
  reg_read(R_GEN, d);
  g0 = int'(d[15:0]);
  start = urand(mr_p);
  g1 = g0;
  for (int b = 0; b < 60 && g1 - g0 < 3; b++) begin
    n = 50 + urand(281);
    for (int i = 0; i < n; i++) write_rand_line(i % 16, {prot_line((start + i) % mr_p), 6'd0});
    start = (start + n) % mr_p;
    l2_idle();
    checkpoint();
    reg_read(R_GEN, d);
    g1 = int'(d[15:0]);
  end
  check(g1 - g0 >= 3, $sformatf("%0d redo boundaries in 60 bursts", g1 - g0));
  copy_start();
  wait_redo_quiet(400000, "last checkpoint");
  cr_count(EV_REDO_ABORT, RA_CHECK, count3);
  cr_count(EV_REDO_ABORT, -1, count_any);
  cnt_read(CNT_REDO_ABORTS, aborts);
  cnt_read(CNT_COMMITS, commits);
  $display("redo_wb_reorder: %0d generations ended, %0d commits, %0d aborts (%0d of them detail 3), %0d late DRAM writes",
           g1 - g0, commits, aborts, count3, u_dram.mix_late_writes);
  check(count3 == 0, $sformatf("%0d REDO_ABORT entries with detail 3 (check failed at commit)", count3));
  check(aborts == 0 && count_any == 0, $sformatf("%0d redo aborts counted, %0d logged", aborts, count_any));
  check(commits >= g1 - g0, $sformatf("%0d commits for %0d ended generations", commits, g1 - g0));
  check(u_dram.mix_late_writes > 0, "no DRAM write landed at its B");
  irq_expect(IRQ_REDO_ABORT, 0, "redo_wb_reorder");
  expect_redo_regs("redo_wb_reorder");
  compare_dram("redo_wb_reorder");
  redo_end("redo_wb_reorder");
endtask

// =============================================================================
// redo_stop_copying
// =============================================================================
// Stop 20 to 15,000 cycles after the copier's first pool write on the full
// capture, with the L2 idle or with first writes under way, then start again
task automatic t_redo_stop_copying();
  int g, delay, c0, a0, n;
  bit busy;
  logic [31:0] st;
  logic [127:0] image[2][16];
  for (int round = 0; round < 4; round++) begin
    cr_start(64, 2, 0, 1000000);
    next_boundary($sformatf("round %0d: first boundary", round), g);
    checkpoint();
    wait_mram_aw(MSRC_COPY, mr_pool_base, mr_pool_base + 30'(mr_pool_lines * 64), 200000,
                 $sformatf("round %0d: copier start", round));
    delay = round == 0 ? 20 + urand(80) : round == 1 ? 15000 : 100 + urand(14900);
    busy  = round % 2 == 1;
    for (int s = 0; s < 2; s++)
    for (int i = 0; i < 16; i++) image[s][i] = mbeat(30'(s * 4096 + i * 16));
    cnt_read(CNT_REDO_ABORTS, a0);
    cnt_read(CNT_COMMITS, c0);
    irq_clear_all();
    reg_write(R_ERRLOG_CLEAR, 0);
    fork
      if (busy) for (int i = 0; i < 64; i++) write_rand_line(i % 16, {prot_line(urand(mr_p)), 6'd0});
      begin
        wait_cycles(delay);
        reg_read(R_REDO_STATUS, st);
        check(st[7], $sformatf("round %0d: copier not running before the stop (REDO_STATUS %h)", round, st));
        reg_write(R_CTRL, 32'd0);
        u_ref.stopped();
      end
    join
    l2_idle();
    $display("[%0d] redo_stop_copying round %0d: stop %0d cycles after the first copy, %s", cycle, round,
             delay, busy ? "writes under way" : "L2 idle");

    // Bits fall once the responses are in
    n = 0;
    reg_read(R_REDO_STATUS, st);
    while (st[11:6] != 0 && n < 50000) begin
      wait_cycles(64);
      n += 64;
      reg_read(R_REDO_STATUS, st);
    end
    check(st[11:6] == 0, $sformatf("round %0d: REDO_STATUS %h 50,000 cycles after the stop", round, st));
    check(mp_wr_open == 0 && mp_rd_open == 0, $sformatf("round %0d: %0d MRAM writes and %0d reads open", round,
          mp_wr_open, mp_rd_open));
    expect_counter(CNT_REDO_ABORTS, a0, $sformatf("round %0d: abort counter", round));
    expect_counter(CNT_COMMITS, c0, $sformatf("round %0d: commit counter", round));
    expect_no_event(EV_REDO_ABORT, $sformatf("round %0d", round));
    for (int s = 0; s < 2; s++)
    for (int i = 0; i < 16; i++)
    check(mbeat(30'(s * 4096 + i * 16)) == image[s][i], $sformatf(
          "round %0d: superblock slot %0d beat %0d changed by the stop", round, s, i));
    mram_check($sformatf("round %0d: after the stop", round), 0);
    compare_dram($sformatf("round %0d: after the stop", round));
    if (errors != 0) break;

    // A start is then taken
    reg_write(R_PROG_ERR, 0);
  end
  if (errors == 0) begin
    cr_start(64, 2, 0, 1000000);
    for (int i = 0; i < 64; i++) write_rand_line(i % 16, {prot_line(urand(mr_p)), 6'd0});
    next_boundary("after the last stop", g);
    wait_commits(1, 400000, "commit after the last start");
    redo_end("redo_stop_copying");
  end
endtask

// =============================================================================
// restore_failed_enabled
// =============================================================================
// A restore beyond the chain fails with the engine enabled, and checkpoints
// then go on from the chain kept in MRAM
task automatic cr_failed_restore_checks(input string what, input logic [31:0] st0, input logic [31:0] rg0,
                                        input logic [31:0] seq0);
  int c0, g, len0, taken;
  logic [31:0] st;
  reg_expect(R_REDO_STATUS, st0, 32'h0000_103F, {what, ": REDO_STATUS after the failure"});
  reg_expect(R_REDO_GEN, rg0, 32'hFFFF_FFFF, {what, ": REDO_GEN after the failure"});
  reg_expect(R_SB_SEQ_LO, seq0, 32'hFFFF_FFFF, {what, ": SB_SEQ after the failure"});
  reg_expect(R_CTRL, 1, 32'h1, {what, ": CTRL.ENABLE after the failure"});
  mram_check({what, ": after the failure"}, 1);
  len0 = sb_len[sb_cur];

  // Two more checkpoints commit, each appending to the kept chain. An
  // exhaustion abort on the way is allowed, so boundaries are driven on.
  for (int k = 0; k < 2; k++) begin
    cnt_read(CNT_COMMITS, c0);
    g = newest_gen();
    redo_traffic(96, 6);
    l2_idle();
    cr_commit_within(c0, 4, 0, $sformatf("%s: commit %0d after the failure", what, k + 1), taken);
    if (errors != 0) begin
      cr_state(what);
      return;
    end
    wait_redo_quiet(200000, $sformatf("%s: commit %0d after the failure", what, k + 1));
    mram_check($sformatf("%s: commit %0d after the failure", what, k + 1), 1);
    check(newest_gen() > g, $sformatf("%s: newest entry %0d after the commit, %0d before it", what, newest_gen(), g));
    expect_redo_regs($sformatf("%s: commit %0d after the failure", what, k + 1));
  end
  reg_read(R_REDO_STATUS, st);
  check(st[3] || st[2:0] != 0, $sformatf("%s: REDO_STATUS %h holds no chain", what, st));
  check(sb_bvalid[sb_cur] || sb_len[sb_cur] >= len0, $sformatf(
        "%s: chain of %0d entries after two commits, %0d before the failure", what, sb_len[sb_cur], len0));
endtask

task automatic t_restore_failed_enabled();
  logic [31:0] st0, rg0, seq0;
  rs_chain(2, 96);
  redo_traffic(48, 4);
  l2_idle();
  wait_redo_quiet(200000, "before the restore");
  reg_read(R_REDO_STATUS, st0);
  reg_read(R_REDO_GEN, rg0);
  reg_read(R_SB_SEQ_LO, seq0);
  check(st0[2:0] != 0, $sformatf("REDO_STATUS %h before the restore, expected a chain", st0));

  // Command, position 7
  rs_prepare(7, 1, "position 7");
  check(rs_chosen < 0, "position 7 finds a recovery point");
  rs_command(7, "position 7");
  rs_finish("position 7", -1);
  compare_dram("after position 7");
  cr_failed_restore_checks("position 7", st0, rg0, seq0);
  if (errors != 0) return;

  // REDO policy of class 1, position 9
  redo_traffic(48, 4);
  l2_idle();
  wait_redo_quiet(200000, "before the policy restore");
  reg_read(R_REDO_STATUS, st0);
  reg_read(R_REDO_GEN, rg0);
  reg_read(R_SB_SEQ_LO, seq0);
  for (int c = 0; c < 4; c++) reg_write(R_POLICY0 + 12'(4 * c), 32'(ACT_LOG));
  reg_write(R_POLICY0 + 12'd4, 32'(ACT_REDO) | 32'h900);
  rs_prepare(9, 1, "policy position 9");
  check(rs_chosen < 0, "position 9 finds a recovery point");
  u_err.pulse(2, 1);
  rs_finish("policy position 9", -1);
  compare_dram("after policy position 9");
  cr_failed_restore_checks("policy position 9", st0, rg0, seq0);
  if (errors == 0) redo_end("restore_failed_enabled");
endtask

// =============================================================================
// redo_sb_err_exhausted
// =============================================================================
// Three superblock errors in a row once fewer than P places remain between head
// and limit, every later MRAM write good: a later checkpoint must commit
// Places from head to limit recorded by superblock write k
function automatic int cr_sbw_places(input int k);
  return places_between(sbw_beat[k%MCK_SBLOG][1][31:0], sbw_beat[k%MCK_SBLOG][1][95:64]);
endfunction

// Superblock write k appends a second of generation g
function automatic bit cr_sbw_commits(input int k, input int g);
  int len;
  logic [127:0] en;
  len = int'(sbw_beat[k%MCK_SBLOG][4][8:6]);
  if (sbw_resp[k%MCK_SBLOG] != 0 || len == 0) return 0;
  en = sbw_beat[k%MCK_SBLOG][5+len-1];
  return en[2:1] == 2'd0 && ent_last(en) == g;
endfunction

task automatic t_redo_sb_err_exhausted();
  int c0, a0, d0, n, places, sb0, errs0, taken, c1, d2, rounds, g, k;
  bit armed, seen;
  mck_consol = 32'h0202;
  cr_start(4, 2, 2 * 256 + 1, 1000000);
  armed = 0;
  rounds = 0;
  errs0 = 0;

  // Rounds of writes to every line until a commit leaves fewer than P places,
  // then the three errors are armed at once for the step that follows it
  while (!armed && rounds < 40) begin
    write_all_lines(1);
    next_boundary($sformatf("round %0d", rounds), g);
    sb0 = sbw_done;
    cnt_read(CNT_REDO_ABORTS, a0);
    copy_start();
    seen = 0;
    n = 0;
    while (!seen && n < 200000) begin
      @(posedge clk);
      n++;
      while (sb0 < sbw_done && !seen) begin
        k = sb0;
        sb0++;
        if (cr_sbw_commits(k, g - 1)) begin
          seen = 1;
          places = cr_sbw_places(k);
          if (places < mr_p) begin
            errs0 = u_mram.n_err_resp;
            u_mram.add_err_range(1, MSRC_COMMIT, 36'd0, 36'(MR_SB_END), 0, 3, 0);
            armed = 1;
            $display("[%0d] redo_sb_err_exhausted: superblock %0d leaves %0d places (P %0d), three errors armed",
                     cycle, sbw_seq[k%MCK_SBLOG], places, mr_p);
          end
        end
      end
      if (n % 1024 == 0) begin
        cnt_read(CNT_REDO_ABORTS, c0);
        if (c0 != a0) break;
      end
    end
    if (!armed) wait_redo_quiet(200000, $sformatf("round %0d", rounds));
    rounds++;
    if (errors != 0) return;
  end
  check(armed, $sformatf("places never fell below P in %0d rounds", rounds));
  if (!armed) return;

  // The three errors land
  n = 0;
  while (u_mram.n_err_resp < errs0 + 3 && n < 400000) begin
    wait_cycles(16);
    n += 16;
  end
  check(u_mram.n_err_resp == errs0 + 3, $sformatf("%0d of three superblock errors taken",
        u_mram.n_err_resp - errs0));
  wait_redo_quiet(200000, "after the three errors");
  cr_count(EV_REDO_ABORT, RA_SB_ERR, d0);
  check(d0 == 3, $sformatf("%0d REDO_ABORT entries with detail 7 for three superblock errors", d0));
  mram_check("after the three errors", 1);

  // Every MRAM write good from here: a later checkpoint commits
  cnt_read(CNT_COMMITS, c1);
  cnt_read(CNT_REDO_ABORTS, a0);
  cr_commit_within(c1, 8, mr_p, "after the errors", taken);
  cr_count(EV_REDO_ABORT, RA_EXHAUST, d2);
  cnt_read(CNT_REDO_ABORTS, n);
  $display("redo_sb_err_exhausted: commit after %0d redo intervals, %0d aborts since the errors (%0d exhaustion entries logged)",
           taken, n - a0, d2);
  mram_check("after the next commit", 1);
  if (errors != 0) return;

  // And the one after it
  cnt_read(CNT_COMMITS, c1);
  cr_commit_within(c1, 8, mr_p, "second after the errors", taken);
  redo_end("redo_sb_err_exhausted");
endtask

// =============================================================================
// restore_short_prefix
// =============================================================================
// Restore to prefix 0 once the base image is valid and the chain holds two
// entries: later checkpoints must keep committing
// Restore checks without the rule on dropped lines, because the committer
// returns the lines of entries beyond the prefix after the restore
task automatic cr_restore_finish(input string what);
  logic [31:0] iq;
  int bad, free_dropped;
  rs_wait_end(what);
  rs_status_check(what);
  rs_log_read();
  reg_read(R_IRQ_STATUS, iq);
  check(rs_chosen >= 0, {what, ": no recovery point chosen"});
  if (rs_chosen < 0) return;
  rs_expect_entry(RS_EV_DONE, rs_pick[rs_chosen], rs_seq[rs_chosen], {what, ": RESTORE_DONE"});
  check(rs_log_count(RS_EV_FAILED) == 0, {what, ": RESTORE_FAILED"});
  check(iq[RS_IRQ_DONE] && !iq[RS_IRQ_FAILED], $sformatf("%s: IRQ_STATUS %h", what, iq));
  bad = 0;
  for (int j = 0; j < mr_p; j++) if (u_dram.peek_line({prot_line(j), 6'd0}) !== rs_want[j]) bad++;
  check(bad == 0, $sformatf("%s: %0d protected lines differ from the recovery point", what, bad));
  reg_expect(R_CTRL, 1, 32'h1, {what, ": CTRL.ENABLE"});
  reg_expect(R_STATUS, 32'h0000_0101, 32'h007F_0FFF, {what, ": STATUS"});
  rs_quiet({what, ": after the restore"});
  sbw_rs_first = -1;
  mck_check_older = 1;
  mram_check({what, ": after the restore"}, 1);
  free_dropped = 0;
  free_collect(sb_cur);
  for (int q = 1; q < mr_pool_lines; q++) if (free_mark[q] && rs_drop[q] && !rs_keep[q]) free_dropped++;
  $display("[%0d] %s: %0d superblock writes, %0d lines of dropped entries free in the newest superblock", cycle,
           what, sbw_n - rs_sbw0, free_dropped);
  rs_adopt();
endtask

task automatic t_restore_short_prefix();
  int c0, g, len, rounds, taken, worst, a0, a1;
  logic [31:0] st;
  rs_pool = 3 * 256 + 1;
  mck_consol = 32'h0202;
  cr_start(4, 2, rs_pool, 1000000);
  rounds = 0;
  st = 0;
  // An exhaustion abort on the way applies entry 0, which makes the base valid
  while (!(st[3] && st[2:0] >= 2) && rounds < 40) begin
    cnt_read(CNT_COMMITS, c0);
    cr_commit_within(c0, 4, mr_p, $sformatf("build-up %0d", rounds), taken);
    wait_redo_quiet(400000, "build-up");
    reg_read(R_REDO_STATUS, st);
    rounds++;
    if (errors != 0) return;
  end
  check(st[3] && st[2:0] >= 2, $sformatf("REDO_STATUS %h after %0d commits: no base with a chain of two", st,
        rounds));
  if (errors != 0) return;
  len = int'(st[2:0]);
  $display("[%0d] restore_short_prefix: base valid with a chain of %0d after %0d commits", cycle, len, rounds);

  // Prefix 0
  l2_idle();
  rs_prepare(len, 1, "prefix 0");
  check(rs_chosen >= 0 && rs_pick[rs_chosen] == 0, "position equal to the chain does not take prefix 0");
  rs_command(len, "prefix 0");
  cr_restore_finish("prefix 0");
  if (errors != 0) return;

  // Twelve checkpoints, every line written in each: no run of aborts longer
  // than two redo intervals, and the last one commits
  worst = 0;
  cnt_read(CNT_REDO_ABORTS, a0);
  for (int k = 0; k < 12; k++) begin
    cnt_read(CNT_COMMITS, c0);
    cr_commit_within(c0, 3, mr_p, $sformatf("after the restore, checkpoint %0d", k + 1), taken);
    if (taken > worst) worst = taken;
    if (errors != 0) break;
  end
  cnt_read(CNT_REDO_ABORTS, a1);
  $display("restore_short_prefix: %0d aborts in the checkpoints after the restore, longest wait %0d redo intervals",
           a1 - a0, worst);
  mram_check("after the restore and twelve commits", 1);
  if (errors == 0) redo_end("restore_short_prefix");
endtask

// =============================================================================
// redo_commit_in_stop
// =============================================================================
localparam int CS_HOLD = 600;

// A commit whose superblock is in flight with its B held, for CS_HOLD cycles
task automatic cs_held_commit(input string what, output int n0, output int g);
  int n;
  for (int i = 0; i < 64; i++) write_rand_line(i % 16, {prot_line(urand(mr_p)), 6'd0});
  next_boundary({what, ": boundary"}, g);
  n0 = sbw_n;
  u_mram.hold_write_range(MSRC_COMMIT, 36'd0, 36'(MR_SB_END), CS_HOLD);
  checkpoint();
  n = 0;
  while (sbw_n == n0 && n < 400000) begin
    @(posedge clk);
    n++;
  end
  check(sbw_n > n0, {what, ": no superblock write"});
  n = 0;
  while (!mq_wdone_sb(n0) && n < 1000) begin
    @(posedge clk);
    n++;
  end
  check(sbw_done == n0, {what, ": superblock B came before the hold"});
endtask

function automatic bit mq_wdone_sb(input int k);
  for (int i = 0; i < MQ; i++) if (mq_open[i] && mq_sbw[i] == k) return mq_wdone[i];
  return 0;
endfunction

// REDO_COMMIT with the committed generation and the sequence number, its interrupt and count
task automatic cs_commit_checks(input string what, input int g, input longint seq, input int c0);
  bit found;
  int det;
  logic [35:0] a;
  cr_find(EV_REDO_COMMIT, -1, found, det, a);
  check(found, {what, ": no REDO_COMMIT for the superblock"});
  if (found)
    check(det == g - 1 && a == 36'(seq), $sformatf("%s: REDO_COMMIT detail %0d address %0d, expected %0d and %0d",
          what, det, a, g - 1, seq));
  cr_count(EV_REDO_COMMIT, g - 1, det);
  check(det <= 1, $sformatf("%s: %0d REDO_COMMIT entries for generation %0d", what, det, g - 1));
  irq_expect(IRQ_REDO_COMMIT, 1, what);
  expect_counter(CNT_COMMITS, c0 + 1, {what, ": commit counter"});
endtask

task automatic t_redo_commit_in_stop();
  int n0, g, c0, n;
  longint seq;
  logic [31:0] d, iq;
  logic [35:0] rec;

  // Stop first: the superblock in flight completes after CTRL.ENABLE = 0.
  // Each part starts the engine itself, so both run whatever the first finds.
  cr_start(RS_PAGES, RS_RATIO, 0, 32'h7FFF_FFFF);
  next_boundary("stop: capture", g);
  wait_commits(1, 300000, "stop: capture commit");
  cnt_read(CNT_COMMITS, c0);
  cs_held_commit("stop", n0, g);
  irq_clear_all();
  reg_write(R_ERRLOG_CLEAR, 0);
  reg_write(R_CTRL, 32'd0);
  u_ref.stopped();
  wait_redo_quiet(4 * CS_HOLD + 20000, "stop");
  check(sbw_done > n0 && sbw_resp[n0%MCK_SBLOG] == 0, "stop: held superblock did not complete OKAY");
  seq = sbw_seq[n0%MCK_SBLOG];
  reg_expect(R_SB_SEQ_LO, 32'(seq), 32'hFFFF_FFFF, "stop: SB_SEQ names the completed superblock");
  cs_commit_checks("stop", g, seq, c0);
  reg_read(R_IRQ_STATUS, iq);
  check(irq === 1'b1, "stop: o_irq low with REDO_COMMIT enabled");
  expect_no_event(EV_REDO_ABORT, "stop");
  mram_check("stop: after the held superblock", 1);
  check(newest_gen() == g - 1, $sformatf("stop: newest entry %0d, expected %0d", newest_gen(), g - 1));
  wait_redo_quiet(20000, "stop: before the next start");

  // Escalated rollback: the superblock completes under the rollback quiesce
  cr_start(RS_PAGES, RS_RATIO, 0, 32'h7FFF_FFFF);
  redo_traffic(96, 6);
  rs_boundary("escalation: capture", g);
  wait_commits(1, 400000, "escalation: capture commit");
  cnt_read(CNT_COMMITS, c0);
  cs_held_commit("escalation", n0, g);
  write_rand_line(0, {prot_line(urand(mr_p)), 6'd0});
  l2_idle();
  reg_read(R_STATUS, d);
  check(d[22:16] != 0, "escalation: the rollback target starts a generation");
  rec = u_mon.h_pos[(u_mon.h_n-1)%8192];
  check(u_mon.h_gin[(u_mon.h_n-1)%8192] == u_ref.cur_gin, "escalation: newest record outside the interval");
  u_dram.flip_bits(rec, 128 + urand(512), 1);

  // The restore's expectation is taken once the superblock has landed
  rs_running = 1;
  reg_read(R_GIN, d);
  rs_gin0 = int'(d);
  reg_read(R_GEN, d);
  rs_gen0 = int'(d[15:0]);
  rs_gen_before = rs_gen0;
  rs_pos = 0;
  mck_watch_hold = 1;
  for (int i = 0; i < DATA_LINES; i++) rs_before[i] = u_dram.peek_line(DATA_BASE + 36'(i * 64));
  rs_recov0 = u_mon.recov_writes;
  rs_seen_status = 0;
  irq_clear_all();
  reg_write(R_ERRLOG_CLEAR, 0);
  u_ref.rb_depth = 1;
  u_ref.rb_expect_fail = 1;
  reg_write(R_CMD, 32'h102);
  n = 0;
  while (sbw_done == n0 && n < 4 * CS_HOLD) begin
    @(posedge clk);
    n++;
  end
  check(sbw_done > n0 && sbw_resp[n0%MCK_SBLOG] == 0, "escalation: held superblock did not complete OKAY");
  check(quiesce_req === 1'b1 && quiesce_mode === 1'b1, "escalation: superblock B outside the rollback quiesce");
  wait_cycles(2);
  seq = sbw_seq[n0%MCK_SBLOG];
  rs_call(RS_DO_EVAL, 0, 0, "escalation");
  check(rs_chosen >= 0 && rs_seq[rs_chosen] == seq, $sformatf(
        "escalation: the model does not choose superblock %0d", seq));
  rs_seq_top = 0;
  for (int s = 0; s < 2; s++) if (rs_valid[s] && rs_seq[s] > rs_seq_top) rs_seq_top = rs_seq[s];
  rs_sbw0 = sbw_n;
  sbw_rs_first = rs_chosen >= 0 ? sbw_n : -1;
  sbw_rs_slot  = 1 - rs_chosen;
  sbw_rs_seq   = rs_seq_top + 1;
  rs_finish("escalation", -1);
  expect_event(EV_RECORD_BAD, -1, "escalation");
  expect_event(EV_ROLLBACK_ESCALATE, -1, "escalation");
  cs_commit_checks("escalation", g, seq, c0);
  rs_resume("escalation");
  redo_end("redo_commit_in_stop");
endtask

// =============================================================================
// redo_stop_forwards
// =============================================================================
// No MRAM burst starts later than SF_GRACE cycles after the access phase of
// the stop, and REDO_STATUS[11:6] never reads 0 with a burst open
localparam int SF_GRACE = 2;

longint sf_stop;
int     sf_late;
bit     sf_armed;
bit     sf_aw_held;
bit     sf_ar_held;

initial begin
  sf_stop = -1;
  sf_armed = 0;
  sf_late = 0;
  sf_aw_held = 0;
  sf_ar_held = 0;
end

always @(posedge clk) begin
  if (!rst_n) begin
    sf_aw_held = 0;
    sf_ar_held = 0;
  end else if (REDO_EN != 0) begin
    if (sf_armed && psel && penable && pready && pwrite && paddr == R_CTRL && !pwdata[0]) begin
      sf_stop  = cycle;
      sf_armed = 0;
    end
    if (sf_stop >= 0 && cycle > sf_stop + SF_GRACE) begin
      if (m_awvalid && !sf_aw_held) begin
        sf_late++;
        if (sf_late <= 4)
          $display("[%0d] MRAM AW id %h to %h %0d cycles after the stop", cycle, m_awid, m_awaddr, cycle - sf_stop);
      end
      if (m_arvalid && !sf_ar_held) begin
        sf_late++;
        if (sf_late <= 4)
          $display("[%0d] MRAM AR id %h to %h %0d cycles after the stop", cycle, m_arid, m_araddr, cycle - sf_stop);
      end
    end
    sf_aw_held = m_awvalid && !m_awready_dut;
    sf_ar_held = m_arvalid && !m_arready;
  end
end

task automatic t_redo_stop_forwards();
  int g, delay, late0, open_reads, fw0, fwd;
  logic [31:0] st;
  for (int round = 0; round < 6; round++) begin
    redo_start_or_stop(16, 2, 0, 0);
    next_boundary($sformatf("round %0d: boundary", round), g);
    late0 = sf_late;
    cnt_read(CNT_FORWARDED, fw0);
    delay = 200 + urand(201);
    open_reads = 0;
    sf_armed = 1;
    fork
      for (int i = 0; i < 64; i++) write_rand_line(i % 16, {prot_line((round * 64 + i * 3) % mr_p), 6'd0});
      begin
        wait_cycles(delay);
        reg_write(R_CTRL, 32'd0);
        u_ref.stopped();

        // Busy bits against open bursts, read after read
        for (int t = 0; t < 400; t++) begin
          int open_before;
          open_before = mp_wr_open + mp_rd_open;
          reg_read(R_REDO_STATUS, st);
          if (st[11:6] == 0 && open_before > 0 && mp_wr_open + mp_rd_open > 0) begin
            open_reads++;
            if (open_reads == 1)
              $display("[%0d] round %0d: REDO_STATUS %h with %0d MRAM bursts open", cycle, round, st,
                       mp_wr_open + mp_rd_open);
          end
          if (st[11:6] == 0 && mp_wr_open + mp_rd_open == 0 && t > 50) break;
        end
      end
    join
    l2_idle();
    wait_redo_quiet(100000, $sformatf("round %0d: stop", round));
    cnt_read(CNT_FORWARDED, fwd);
    $display("redo_stop_forwards round %0d: stop %0d cycles into the stream, %0d forwards counted, %0d MRAM bursts started later than %0d cycles after it",
             round, delay, fwd - fw0, sf_late - late0, SF_GRACE);
    check(fwd > fw0, $sformatf("round %0d: no forward before the stop", round));
    check(sf_late == late0, $sformatf("round %0d: %0d MRAM bursts started after the stop", round, sf_late - late0));
    check(open_reads == 0, $sformatf("round %0d: REDO_STATUS[11:6] read 0 %0d times with an MRAM burst open",
          round, open_reads));
    mram_check($sformatf("round %0d: after the stop", round), 0);
    compare_dram($sformatf("round %0d: after the stop", round));
    sf_stop = -1;
  end
  redo_start_or_stop(16, 2, 0, 0);
  for (int i = 0; i < 32; i++) write_rand_line(i % 16, {prot_line(i * 7), 6'd0});
  next_boundary("after the last stop", g);
  wait_commits(1, 300000, "commit after the last stop");
  redo_end("redo_stop_forwards");
endtask

// =============================================================================
// redo_fast_path_wb
// =============================================================================
// Back-to-back full-line writes to logged lines, AW to AW at the DRAM port,
// while the copier runs and while the walker writes the trie back
longint fw_l2_first;
longint fw_l2_last;
int     fw_l2_n;
int     fw_walker;
bit     fw_on;

initial begin
  fw_on = 0;
  fw_l2_n = 0;
  fw_walker = 0;
end

always @(posedge clk) begin
  if (rst_n && fw_on && d_awvalid && d_awready) begin
    if (d_awid[7:6] == 2'd0) begin
      if (fw_l2_n == 0) fw_l2_first = cycle;
      fw_l2_last = cycle;
      fw_l2_n++;
    end else if (d_awid[7:6] == 2'd2) begin
      fw_walker++;
    end
  end
end

task automatic fw_stream(input int lines, output real rate, output int walker);
  int seq;
  fw_l2_n = 0;
  fw_walker = 0;
  fw_on = 1;
  for (int i = 0; i < lines; i++) u_l2.write_line(i % 16, DATA_BASE + 36'(i * 64), rand_line(), seq);
  l2_idle();
  fw_on = 0;
  rate = fw_l2_n > 1 ? real'(fw_l2_last - fw_l2_first) / (fw_l2_n - 1) : 0.0;
  walker = fw_walker;
  check(fw_l2_n == lines, $sformatf("%0d DRAM writes for %0d lines", fw_l2_n, lines));
endtask

task automatic t_redo_fast_path_wb();
  int g, c0, walker, streams, busy_streams, rec0;
  real rate, worst, idle_rate;
  logic [31:0] st;
  redo_start_or_stop(64, 2, 0, 0);
  u_dram.set_timing(20, 20, 0, 0);
  u_mram.set_timing(20, 20, 0, 0);

  // Redo path idle
  for (int i = 0; i < 256; i++) write_rand_line(i % 16, DATA_BASE + 36'(i * 64));
  l2_idle();
  fw_stream(256, idle_rate, walker);
  $display("redo_fast_path_wb: %0.2f cycles per line with the redo path idle (%0d walker writes)", idle_rate,
           walker);

  // Copier on the capture, then the trie written back after it
  next_boundary("capture", g);
  cnt_read(CNT_COMMITS, c0);
  checkpoint();
  wait_mram_aw(MSRC_COPY, 30'd0, '1, 200000, "copier start");
  for (int i = 0; i < 256; i++) write_rand_line(i % 16, DATA_BASE + 36'(i * 64));
  l2_idle();
  rec0 = u_mon.records;
  worst = 0.0;
  streams = 0;
  busy_streams = 0;
  cnt_read(CNT_COMMITS, g);
  while (g == c0 && streams < 60) begin
    rt_redo_status(st);
    fw_stream(256, rate, walker);
    $display("redo_fast_path_wb stream %0d: %0.2f cycles per line, %0d walker writes, REDO_STATUS %h", streams,
             rate, walker, st);
    if (walker > 0) begin
      busy_streams++;
      if (rate > worst) worst = rate;
    end
    streams++;
    cnt_read(CNT_COMMITS, g);
  end
  check(u_mon.records == rec0, $sformatf("%0d records for logged lines", u_mon.records - rec0));
  check(busy_streams > 0, "no stream met a walker write");
  $display("FIGURE redo_fast_path_wb throughput %0.2f cycles per line with walker writes (%0d of %0d streams) target <= 4 : %s",
           worst, busy_streams, streams, worst <= 4.0 ? "PASS" : "FAIL");
  check(worst <= 4.0, $sformatf("redo_fast_path_wb: %0.2f cycles per line with walker writes, target 4", worst));
  u_dram.set_timing(10, 10, 0, 0);
  u_mram.set_timing(10, 10, 0, 0);
  wait_commits(c0 + 1, 400000, "commit of the capture");
  compare_dram("redo_fast_path_wb");
  redo_end("redo_fast_path_wb");
endtask

// -----------------------------------------------------------------------------
// Registration
// -----------------------------------------------------------------------------
initial begin
  test_names.push_back("redo_wb_reorder");
  test_names.push_back("redo_stop_copying");
  test_names.push_back("restore_failed_enabled");
  test_names.push_back("redo_sb_err_exhausted");
  test_names.push_back("restore_short_prefix");
  test_names.push_back("redo_commit_in_stop");
  test_names.push_back("redo_stop_forwards");
  test_names.push_back("redo_fast_path_wb");
end

initial begin : run_redo_wb_reorder
  wait (tests_go);
  if (test_name == "redo_wb_reorder") begin
    t_redo_wb_reorder();
    finish_test();
  end
end

initial begin : run_redo_stop_copying
  wait (tests_go);
  if (test_name == "redo_stop_copying") begin
    t_redo_stop_copying();
    finish_test();
  end
end

initial begin : run_restore_failed_enabled
  wait (tests_go);
  if (test_name == "restore_failed_enabled") begin
    t_restore_failed_enabled();
    finish_test();
  end
end

initial begin : run_redo_sb_err_exhausted
  wait (tests_go);
  if (test_name == "redo_sb_err_exhausted") begin
    t_redo_sb_err_exhausted();
    finish_test();
  end
end

initial begin : run_restore_short_prefix
  wait (tests_go);
  if (test_name == "restore_short_prefix") begin
    t_restore_short_prefix();
    finish_test();
  end
end

initial begin : run_redo_commit_in_stop
  wait (tests_go);
  if (test_name == "redo_commit_in_stop") begin
    t_redo_commit_in_stop();
    finish_test();
  end
end

initial begin : run_redo_stop_forwards
  wait (tests_go);
  if (test_name == "redo_stop_forwards") begin
    t_redo_stop_forwards();
    finish_test();
  end
end

initial begin : run_redo_fast_path_wb
  wait (tests_go);
  if (test_name == "redo_fast_path_wb") begin
    t_redo_fast_path_wb();
    finish_test();
  end
end
