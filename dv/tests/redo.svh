// =============================================================================
// redo.svh : redo checkpoints, commit and recovery-point tests
// =============================================================================

// -----------------------------------------------------------------------------
// Shared steps
// -----------------------------------------------------------------------------
// Stop the test once the start has failed, because every later step needs it
task automatic redo_start_or_stop(input int pages, input int ratio, input int pool,
                                  input int ring_places);
  redo_start(pages, ratio, pool, ring_places);
  if (errors != 0) finish_test();
endtask

// Random legal writes and hints to protected lines
task automatic redo_traffic(input int writes, input int hints);
  for (int i = 0; i < writes; i++) begin
    if (urand(4) == 0) write_rand_legal(i % 16, {prot_line(urand(mr_p)), 6'd0});
    else write_rand_line(i % 16, {prot_line(urand(mr_p)), 6'd0});
  end
  for (int i = 0; i < hints; i++) u_hint.push({prot_line(urand(mr_p)), 6'd0});
endtask

task automatic wait_counter(input int n, input int value, input int limit, input string what);
  int v, t;
  t = 0;
  cnt_read(n, v);
  if (v < value) begin
    copy_start();
    cnt_read(n, v);
  end
  while (v < value && t < limit) begin
    wait_cycles(64);
    t += 64;
    cnt_read(n, v);
  end
  check(v >= value, $sformatf("%s: counter %0d at %0d, expected %0d", what, n, v, value));
endtask

task automatic expect_counter(input int n, input int value, input string what);
  reg_expect(R_CNT0 + 12'(4 * n), 32'(value), 32'hFFFF_FFFF, what);
endtask

// Last generation of the newest chain entry of the current slot
function automatic int newest_gen();
  if (sb_cur < 0 || sb_len[sb_cur] == 0) return -1;
  return ent_last(sb_ent[sb_cur][sb_len[sb_cur]-1]);
endfunction

function automatic bit slot_offers(input int s, input int g);
  if (!sb_ok[s]) return 0;
  for (int e = 0; e < sb_len[s]; e++) if (ent_last(sb_ent[s][e]) == g) return 1;
  return 0;
endfunction

// -----------------------------------------------------------------------------
// Replay against the superblocks: no valid slot may offer a crossed trie
// -----------------------------------------------------------------------------
int     drop_gen;
int     drop_checks;
longint drop_first_recov;

initial begin
  drop_gen = -1;
  drop_checks = 0;
  drop_first_recov = -1;
end

always @(posedge clk) begin
  if (rst_n && drop_gen >= 0 && d_awvalid && d_awready && d_awid[7:6] == 2'd3) begin
    sb_decode(0);
    sb_decode(1);
    drop_checks++;
    drop_first_recov = cycle;
    for (int s = 0; s < 2; s++)
    if (slot_offers(s, drop_gen))
      mck_fail($sformatf("replay write while slot %0d still offers generation %0d", s, drop_gen));
    drop_gen = -1;
  end
end

// -----------------------------------------------------------------------------
// redo_intervals
// -----------------------------------------------------------------------------
task automatic t_redo_intervals();
  int g, fwd, cop, commits, aborts;
  int early[64];
  redo_start_or_stop(16, 4, 0, 0);
  set_dram_random(1);
  set_l2_random(1);
  u_mram.set_timing(4, 40, 20, 1);
  for (int round = 0; round < 5; round++) begin

    // Lines written early in the generation are forwarded if the last trie holds them
    for (int i = 0; i < 64; i++) early[i] = urand(mr_p);
    for (int i = 0; i < 64; i++) write_rand_line(i % 16, {prot_line(early[i]), 6'd0});
    redo_traffic(96, 8);

    // Let the previous checkpoint commit before the next boundary is pushed,
    // because back-to-back checkpoints reach stamp 127 within a full-trie commit
    if (round > 0) wait_commits(round, 300000, $sformatf("redo intervals round %0d", round));
    next_boundary($sformatf("round %0d", round), g);
    for (int i = 0; i < 32; i++) write_rand_line(i % 16, {prot_line(early[i]), 6'd0});
    redo_traffic(32, 4);
    l2_idle();
  end
  wait_commits(5, 300000, "redo intervals last round");
  next_boundary("last round", g);
  wait_commits(5, 300000, "redo intervals");
  cnt_read(CNT_FORWARDED, fwd);
  cnt_read(CNT_COPIED, cop);
  cnt_read(CNT_COMMITS, commits);
  cnt_read(CNT_REDO_ABORTS, aborts);
  $display("redo_intervals: %0d forwards, %0d copies, %0d commits, %0d aborts", fwd, cop, commits,
           aborts);
  check(fwd > 0, "no line forwarded");
  check(cop > 0, "no line copied");
  check(aborts == 0, $sformatf("%0d redo aborts", aborts));
  check(sbw_ok >= 2 + commits, $sformatf("%0d superblocks for %0d commits", sbw_ok, commits));
  expect_event(EV_REDO_COMMIT, -1, "redo intervals");
  irq_expect(IRQ_REDO_COMMIT, 1, "redo intervals");
  expect_no_event(EV_REDO_ABORT, "redo intervals");
  set_dram_random(0);
  set_l2_random(0);
  u_mram.set_timing(10, 10, 0, 0);
  l2_idle();
  wait_cycles(2000);
  expect_redo_regs("redo intervals");
  redo_end("redo intervals");
endtask

// -----------------------------------------------------------------------------
// redo_first_write_seq, redo_first_write_page
// -----------------------------------------------------------------------------
task automatic redo_first_write_run(input string name, input bit new_page);
  int seq, seq0, g, fwd0, fwd1, rec0;
  real rate, whole;
  logic [35:0] a;
  redo_start_or_stop(64, 4, 0, 0);
  next_boundary(name, g);
  wait_trie_idle(400);
  u_dram.set_timing(40, 40, 0, 0);
  u_mram.set_timing(40, 40, 0, 0);
  cnt_read(CNT_FORWARDED, fwd0);
  rec0 = u_mon.records;

  // New pages cycle over 64 pages, so no two writes in a row share a leaf
  for (int i = 0; i < 512; i++) begin
    a = new_page ? DATA_BASE + 36'((i % 64) * 4096 + (i / 64) * 64) : DATA_BASE + 36'(i * 64);
    u_l2.write_line(i % 16, a, rand_line(), seq);
    if (i == 0) seq0 = seq;
  end
  l2_idle();
  whole = real'(u_l2.t_done[seq%65536] - u_l2.t_acc[seq0%65536]) / 512;
  rate  = real'(u_l2.t_done[seq%65536] - u_l2.t_done[seq0%65536]) / 511;
  $display(
      "FIGURE %s %0.2f cycles per line in the forwarding window (B spacing over 512 lines, %0.2f from first AW) target <= 12 : %s",
      name, rate, whole, rate <= 12.0 && whole <= 12.0 ? "PASS" : "FAIL");
  check(rate <= 12.0, $sformatf("%s: %0.2f cycles per line, target 12", name, rate));
  check(whole <= 12.0, $sformatf("%s: %0.2f cycles per line from the first AW, target 12", name, whole));
  cnt_read(CNT_FORWARDED, fwd1);
  check(fwd1 - fwd0 == 512, $sformatf("%s: %0d forwards for 512 first writes", name, fwd1 - fwd0));
  check(u_mon.records - rec0 == 512, $sformatf("%s: %0d records", name, u_mon.records - rec0));
  compare_dram(name);
  u_dram.set_timing(10, 10, 0, 0);
  u_mram.set_timing(10, 10, 0, 0);
  next_boundary(name, g);
  wait_commits(1, 200000, name);
  redo_end(name);
endtask

task automatic t_redo_first_write_seq();
  redo_first_write_run("redo_first_write_seq", 0);
endtask

task automatic t_redo_first_write_page();
  redo_first_write_run("redo_first_write_page", 1);
endtask

// -----------------------------------------------------------------------------
// redo_copier_rate
// -----------------------------------------------------------------------------
task automatic t_redo_copier_rate();
  int g, copied, lines;
  real rate;
  redo_start_or_stop(64, 2, 0, 0);
  next_boundary("copier rate", g);
  wait_trie_idle(400);
  u_dram.set_timing(40, 40, 0, 0);
  u_mram.set_timing(40, 40, 0, 0);
  mp_first_aw[MSRC_COPY] = -1;
  mp_pool_aw[MSRC_COPY] = 0;
  checkpoint();
  wait_commits(1, 400000, "copier rate");
  lines = mp_pool_aw[MSRC_COPY];
  cnt_read(CNT_COPIED, copied);
  rate = lines > 0 ? real'(mp_last_b[MSRC_COPY] - mp_first_aw[MSRC_COPY]) / lines : 1.0e9;
  $display("FIGURE redo_copier_rate %0.2f cycles per line (%0.4f lines per cycle, %0d lines) target <= 8 : %s",
           rate, lines > 0 ? 1.0 / rate : 0.0, lines, rate <= 8.0 ? "PASS" : "FAIL");
  check(lines == mr_p, $sformatf("copier wrote %0d pool lines for a full capture of %0d", lines, mr_p));
  check(copied == mr_p, $sformatf("copy counter %0d for %0d lines", copied, mr_p));
  check(rate <= 8.0, $sformatf("copier at %0.2f cycles per line, target 8", rate));
  u_dram.set_timing(10, 10, 0, 0);
  u_mram.set_timing(10, 10, 0, 0);
  redo_end("redo_copier_rate");
endtask

// -----------------------------------------------------------------------------
// redo_copier_page_race
// -----------------------------------------------------------------------------
task automatic t_redo_copier_page_race();
  int g, fwd, cop, page, n, raced;
  redo_start_or_stop(16, 2, 0, 0);
  next_boundary("page race", g);
  wait_trie_idle(400);
  u_mram.set_timing(20, 40, 0, 0);
  checkpoint();

  // Follow the copier through the pages and write just ahead of it
  n = 0;
  raced = 0;
  cnt_read(CNT_COPIED, cop);
  while (cop + raced < mr_p && n < 400) begin
    page = (mp_pool_aw[MSRC_COPY] + mp_pool_aw[MSRC_FWD]) / 64;
    if (page < 16) begin
      for (int i = 0; i < 4; i++) begin
        write_rand_line(i, DATA_BASE + 36'(page * 4096 + urand(64) * 64));
        write_rand_line(4 + i, DATA_BASE + 36'(((page + 1) % 16) * 4096 + urand(64) * 64));
      end
    end
    wait_cycles(40);
    cnt_read(CNT_COPIED, cop);
    cnt_read(CNT_FORWARDED, raced);
    n++;
  end
  l2_idle();
  wait_commits(1, 200000, "page race");
  cnt_read(CNT_FORWARDED, fwd);
  cnt_read(CNT_COPIED, cop);
  $display("redo_copier_page_race: %0d forwards, %0d copies", fwd, cop);
  check(fwd > 0, "no write reached a line before the copier");
  check(fwd + cop == mr_p, $sformatf("%0d forwards and %0d copies for %0d lines", fwd, cop, mr_p));
  u_mram.set_timing(10, 10, 0, 0);
  next_boundary("page race, second", g);
  wait_commits(2, 200000, "page race, second");
  redo_end("redo_copier_page_race");
endtask

// -----------------------------------------------------------------------------
// redo_mram_err_commit
// -----------------------------------------------------------------------------
task automatic t_redo_mram_err_commit();
  int g;
  logic [31:0] seq0;
  redo_start_or_stop(16, 2, 0, 0);
  next_boundary("first", g);
  wait_commits(1, 200000, "first commit");
  for (int i = 0; i < 64; i++) write_rand_line(i % 16, {prot_line(i * 7), 6'd0});
  reg_read(R_SB_SEQ_LO, seq0);
  u_mram.add_err_range(1, MSRC_COMMIT, 36'(mr_arena_base), 36'(arena_addr(8)), 2, 1, 0);
  irq_clear_all();
  next_boundary("erroring commit", g);
  wait_counter(CNT_REDO_ABORTS, 1, 200000, "abort");
  wait_cycles(200);
  expect_event(EV_REDO_ABORT, RA_MRAM, "MRAM write error");
  irq_expect(IRQ_REDO_ABORT, 1, "MRAM write error");
  expect_counter(CNT_COMMITS, 1, "no commit for the aborted checkpoint");
  reg_expect(R_SB_SEQ_LO, seq0, 32'hFFFF_FFFF, "SB_SEQ after the abort");
  mram_check("after the abort", 1);
  check(newest_gen() < g - 1, $sformatf("aborted generation %0d is in the chain", g - 1));

  // The boundary is forced at the next advance, and the fold brings the lines back
  l2_idle();
  checkpoint();
  reg_read(R_GEN, seq0);
  check(int'(seq0[15:0]) == g + 1, $sformatf("GEN %0d after the advance that follows the abort, expected %0d",
        seq0[15:0], g + 1));
  checkpoint();
  wait_commits(2, 200000, "commit after the abort");
  redo_end("redo_mram_err_commit");
endtask

// -----------------------------------------------------------------------------
// redo_reset_before_sb
// -----------------------------------------------------------------------------
task automatic t_redo_reset_before_sb();
  int g, n, arena0;
  longint seq_before;
  redo_start_or_stop(16, 2, 0, 0);
  next_boundary("first", g);
  wait_commits(1, 200000, "first commit");
  mram_check("before the reset", 1);
  seq_before = sb_seq[sb_cur];
  for (int i = 0; i < 64; i++) write_rand_line(i % 16, {prot_line(i * 5), 6'd0});
  arena0 = mp_aw[MSRC_COMMIT];
  mram_block_sb = 1;
  next_boundary("second", g);
  copy_start();
  n = 0;
  while (!(m_awvalid && m_sb_blocked) && n < 200000) begin
    @(posedge clk);
    n++;
  end
  check(m_awvalid && m_sb_blocked, "no superblock write came");
  check(mp_aw[MSRC_COMMIT] > arena0, "no arena write before the superblock");
  power_loss(10);
  mram_block_sb = 0;
  mram_check("after the power loss", 1);
  check(sb_seq[sb_cur] == seq_before, $sformatf("current superblock %0d after the reset, expected %0d",
        sb_seq[sb_cur], seq_before));

  // A start on the MRAM left behind
  redo_start_or_stop(16, 2, 0, 0);
  check(sb_seq[0] > seq_before && sb_seq[1] > seq_before, "restart kept an old sequence");
  next_boundary("after restart", g);
  wait_commits(1, 200000, "commit after restart");
  redo_end("redo_reset_before_sb");
endtask

// -----------------------------------------------------------------------------
// redo_sb_err
// -----------------------------------------------------------------------------
task automatic t_redo_sb_err();
  int g, n0, n, bad_slot, last_ok;
  logic [31:0] seq0, seq1;
  redo_start_or_stop(16, 2, 0, 0);
  next_boundary("first", g);
  wait_commits(1, 200000, "first commit");

  // One error, with the data landed: the retry goes to the same slot at once
  for (int i = 0; i < 48; i++) write_rand_line(i % 16, {prot_line(i * 11), 6'd0});
  n0 = sbw_n;
  irq_clear_all();
  u_mram.add_err_range(1, MSRC_COMMIT, 36'd0, 36'(MR_SB_END), 0, 1, 1);
  next_boundary("one error", g);
  wait_commits(2, 200000, "commit through one error");
  check(sbw_n - n0 >= 2 && sbw_resp[n0%MCK_SBLOG] == 2, $sformatf(
        "%0d superblock writes, first response %0d", sbw_n - n0, sbw_resp[n0%MCK_SBLOG]));
  expect_event(EV_REDO_ABORT, RA_SB_ERR, "superblock error");
  irq_expect(IRQ_REDO_ABORT, 1, "superblock error");
  check(sbw_resp[(n0+1)%MCK_SBLOG] == 0, "the retry did not complete");

  // Consolidation steps may follow the retried commit (10.13), so SB_SEQ names the last good one
  rs_quiet("after the retry");
  last_ok = -1;
  for (int k = n0; k < sbw_n; k++) if (sbw_resp[k%MCK_SBLOG] == 0) last_ok = k;
  reg_expect(R_SB_SEQ_LO, 32'(sbw_seq[last_ok%MCK_SBLOG]), 32'hFFFF_FFFF, "SB_SEQ after the retry");
  mram_check("after one superblock error", 1);
  check(newest_gen() == g - 1, $sformatf("newest entry %0d, expected %0d", newest_gen(), g - 1));

  // Three errors, none landed: nothing more until the next commit, which uses that slot
  for (int i = 0; i < 48; i++) write_rand_line(i % 16, {prot_line(i * 13), 6'd0});
  reg_read(R_SB_SEQ_LO, seq0);
  n0 = sbw_n;
  u_mram.add_err_range(1, MSRC_COMMIT, 36'd0, 36'(MR_SB_END), 0, 3, 0);
  next_boundary("three errors", g);
  copy_start();
  n = 0;
  while (sbw_done < n0 + 3 && n < 200000) begin
    @(posedge clk);
    n++;
  end
  check(sbw_n - n0 == 3, $sformatf("%0d superblock writes for three errors", sbw_n - n0));
  bad_slot = sbw_slot[n0%MCK_SBLOG];
  for (int k = 1; k < 3; k++)
    check(sbw_slot[(n0+k)%MCK_SBLOG] == bad_slot, "retries changed slot");
  wait_cycles(5000);
  check(sbw_n - n0 == 3, $sformatf("%0d superblock writes after three errors", sbw_n - n0));
  reg_expect(R_SB_SEQ_LO, seq0, 32'hFFFF_FFFF, "SB_SEQ after three errors");
  mram_check("after three superblock errors", 1);
  for (int i = 0; i < 16; i++) write_rand_line(i, {prot_line(i * 3), 6'd0});
  next_boundary("after three errors", g);
  copy_start();
  n = 0;
  while (sbw_done < n0 + 4 && n < 200000) begin
    @(posedge clk);
    n++;
  end
  check(sbw_n - n0 >= 4 && sbw_slot[(n0+3)%MCK_SBLOG] == bad_slot, $sformatf(
        "next commit wrote slot %0d, expected %0d", sbw_slot[(n0+3)%MCK_SBLOG], bad_slot));
  reg_read(R_SB_SEQ_LO, seq1);
  check(seq1 > seq0, "SB_SEQ did not move after the next commit");
  redo_end("redo_sb_err");
endtask

// -----------------------------------------------------------------------------
// redo_exhaustion
// -----------------------------------------------------------------------------
task automatic t_redo_exhaustion();
  int g, aborts, commits0, commits1;
  logic [31:0] st;
  redo_start_or_stop(4, 1, 2 * 256 + 1, 0);
  for (int round = 0; round < 6; round++) begin
    write_all_lines(1);
    next_boundary($sformatf("round %0d", round), g);
    cnt_read(CNT_REDO_ABORTS, aborts);
    if (aborts > 0) break;
  end
  wait_counter(CNT_REDO_ABORTS, 1, 200000, "exhaustion");
  cnt_read(CNT_COMMITS, commits0);
  wait_cycles(5000);
  expect_event(EV_REDO_ABORT, RA_EXHAUST, "exhaustion");
  expect_event(EV_POINT_LOST, 2, "apply forced by exhaustion");
  expect_event(EV_BASE_APPLIED, -1, "apply forced by exhaustion");
  irq_expect(IRQ_POINT_LOST, 1, "exhaustion");
  reg_read(R_REDO_STATUS, st);
  check(st[3], $sformatf("base not valid after the forced apply (REDO_STATUS %h)", st));
  mram_check("after the forced apply", 1);

  // Checkpoints commit again
  write_all_lines(4);
  next_boundary("after exhaustion", g);
  next_boundary("after exhaustion, second", g);
  wait_commits(commits0 + 1, 200000, "commit after exhaustion");
  redo_end("redo_exhaustion");
endtask

// -----------------------------------------------------------------------------
// redo_ring_corrupt
// -----------------------------------------------------------------------------
localparam int RING_BAD_LINE = 30;

task automatic t_redo_ring_corrupt();
  int g, bad;
  bit found;
  logic [31:0] d0, addr;
  redo_start_or_stop(16, 2, 0, 0);
  u_mram.flip_bits(36'(mr_ring_base) + 36'(RING_BAD_LINE * 64 + 8), 3, 1);
  next_boundary("first", g);
  wait_commits(1, 300000, "first commit");
  find_event(EV_RING_LINE_BAD, -1, 64, found, d0, addr);
  check(found, "no RING_LINE_BAD");
  check(!found || addr == 32'(mr_ring_base) + 32'(RING_BAD_LINE * 64), $sformatf(
        "RING_LINE_BAD at %h, corrupt line at %h", addr, 32'(mr_ring_base) + 32'(RING_BAD_LINE * 64)));
  expect_counter(CNT_RING_BAD, 1, "ring lines skipped");
  mram_check("after the skip", 1);
  bad = 0;
  for (int p = RING_BAD_LINE * 15 + 1; p <= RING_BAD_LINE * 15 + 15; p++) if (ref_pool[p]) bad++;
  check(bad == 0, $sformatf("%0d pointers of the corrupt ring line were handed out", bad));
  for (int i = 0; i < 200; i++) write_rand_line(i % 16, {prot_line(urand(mr_p)), 6'd0});
  next_boundary("second", g);
  wait_commits(2, 200000, "second commit");
  redo_end("redo_ring_corrupt");
endtask

// -----------------------------------------------------------------------------
// redo_rollback_cross
// -----------------------------------------------------------------------------
task automatic t_redo_rollback_cross();
  int g, aborts;

  // At a ratio of 4 the copy starts two advances into g, so depth 4 reaches into g - 1
  redo_start_or_stop(16, 4, 0, 0);
  next_boundary("first", g);
  wait_commits(1, 200000, "first commit");

  // Committed: a drop superblock goes to both slots before the replay
  for (int i = 0; i < 64; i++) write_rand_line(i % 16, {prot_line(i * 9), 6'd0});
  next_boundary("committed", g);
  wait_commits(2, 200000, "committed");
  mram_check("before the rollback", 1);
  check(newest_gen() == g - 1, $sformatf("newest entry %0d, expected %0d", newest_gen(), g - 1));
  for (int i = 0; i < 16; i++) write_rand_line(i, {prot_line(i * 9), 6'd0});
  l2_idle();
  drop_gen = g - 1;
  rollback(4, 1);
  check(drop_checks == 1, "no replay write was checked against the superblocks");
  drop_gen = -1;
  compare_dram("committed crossing");
  mram_check("after the committed crossing", 1);
  check(!slot_offers(0, g - 1) && !slot_offers(1, g - 1), "the crossed trie is still offered");
  expect_no_event(EV_REDO_ABORT, "committed crossing");
  adopt_stamp_gen();
  next_boundary("after the committed crossing", g);
  wait_commits(3, 200000, "commit after the committed crossing");

  // Not committed: slow MRAM keeps the checkpoint open, and the crossing aborts it
  for (int i = 0; i < 64; i++) write_rand_line(i % 16, {prot_line(i * 9 + 1), 6'd0});
  u_mram.set_timing(300, 300, 0, 0);
  irq_clear_all();
  next_boundary("open", g);
  write_rand_line(0, {prot_line(1), 6'd0});
  l2_idle();
  drop_gen = g - 1;
  rollback(2, 1);
  drop_gen = -1;
  u_mram.set_timing(10, 10, 0, 0);
  wait_counter(CNT_REDO_ABORTS, 1, 100000, "open crossing");
  expect_event(EV_REDO_ABORT, RA_ROLLBACK, "open crossing");
  irq_expect(IRQ_REDO_ABORT, 1, "open crossing");
  compare_dram("open crossing");
  mram_check("after the open crossing", 1);
  check(!slot_offers(0, g - 1) && !slot_offers(1, g - 1), "the aborted trie is offered");
  adopt_stamp_gen();
  next_boundary("after the open crossing", g);
  wait_commits(4, 200000, "commit after the open crossing");
  redo_end("redo_rollback_cross");
endtask

// -----------------------------------------------------------------------------
// redo_lost_trie
// -----------------------------------------------------------------------------
task automatic lost_trie_step(input string what, input bit previous);
  int prior, n, g0, g;
  logic [31:0] st, d;
  reg_read(R_GEN, d);
  g0 = int'(d[15:0]);
  prior = u_ref.advances;
  irq_clear_all();
  reg_write(R_ERRLOG_CLEAR, 0);
  u_l2.ack_block = 1;
  u_ref.lose_trie();
  u_dram.add_err(0, 2, 36'd0, 1, 1);

  // Writes on every page force fills of evicted leaves
  for (int p = 0; p < 64; p++)
  for (int k = 0; k < 2; k++) write_rand_line(p % 16, DATA_BASE + 36'(p * 4096 + (k * 17 + p) % 64 * 64));
  n = 0;
  while (quiesce_req !== 1'b1 && n < 50000) begin
    @(posedge clk);
    n++;
  end
  check(quiesce_req === 1'b1, {what, ": no forced checkpoint"});
  reg_expect(R_STATUS, 32'h20, 32'h20, {what, ": TRACKING_LOST"});
  u_l2.ack_block = 0;
  wait_advance(prior, what);
  l2_idle();
  expect_event(EV_TRIE_LOST, -1, what);
  irq_expect(IRQ_TRACKING_LOST, 1, what);
  if (previous) expect_event(EV_REDO_ABORT, RA_LOST, what);
  reg_expect(R_STATUS, 0, 32'h20, {what, ": TRACKING_LOST after the boundary"});
  reg_read(R_GEN, d);
  check(int'(d[15:0]) == g0 + 1, $sformatf("%s: GEN %0d after the forced boundary, expected %0d", what,
        d[15:0], g0 + 1));
endtask

task automatic t_redo_lost_trie();
  int g, c0;
  redo_start_or_stop(64, 2, 0, 0);
  wait_trie_idle(400);

  // Current trie: no previous trie exists in the first generation
  lost_trie_step("current trie", 0);
  for (int i = 0; i < 32; i++) write_rand_line(i % 16, DATA_BASE + 36'(i * 64));
  l2_idle();
  next_boundary("after the current-trie loss", g);
  wait_commits(1, 400000, "full capture after the loss");
  mram_check("after the current-trie loss", 1);
  check(sb_cur >= 0 && sb_len[sb_cur] > 0 && sb_ent[sb_cur][sb_len[sb_cur]-1][3],
        "checkpoint after the loss not full");

  // Previous trie during forwarding
  for (int i = 0; i < 32; i++) write_rand_line(i % 16, DATA_BASE + 36'(i * 128));
  next_boundary("into the window", g);
  wait_trie_idle(400);
  cnt_read(CNT_COMMITS, c0);
  lost_trie_step("previous trie", 1);
  next_boundary("after the previous-trie loss", g);
  wait_commits(c0 + 1, 400000, "full capture after the second loss");
  mram_check("after the previous-trie loss", 1);
  check(sb_cur >= 0 && sb_len[sb_cur] > 0 && sb_ent[sb_cur][sb_len[sb_cur]-1][3],
        "checkpoint after the second loss not full");
  redo_end("redo_lost_trie");
endtask

// -----------------------------------------------------------------------------
// redo_base_apply
// -----------------------------------------------------------------------------
// Superblock writes since n0 with the apply mark set on entry 0
function automatic int marked_since(input int n0);
  for (int k = n0; k < sbw_n; k++)
  if (sbw_beat[k%MCK_SBLOG][4][2] && sbw_beat[k%MCK_SBLOG][4][5:3] == 0) return k;
  return -1;
endfunction

task automatic commits_to(input int target, input int lines);
  int g, c;
  cnt_read(CNT_COMMITS, c);
  while (c < target) begin
    for (int i = 0; i < lines; i++) write_rand_line(i % 16, {prot_line(urand(mr_p)), 6'd0});
    next_boundary($sformatf("commit %0d", c + 1), g);
    wait_commits(c + 1, 200000, $sformatf("commit %0d", c + 1));
    cnt_read(CNT_COMMITS, c);
  end
endtask

task automatic t_redo_base_apply();
  int n0, mark, gen0;
  bit found;
  logic [31:0] d0, addr, st, rg;
  redo_start_or_stop(4, 1, 0, 0);
  commits_to(4, 32);
  mram_check("four entries", 1);
  check(sb_len[sb_cur] == 4 && !sb_bvalid[sb_cur], $sformatf("chain %0d base %0b before the fifth",
        sb_len[sb_cur], sb_bvalid[sb_cur]));
  gen0 = ent_last(sb_ent[sb_cur][0]);
  n0 = sbw_n;
  mp_first_aw[MSRC_BASE] = -1;
  commits_to(5, 32);
  wait_counter(CNT_COMMITS, 5, 1000, "fifth");
  found = 0;
  for (int t = 0; t < 400 && !found; t++) begin
    find_event(EV_BASE_APPLIED, -1, 16, found, d0, addr);
    if (!found) wait_cycles(500);
  end
  check(found, "no BASE_APPLIED");
  check(!found || int'(d0[31:16]) == gen0, $sformatf("BASE_APPLIED generation %0d, entry 0 had %0d",
        d0[31:16], gen0));
  mark = marked_since(n0);
  check(mark >= 0, "no superblock with the apply mark");
  check(mark < 0 || mp_first_aw[MSRC_BASE] > sbw_cycle[mark%MCK_SBLOG], "base line written before the mark");
  wait_cycles(500);
  reg_read(R_REDO_STATUS, st);
  reg_read(R_REDO_GEN, rg);
  check(st[3] && int'(st[2:0]) == 4 && !st[5], $sformatf("REDO_STATUS %h after the apply", st));
  check(int'(rg[31:16]) == gen0, $sformatf("REDO_GEN %h, base generation %0d", rg, gen0));
  mram_check("after the apply", 1);
  check(sb_bvalid[sb_cur] && sb_bgen[sb_cur] == gen0 && sb_len[sb_cur] == 4 && !sb_mark[sb_cur],
        "superblock after the apply");
  expect_redo_regs("after the apply");
  redo_end("redo_base_apply");
endtask

// -----------------------------------------------------------------------------
// redo_start_twice
// -----------------------------------------------------------------------------
// The Icarus line shrinks the protected region with +REDO_PAGES, because each
// start copies every protected line to MRAM and 16 pages take 36,000 cycles
task automatic t_redo_start_twice();
  int g;
  int pages;
  longint s_old;
  if (!$value$plusargs("REDO_PAGES=%d", pages)) pages = 16;
  redo_start_or_stop(pages, 2, 0, 0);
  next_boundary("first", g);
  wait_commits(1, 200000, "first commit");
  for (int i = 0; i < 32; i++) write_rand_line(i % 16, {prot_line(i), 6'd0});
  next_boundary("second", g);
  wait_commits(2, 200000, "second commit");
  mram_check("before the second start", 1);
  s_old = sb_max_valid();
  reg_write(R_CTRL, 0);
  u_ref.stopped();
  wait_redo_quiet(100000, "stop");

  // Second start over a populated MRAM
  redo_start_or_stop(pages, 2, 0, 0);
  check(sb_seq[0] > s_old && sb_seq[1] > s_old, "second start reused a sequence number");

  // Third start with the newer slot corrupt: numbering follows the valid one
  reg_write(R_CTRL, 0);
  u_ref.stopped();
  wait_redo_quiet(100000, "stop");
  sb_decode_both();
  s_old = sb_max_valid();
  u_mram.flip_bits(36'(s_old % 2) * 36'h1000 + 36'h20, 5, 1);
  redo_start_or_stop(pages, 2, 0, 0);
  for (int i = 0; i < 32; i++) write_rand_line(i % 16, {prot_line(i * 3), 6'd0});
  next_boundary("after the third start", g);
  wait_commits(1, 200000, "commit after the third start");
  redo_end("redo_start_twice");
endtask

// -----------------------------------------------------------------------------
// Commit and recovery model findings
// -----------------------------------------------------------------------------
// FIX_DROP_FIRST: the superblock of the crossed trie is in flight at the rollback
task automatic t_redo_cr_drop_first();
  int g, n0, n;
  redo_start_or_stop(16, 4, 0, 0);
  next_boundary("first", g);
  wait_commits(1, 200000, "first commit");
  for (int i = 0; i < 64; i++) write_rand_line(i % 16, {prot_line(i * 3), 6'd0});
  n0 = sbw_n;
  u_mram.hold_write_range(MSRC_COMMIT, 36'd0, 36'(MR_SB_END), 1500);
  next_boundary("crossed", g);
  copy_start();
  n = 0;
  while (sbw_n == n0 && n < 200000) begin
    @(posedge clk);
    n++;
  end
  check(sbw_n > n0, "no superblock for the crossed trie");
  write_rand_line(0, {prot_line(0), 6'd0});
  l2_idle();
  drop_gen = g - 1;
  rollback(4, 1);
  check(drop_checks > 0, "no replay write was checked");
  check(sbw_last_b_cycle < drop_first_recov, "replay began before the superblock B");
  drop_gen = -1;
  compare_dram("drop first");
  mram_check("after the drop", 1);
  check(!slot_offers(0, g - 1) && !slot_offers(1, g - 1), "crossed trie still offered");
  adopt_stamp_gen();
  next_boundary("after", g);
  wait_commits(2, 200000, "commit after the drop");
  redo_end("redo_cr_drop_first");
endtask

// FIX_DROP_BOTH: the drop leaves no recovery point, so both slots must lose the trie
task automatic t_redo_cr_drop_both();
  int g, g_first;
  redo_start_or_stop(16, 4, 0, 0);
  next_boundary("first", g);
  wait_commits(1, 200000, "first commit");
  g_first = g - 1;
  write_rand_line(0, {prot_line(0), 6'd0});
  l2_idle();
  drop_gen = g_first;
  rollback(4, 1);
  drop_gen = -1;
  sb_decode_both();
  check(!slot_offers(0, g_first) && !slot_offers(1, g_first), "dropped trie still offered");

  // Corrupt the newer slot: the fall-back must not offer the dropped trie either
  u_mram.flip_bits(36'(sb_max_valid() % 2) * 36'h1000 + 36'h30, 1, 1);
  sb_decode_both();
  check(!slot_offers(0, g_first) && !slot_offers(1, g_first), "fall-back slot offers the dropped trie");
  check(sb_ok[0] || sb_ok[1], "no valid slot after one corruption");
  mck_check_older = 0;
  adopt_stamp_gen();
  next_boundary("after", g);
  wait_commits(2, 200000, "commit after the drop");
  mck_check_older = 1;
  redo_end("redo_cr_drop_both");
endtask

// FIX_DRAIN: an abort with MRAM writes in flight must drain them before reuse
task automatic t_redo_cr_drain();
  int g, n;
  redo_start_or_stop(16, 4, 0, 0);
  next_boundary("first", g);
  wait_commits(1, 300000, "first commit");
  for (int i = 0; i < 128; i++) write_rand_line(i % 16, {prot_line(i * 7), 6'd0});
  next_boundary("second", g);
  u_mram.set_timing(500, 500, 0, 0);
  for (int k = 0; k < 2; k++) begin
    write_rand_line(k, {prot_line(k), 6'd0});
    checkpoint();
  end
  n = 0;
  while (mp_aw[MSRC_COPY] == 0 && n < 20000) begin
    @(posedge clk);
    n++;
  end
  write_rand_line(3, {prot_line(3), 6'd0});
  l2_idle();
  irq_clear_all();
  rollback(4, 1);
  wait_counter(CNT_REDO_ABORTS, 1, 100000, "drain");
  expect_event(EV_REDO_ABORT, RA_ROLLBACK, "drain");
  u_mram.set_timing(10, 10, 0, 0);
  compare_dram("drain");
  adopt_stamp_gen();
  for (int i = 0; i < 64; i++) write_rand_line(i % 16, {prot_line(i * 5), 6'd0});
  next_boundary("after the abort", g);
  wait_commits(2, 300000, "commit after the abort");
  redo_end("redo_cr_drain");
endtask

// FIX_SRC_CHECK: a corrupt source line of the applied entry
task automatic t_redo_cr_src_check();
  int p, j, c;
  bit found;
  logic [31:0] d0, addr;
  logic [29:0] line;
  redo_start_or_stop(4, 1, 0, 0);
  commits_to(4, 32);
  mram_check("before the corruption", 1);
  j = 77;
  line = prot_line(j);
  p = tr_ptr[sb_cur][0][j];
  check(p != 0, "entry 0 does not hold the line");
  mck_lost_line = j;
  mck_bad_pool = p;
  u_mram.flip_bits(36'(mr_pool_base) + 36'(p * 64 + 20), 2, 1);
  commits_to(5, 32);
  found = 0;
  for (int t = 0; t < 400 && !found; t++) begin
    find_event(EV_POINT_LOST, 1, 32, found, d0, addr);
    if (!found) wait_cycles(500);
  end
  check(found, "no POINT_LOST for the corrupt source line");
  check(!found || addr == {line[25:0], 6'd0}, $sformatf("POINT_LOST at %h, line %h", addr,
        {line, 6'd0}));
  irq_expect(IRQ_POINT_LOST, 1, "source check");

  // The line is reported in the middle of the apply, which then goes on to its end
  found = 0;
  for (int t = 0; t < 400 && !found; t++) begin
    find_event(EV_BASE_APPLIED, -1, 32, found, d0, addr);
    if (!found) wait_cycles(500);
  end
  check(found, "apply goes on: no BASE_APPLIED after the lost line");

  // The next checkpoint takes the line again
  cnt_read(CNT_COMMITS, c);
  commits_to(c + 1, 8);
  mram_check("after the next commit", 1);
  check(tr_ptr[sb_cur][sb_len[sb_cur]-1][j] != 0, "the lost line is not in the next checkpoint");
  redo_end("redo_cr_src_check");
endtask

// FIX_RING_ROOM: start refuses a ring without room for the fall-back, and tail writes
// never touch a place that either slot lists as free
task automatic t_redo_cr_ring_room();
  int g, c;
  prog_layout(4, 32);
  prog_ratio(1);
  prog_mram_sized(960, 960, 0);
  irq_clear_all();
  reg_write(R_CTRL, 32'd1);
  wait_cycles(50);
  reg_expect(R_PROG_ERR, PE_MRAM_TOO_SMALL, 32'hFF, "ring of exactly the pool lines");
  reg_expect(R_CTRL, 0, 32'h1, "ring of exactly the pool lines");
  redo_start_or_stop(4, 1, 960, 960 + mr_p);
  for (int k = 0; k < 24; k++) begin
    cnt_read(CNT_COMMITS, c);
    commits_to(c + 1, 64);
  end
  mram_check("after the ring wrapped", 1);
  redo_end("redo_cr_ring_room");
endtask

// FIX_MARK_BASE: a power loss during a marked apply keeps the base as a recovery point
task automatic t_redo_cr_mark_base();
  int n0, mark, n, base0, c, g;
  logic [31:0] st;
  redo_start_or_stop(4, 1, 0, 0);
  commits_to(5, 32);
  n = 0;
  reg_read(R_REDO_STATUS, st);
  while (!(st[3] && !st[5]) && n < 400) begin
    wait_cycles(500);
    reg_read(R_REDO_STATUS, st);
    n++;
  end
  check(st[3] && !st[5], $sformatf("first apply did not finish (REDO_STATUS %h)", st));
  cnt_read(CNT_COMMITS, c);
  commits_to(c + 3, 32);

  // Every commit from here on is followed by an apply, so let the last one end first
  wait_redo_quiet(400000, "apply before the power loss");

  // The commit that makes the chain five again, then a power loss inside its apply
  n0 = sbw_n;
  base0 = -1;
  for (int i = 0; i < 32; i++) write_rand_line(i % 16, {prot_line(urand(mr_p)), 6'd0});
  next_boundary("second apply", g);
  n = 0;
  mark = -1;
  while (n < 400000) begin
    mark = marked_since(n0);
    if (mark >= 0 && sbw_resp[mark%MCK_SBLOG] == 0 && base0 < 0) base0 = mp_aw[MSRC_BASE];
    if (base0 >= 0 && mp_aw[MSRC_BASE] > base0 + 32) break;
    @(posedge clk);
    n++;
  end
  check(mark >= 0 && base0 >= 0 && mp_aw[MSRC_BASE] > base0 + 32, "no marked apply under way");
  power_loss(10);
  mram_check("power loss during the marked apply", 1);
  check(sb_mark[sb_cur] && sb_bvalid[sb_cur], $sformatf("current slot mark %0b base %0b",
        sb_mark[sb_cur], sb_bvalid[sb_cur]));
  redo_start_or_stop(4, 1, 0, 0);
  next_boundary("after restart", g);
  wait_commits(1, 200000, "commit after restart");
  redo_end("redo_cr_mark_base");
endtask

// -----------------------------------------------------------------------------
// redo_stop
// -----------------------------------------------------------------------------
localparam int STOP_LATENCY = 600;

// Stop with MRAM bursts in flight, check 7.2 and start again (10.4)
task automatic stop_in_job(input int busy_bit, input string what);
  logic [31:0] held, st;
  logic [127:0] image[2][16];
  int aborts0, commits0, sbw0, aw0, open0, n;

  // State before the stop
  reg_read(R_REDO_STATUS, held);
  check(held[busy_bit], $sformatf("%s: REDO_STATUS %h before the stop", what, held));
  cnt_read(CNT_REDO_ABORTS, aborts0);
  cnt_read(CNT_COMMITS, commits0);
  irq_clear_all();
  check(sbw_done == sbw_n, $sformatf("%s: superblock write open at the stop", what));
  for (int s = 0; s < 2; s++)
  for (int i = 0; i < 16; i++) image[s][i] = mbeat(30'(s * 4096 + i * 16));
  sbw0 = sbw_n;
  reg_write(R_CTRL, 32'd0);
  stop_cycle = cycle;
  u_ref.stopped();
  check(mp_wr_open + mp_rd_open > 0, $sformatf("%s: no MRAM burst open at the stop", what));

  // Busy bits stay up while responses are open, and a start is refused meanwhile
  reg_read(R_REDO_STATUS, st);
  check((st[11:6] & held[11:6]) == held[11:6], $sformatf(
        "%s: REDO_STATUS %h right after the stop, %h before it", what, st, held));
  reg_write(R_PROG_ERR, 32'd0);
  aw0 = mp_aw[0] + mp_aw[1] + mp_aw[2] + mp_aw[3];
  reg_write(R_CTRL, 32'd1);
  reg_read(R_REDO_STATUS, st);
  check(st[11:6] != 0, $sformatf("%s: busy bits fell before the refused start was checked", what));
  reg_expect(R_PROG_ERR, PE_BUSY, 32'hFF, {what, ": start while busy"});
  reg_expect(R_CTRL, 0, 32'h1, {what, ": CTRL after the refused start"});
  reg_expect(R_STATUS, 0, 32'h3, {what, ": STATUS after the refused start"});

  // The bits fall only once every response is in
  n = 0;
  do begin
    open0 = mp_wr_open + mp_rd_open;
    reg_read(R_REDO_STATUS, st);
    if (st[11:6] == 0)
      check(!(open0 > 0 && mp_wr_open + mp_rd_open > 0), $sformatf(
            "%s: REDO_STATUS %h with %0d MRAM bursts open", what, st, mp_wr_open + mp_rd_open));
    else wait_cycles(8);
    n++;
  end while (st[11:6] != 0 && n < 4000);
  check(st[11:6] == 0, $sformatf("%s: REDO_STATUS %h long after the stop", what, st));
  check(mp_wr_open == 0 && mp_rd_open == 0, $sformatf("%s: %0d writes and %0d reads open", what,
        mp_wr_open, mp_rd_open));

  // Idle port, untouched superblocks, no abort and no commit
  wait_cycles(3000);
  check(mp_wr_open == 0 && mp_rd_open == 0 && stop_bursts == 0, $sformatf(
        "%s: MRAM port not idle after the stop", what));
  check(mp_aw[0] + mp_aw[1] + mp_aw[2] + mp_aw[3] == aw0, $sformatf(
        "%s: MRAM writes after the refused start", what));
  check(sbw_n == sbw0, $sformatf("%s: %0d superblock writes after the stop", what, sbw_n - sbw0));
  for (int s = 0; s < 2; s++)
  for (int i = 0; i < 16; i++)
  check(mbeat(30'(s * 4096 + i * 16)) == image[s][i], $sformatf(
        "%s: superblock slot %0d beat %0d changed", what, s, i));
  expect_counter(CNT_REDO_ABORTS, aborts0, {what, ": abort counter"});
  expect_counter(CNT_COMMITS, commits0, {what, ": commit counter"});
  irq_expect(IRQ_REDO_ABORT, 0, what);
  expect_no_event(EV_REDO_ABORT, what);
  mram_check({what, ": after the stop"}, 1);
  stop_cycle = -1;
endtask

task automatic t_redo_stop();
  int g;

  // Copying
  redo_start_or_stop(4, 2, 0, 0);
  next_boundary("first", g);
  wait_commits(1, 300000, "first commit");
  for (int i = 0; i < 64; i++) write_rand_line(i % 16, {prot_line(i * 3), 6'd0});
  next_boundary("copy", g);
  u_mram.set_timing(STOP_LATENCY, STOP_LATENCY, 0, 0);
  checkpoint();
  wait_mram_aw(MSRC_COPY, 30'd0, '1, 200000, "copy");
  stop_in_job(7, "stop while copying");
  u_mram.set_timing(10, 10, 0, 0);

  // Committing
  redo_start_or_stop(4, 2, 0, 0);
  next_boundary("first after the restart", g);
  wait_commits(1, 300000, "full capture after the restart");
  for (int i = 0; i < 64; i++) write_rand_line(i % 16, {prot_line(i * 5), 6'd0});
  next_boundary("commit", g);
  u_mram.set_timing(STOP_LATENCY / 2, STOP_LATENCY / 2, 0, 0);
  checkpoint();
  wait_mram_aw(MSRC_COMMIT, arena_addr(0), arena_addr(8), 400000, "commit");
  stop_in_job(8, "stop while committing");
  u_mram.set_timing(10, 10, 0, 0);

  // Applying: the marked superblock stays current
  redo_start_or_stop(4, 1, 0, 0);
  commits_to(4, 32);
  for (int i = 0; i < 32; i++) write_rand_line(i % 16, {prot_line(urand(mr_p)), 6'd0});
  u_mram.set_timing(STOP_LATENCY / 2, STOP_LATENCY / 2, 0, 0);
  next_boundary("apply", g);
  wait_mram_aw(MSRC_BASE, 30'd0, '1, 400000, "apply");
  stop_in_job(9, "stop while applying");
  check(sb_cur >= 0 && sb_mark[sb_cur], "marked superblock not current after the stop");
  u_mram.set_timing(10, 10, 0, 0);

  // A start after the bits fell formats MRAM again
  redo_start_or_stop(4, 2, 0, 0);
  for (int i = 0; i < 32; i++) write_rand_line(i % 16, {prot_line(i * 7), 6'd0});
  next_boundary("after the last restart", g);
  wait_commits(1, 300000, "commit after the last restart");
  redo_end("redo_stop");
endtask

// -----------------------------------------------------------------------------
// redo_checker_selftest
// -----------------------------------------------------------------------------
// Sector with its CRC over the payload and position word
function automatic logic [127:0] st_sector(input logic [95:0] payload, input bit leaf, input int n,
                                           input int k);
  logic [31:0] pos;
  pos = {leaf ? 2'd0 : 2'd1, 24'(n), 6'(k)};
  return {~crc32c_beat16(32'hFFFF_FFFF, {pos, payload}), payload};
endfunction

// Write a node sector by sector, then its header with the CRC over both
logic [95:0] st_pay[64];

task automatic st_node(input int a, input bit leaf, input int n, input logic [1:0] level,
                       input logic [23:0] prefix, input int gen);
  logic [31:0] c;
  logic [127:0] sec, hdr;
  c = 32'hFFFF_FFFF;
  for (int k = 0; k < (leaf ? 32 : 64); k++) begin
    sec = st_sector(st_pay[k], leaf, n, k);
    u_mram.poke_beat(36'(node_addr(a, leaf, n) + 30'(k * 16)), sec);
    c = crc32c_beat16(c, sec);
  end
  hdr = {32'd0, 16'd0, 16'(gen), 8'd0, 24'(n), prefix, 6'd0, level};
  c = crc32c_beat16(c, hdr);
  hdr[127:96] = ~c;
  u_mram.poke_beat(36'(hdr_addr(a, leaf, n)), hdr);
endtask

task automatic st_superblock(input int s, input longint seq, input logic [31:0] head,
                             input logic [31:0] tail, input int len, input logic [127:0] ent0);
  logic [127:0] b[16];
  logic [31:0] c;
  for (int i = 0; i < 16; i++) b[i] = 0;
  b[0] = {24'd0, 8'h01, 32'h464A_5342, 64'(seq)};
  b[1] = {32'd0, tail, tail, head};
  b[2][47:0] = {u_ref.cfg_base[0][35:12], 24'(u_ref.cfg_pages[0])};
  b[4][8:6] = 3'(len);
  if (len > 0) b[5] = ent0;
  c = 32'hFFFF_FFFF;
  for (int i = 0; i < 16; i++) c = crc32c_beat16(c, b[i]);
  b[15][127:96] = ~c;
  for (int i = 0; i < 16; i++) u_mram.poke_beat(36'(s * 4096 + i * 16), b[i]);
endtask

// One superblock write as the port monitor records it, then its rules
task automatic st_sbw(input int n, input int slot, input longint seq, input int resp, input logic [127:0] fill,
                      input bit fault, input string what);
  int e0;
  for (int b = 0; b < 16; b++) sbw_beat[n%MCK_SBLOG][b] = fill;
  sbw_beat[n%MCK_SBLOG][0][63:0] = 64'(seq);
  sbw_slot[n%MCK_SBLOG] = slot;
  sbw_seq[n%MCK_SBLOG] = seq;
  sbw_resp[n%MCK_SBLOG] = resp;
  e0 = mck_errors;
  sbw_rules(n);
  if (fault) check(mck_errors > e0, $sformatf("superblock rules: %s not seen", what));
  else check(mck_errors == e0, $sformatf("superblock rules: %s reported", what));
endtask

task automatic st_sbw_rules();
  sbw_start = -1;
  sbw_rs_first = -1;
  st_sbw(0, 1, 3, 0, 128'h1, 0, "first write");
  st_sbw(1, 0, 4, 0, 128'h1, 0, "alternating write");
  st_sbw(2, 0, 5, 0, 128'h2, 1, "a write to the slot of the previous one");
  st_sbw(2, 1, 6, 0, 128'h2, 1, "a skipped sequence number");
  st_sbw(2, 1, 4, 0, 128'h2, 1, "a repeated sequence number");

  // Retry after an error response
  st_sbw(2, 1, 5, 2, 128'h2, 0, "failed write");
  st_sbw(3, 1, 6, 0, 128'h2, 0, "retry");
  st_sbw(3, 0, 6, 0, 128'h2, 1, "a retry to the other slot");
  st_sbw(3, 1, 6, 0, 128'h3, 1, "a retry with other contents");

  // Three errors end the retries, and the next commit uses the same slot
  st_sbw(3, 1, 6, 2, 128'h2, 0, "second error");
  st_sbw(4, 1, 7, 2, 128'h2, 0, "third error");
  st_sbw(5, 1, 8, 0, 128'h4, 0, "commit after three errors");
  st_sbw(5, 0, 8, 0, 128'h4, 1, "a commit after three errors to the other slot");

  // Restore: S + 1 to the slot not chosen, then S + 2 to the chosen slot
  sbw_rs_first = 6;
  sbw_rs_slot = 0;
  sbw_rs_seq = 21;
  st_sbw(6, 1, 21, 0, 128'h5, 1, "a first restore write to the chosen slot");
  st_sbw(6, 0, 9, 0, 128'h5, 1, "a first restore write numbered after the previous write, not S + 1");
  st_sbw(6, 0, 21, 0, 128'h5, 0, "first restore write");
  st_sbw(7, 0, 22, 0, 128'h5, 1, "a second restore write to the slot of the first");
  st_sbw(7, 1, 22, 0, 128'h5, 0, "second restore write");

  sbw_n = 0;
  sbw_rs_first = -1;
endtask

// The decoder against an image built here from section 10.3, then against faults
task automatic t_redo_checker_selftest();
  logic [511:0] d, saved;
  logic [127:0] tag, ent;
  logic [31:0] c, head, tail;
  int e0, points, ptr, k;
  prog_layout(1, 32);
  check(mr_p == 64, $sformatf("%0d protected lines for one page", mr_p));
  u_ref.take_snapshot();
  u_ref.boundary_seen(5);

  // Trie of generation 4 holding all 64 lines in pool lines 1 to 64
  for (int k = 0; k < 64; k++) st_pay[k] = 0;
  st_pay[0][23:0] = 24'd1;
  st_node(0, 0, 0, 2'd3, 24'd0, 4);
  st_pay[0][23:0] = 24'd2;
  st_node(0, 0, 1, 2'd2, 24'd0, 4);
  st_pay[0][23:0] = 24'd1;
  st_node(0, 0, 2, 2'd1, 24'd0, 4);
  for (int k = 0; k < 32; k++)
    st_pay[k] = {15'd0, 24'(2 * k + 2), 7'd0, 2'b01, 15'd0, 24'(2 * k + 1), 7'd0, 2'b01};
  st_node(0, 1, 1, 2'd0, 24'd0, 4);
  for (int j = 0; j < 64; j++) begin
    d = u_ref.shadow[j];
    tag = {32'd0, 40'd0, 24'(j + 1), 2'd0, prot_line(j)};
    c = 32'hFFFF_FFFF;
    for (int b = 0; b < 4; b++) c = crc32c_beat16(c, d[128*b+:128]);
    tag[127:96] = ~crc32c_beat16(c, tag);
    u_mram.poke_line(36'(mr_pool_base) + 36'((j + 1) * 64), d);
    u_mram.poke_beat(36'(mr_tag_base) + 36'((j + 1) * 16), tag);
  end

  // Ring with every pointer, the first 64 taken
  for (int k = 0; k * 15 < mr_pool_lines - 1; k++) begin
    d = 0;
    for (int w = 0; w < 15; w++) begin
      ptr = 1 + k * 15 + w;
      d[32*w+:32] = ptr < mr_pool_lines ? 32'(ptr) : 32'd0;
    end
    c = 32'hFFFF_FFFF;
    for (int b = 0; b < 4; b++) c = crc32c_beat16(c, d[128*b+:128]);
    d[511:480] = ~c;
    u_mram.poke_line(36'(mr_ring_base) + 36'(k * 64), d);
  end
  head = {1'b0, 27'(64 / 15), 4'(64 % 15)};
  tail = {1'b0, 27'((mr_pool_lines - 1) / 15), 4'((mr_pool_lines - 1) % 15)};
  ent = 0;
  ent[0] = 1;
  ent[3] = 1;
  ent[31:16] = 16'd4;
  ent[47:32] = 16'd4;
  ent[71:48] = 24'd3;
  ent[95:72] = 24'd2;
  st_superblock(0, 2, 32'd0, tail, 0, 0);
  st_superblock(1, 3, head, tail, 1, ent);

  // Clean image
  e0 = mck_errors;
  mram_check("self-test, clean", 1);
  points = mck_points;
  check(mck_errors == e0, $sformatf("clean image: %0d checker errors", mck_errors - e0));
  check(sb_cur == 1 && sb_len[1] == 1 && tr_count[1][0] == 64 && points == 1,
        $sformatf("clean image decoded as slot %0d, chain %0d, %0d lines, %0d points", sb_cur,
                  sb_len[1], tr_count[1][0], points));

  // Each fault must be seen
  saved = u_mram.peek_line(36'(mr_pool_base) + 36'(10 * 64));
  u_mram.flip_bits(36'(mr_pool_base) + 36'(10 * 64), 7, 1);
  e0 = mck_errors;
  mram_check("self-test, pool line", 1);
  check(mck_errors > e0, "a flipped pool bit was not seen");
  u_mram.poke_line(36'(mr_pool_base) + 36'(10 * 64), saved);
  d = u_ref.shadow[20];
  u_ref.shadow[20] = ~d;
  u_ref.take_snapshot();
  u_ref.boundary_seen(5);
  e0 = mck_errors;
  mram_check("self-test, memory changed", 1);
  check(mck_errors > e0, "a line differing from the boundary was not seen");
  u_ref.shadow[20] = d;
  u_ref.take_snapshot();
  u_ref.boundary_seen(5);
  st_superblock(1, 3, 32'd0, tail, 1, ent);
  e0 = mck_errors;
  mram_check("self-test, referenced line free", 1);
  check(mck_errors > e0, "a referenced pool line inside the free places was not seen");
  st_superblock(1, 3, head, tail, 1, ent);
  u_mram.flip_bits(36'(hdr_addr(0, 1, 1)), 40, 1);
  e0 = mck_errors;
  mram_check("self-test, leaf header", 1);
  check(mck_errors > e0, "a flipped header bit was not seen");
  u_mram.flip_bits(36'(hdr_addr(0, 1, 1)), 40, 1);
  e0 = mck_errors;
  mram_check("self-test, restored", 1);
  check(mck_errors == e0, "restored image not clean");

  // Pool accounting: a line taken from the free places and referenced nowhere
  free_ref_restart();
  e0 = fr_leaks;
  ptr = fr_doubles;
  st_superblock(1, 3, {1'b0, 27'(65 / 15), 4'(65 % 15)}, tail, 1, ent);
  mram_check("self-test, leak", 1);
  check(fr_leaks - e0 == 1 && fr_doubles == ptr, $sformatf(
        "one leaked pool line seen as %0d leaks and %0d double uses", fr_leaks - e0, fr_doubles - ptr));

  // A referenced line listed again in an unused place that the tail is moved over
  k = (mr_pool_lines - 1) / 15;
  check((mr_pool_lines - 1) % 15 != 0, "self-test layout leaves no unused ring place");
  saved = u_mram.peek_line(36'(mr_ring_base) + 36'(k * 64));
  d = saved;
  d[32*((mr_pool_lines-1)%15)+:32] = 32'd30;
  c = 32'hFFFF_FFFF;
  for (int b = 0; b < 4; b++) c = crc32c_beat16(c, {(b == 3 ? 32'd0 : d[128*b+96+:32]), d[128*b+:96]});
  d[511:480] = ~c;
  u_mram.poke_line(36'(mr_ring_base) + 36'(k * 64), d);
  st_superblock(1, 3, head, {1'b0, 27'(k), 4'((mr_pool_lines - 1) % 15 + 1)}, 1, ent);
  e0 = fr_doubles;
  ptr = fr_leaks;
  mram_check("self-test, double use", 1);
  check(fr_doubles - e0 == 1 && fr_leaks == ptr, $sformatf(
        "one pool line both free and referenced seen as %0d double uses and %0d leaks", fr_doubles - e0,
        fr_leaks - ptr));
  u_mram.poke_line(36'(mr_ring_base) + 36'(k * 64), saved);
  st_superblock(1, 3, head, tail, 1, ent);
  e0 = mck_errors;
  mram_check("self-test, pool restored", 1);
  check(mck_errors == e0 && fr_checks > 0, "pool account of the restored image not clean");

  // One copy per line: writes after the boundary into generation 5 against entry 0
  bnd_gen[5] = 5;
  bnd_adv[5] = u_ref.adv_count + 10;
  mram_check("self-test, one copy", 1);
  for (int j = 0; j < 64; j++) pool_write_seen(prot_line(j), 200 + j, bnd_adv[5] - 1);
  for (int j = 0; j < 64; j++) pool_write_seen(prot_line(j), j + 1, bnd_adv[5]);
  e0 = mck_errors;
  one_copy_check(1, 0, "self-test, one copy clean");
  check(mck_errors == e0, "one copy per line: clean writes reported");
  pool_write_seen(prot_line(9), 300, bnd_adv[5] + 1);
  pool_write_seen(prot_line(9), 10, bnd_adv[5] + 2);
  e0 = mck_errors;
  one_copy_check(1, 0, "self-test, second copy");
  check(mck_errors > e0, "a line copied twice for one checkpoint was not seen");
  bnd_adv[5] = bnd_adv[5] + 3;
  for (int j = 0; j < 64; j++) pool_write_seen(prot_line(j), j == 11 ? 301 : j + 1, bnd_adv[5]);
  e0 = mck_errors;
  one_copy_check(1, 0, "self-test, other pool line");
  check(mck_errors > e0, "a line whose copy is not the referenced pool line was not seen");
  bnd_adv[5] = u_ref.adv_count + 20;
  e0 = mck_errors;
  one_copy_check(1, 0, "self-test, no copy");
  check(mck_errors > e0, "lines with no copy since the boundary were not seen");

  // Superblock write order
  st_sbw_rules();

  // The faults above were planted, so they do not count against the test
  mck_errors = 0;
  mck_first = "";
endtask
