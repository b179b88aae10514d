// =============================================================================
// corner.svh : rare aborts, merges and restore failures
// =============================================================================

// -----------------------------------------------------------------------------
// Shared steps
// -----------------------------------------------------------------------------
// Checkpoint by command with a long wait, for advances held by the redo path
task automatic cn_checkpoint(input int limit, input string what);
  int prior, n;
  prior = u_ref.advances;
  reg_write(R_CMD, 32'h1);
  n = 0;
  while (u_ref.advances == prior && n < limit) begin
    @(posedge clk);
    n++;
  end
  check(u_ref.advances != prior, $sformatf("%s: no advance %0d cycles after CMD.CHECKPOINT", what, n));
  if (u_ref.advances == prior) finish_test();
  reg_expect(R_GIN, 32'(u_ref.cur_gin), 32'hFFFF_FFFF, {what, ": GIN"});
endtask

// Newest valid slot, or -1
function automatic int cn_newest();
  if (sb_ok[0] && (!sb_ok[1] || sb_seq[0] > sb_seq[1])) return 0;
  if (sb_ok[1]) return 1;
  return -1;
endfunction

// Events, interrupt and counters of a redo abort that committed nothing
task automatic cn_abort_checks(input int detail, input int commits0, input int aborts0, input logic [31:0] seq0,
                               input int gt, input string what);
  logic [31:0] st;
  int n;

  // The window of the next checkpoint may already be open, so bit 6 is left out
  n = 0;
  reg_read(R_REDO_STATUS, st);
  while (st[11:7] != 0 && n < 400000) begin
    wait_cycles(16);
    n += 16;
    reg_read(R_REDO_STATUS, st);
  end
  check(st[11:7] == 0, $sformatf("%s: REDO_STATUS %h %0d cycles after the abort", what, st, n));
  expect_event(EV_REDO_ABORT, detail, what);
  irq_expect(IRQ_REDO_ABORT, 1, what);
  expect_counter(CNT_REDO_ABORTS, aborts0 + 1, {what, ": redo aborts"});
  expect_counter(CNT_COMMITS, commits0, {what, ": no commit for the aborted checkpoint"});
  reg_expect(R_SB_SEQ_LO, seq0, 32'hFFFF_FFFF, {what, ": SB_SEQ after the abort"});
  reg_read(R_STATUS, st);
  check(!st[ST_ABORTED], $sformatf("%s: STATUS %h, undo interval aborted", what, st));
  mram_check({what, ": after the abort"}, 1);
  check(rt_entry_of(gt) < 0, $sformatf("%s: aborted generation %0d is in the chain", what, gt));
  compare_dram(what);
endtask

// -----------------------------------------------------------------------------
// rollback_in_checkpoint
// -----------------------------------------------------------------------------
// Mode changes from 0 to 1 with the request high and the acknowledge low
int  cn_mode_rises;
int  cn_req_falls;
bit  cn_mode_prev;
bit  cn_req_prev;

initial begin
  cn_mode_rises = 0;
  cn_req_falls  = 0;
  cn_mode_prev  = 0;
  cn_req_prev   = 0;
end

always @(posedge clk) begin
  if (rst_n && quiesce_req === 1'b1 && cn_req_prev && quiesce_mode === 1'b1 && !cn_mode_prev) begin
    cn_mode_rises++;
    if (quiesce_ack === 1'b1) fail("quiesce mode changed with the acknowledge high");
  end
  if (rst_n && cn_req_prev && quiesce_req !== 1'b1) cn_req_falls++;
  cn_mode_prev = quiesce_mode === 1'b1;
  cn_req_prev  = quiesce_req === 1'b1;
end

task automatic cn_rollback_in_checkpoint(input int depth, input string what);
  int prior_adv, prior_rb, rises0, falls0, gin0, n;
  logic [31:0] d;
  prior_adv = u_ref.advances;
  prior_rb = u_ref.rb_done;
  rises0 = cn_mode_rises;
  falls0 = cn_req_falls;
  reg_read(R_GIN, d);
  gin0 = int'(d);
  irq_clear_all();
  reg_write(R_ERRLOG_CLEAR, 0);
  reg_write(R_PROG_ERR, 0);

  // Checkpoint quiesce held open by the L2
  u_l2.ack_block = 1;
  reg_write(R_CMD, 32'h1);
  n = 0;
  while (quiesce_req !== 1'b1 && n < 2000) begin
    @(posedge clk);
    n++;
  end
  check(quiesce_req === 1'b1 && quiesce_mode === 1'b0, {what, ": no CHECKPOINT quiesce"});
  wait_cycles(64);
  reg_expect(R_STATUS, 32'h4, 32'h0C, {what, ": STATUS.QUIESCING without ROLLBACK"});

  // Rollback during it
  u_ref.rb_depth = depth;
  reg_write(R_CMD, 32'h2 | (32'(depth) << 8));
  wait_cycles(4);
  reg_expect(R_PROG_ERR, 0, 32'hFF, {what, ": CMD.ROLLBACK refused"});
  n = 0;
  while (quiesce_mode !== 1'b1 && n < 2000) begin
    @(posedge clk);
    n++;
  end
  check(quiesce_req === 1'b1 && quiesce_mode === 1'b1, {what, ": quiesce mode did not change to ROLLBACK"});
  check(cn_mode_rises == rises0 + 1 && cn_req_falls == falls0, $sformatf(
        "%s: %0d mode changes with the request high, %0d request falls", what, cn_mode_rises - rises0,
        cn_req_falls - falls0));
  wait_cycles(16);
  u_l2.ack_block = 0;

  // One handshake, one advance
  n = 0;
  while (u_ref.rb_done == prior_rb && n < 200000) begin
    @(posedge clk);
    n++;
  end
  check(u_ref.rb_done != prior_rb, $sformatf("%s: rollback of depth %0d did not finish", what, depth));
  wait_cycles(16);
  check(u_ref.advances == prior_adv + 1 && cn_req_falls == falls0 + 1, $sformatf(
        "%s: %0d advances and %0d request falls, expected one each", what, u_ref.advances - prior_adv,
        cn_req_falls - falls0));
  reg_expect(R_GIN, 32'(gin0 + 1), 32'hFFFF_FFFF, {what, ": GIN up by one"});
  irq_expect(IRQ_ROLLBACK_DONE, 1, what);
  expect_event(EV_ROLLBACK_DONE, depth, what);
  expect_no_event(EV_ROLLBACK_REFUSED, what);
  compare_dram(what);
  expect_retained({what, ": RETAINED"});
endtask

task automatic t_rollback_in_checkpoint();
  basic_start(16, 32);
  for (int k = 0; k < 4; k++) begin
    for (int i = 0; i < 96; i++) write_rand_line(i % 16, DATA_BASE + 36'(((k * 40 + i) % 256) * 64));
    l2_idle();
    if (k < 3) checkpoint();
  end
  expect_retained("four intervals");
  cn_rollback_in_checkpoint(1, "depth 1");
  for (int i = 0; i < 64; i++) write_rand_line(i % 16, DATA_BASE + 36'(i * 128));
  l2_idle();
  checkpoint();
  for (int i = 0; i < 48; i++) write_rand_line(i % 16, DATA_BASE + 36'(i * 64));
  l2_idle();
  cn_rollback_in_checkpoint(3, "depth 3");
  for (int i = 0; i < 32; i++) read_line(i % 8, DATA_BASE + 36'(i * 64));
  end_checks();
endtask

// -----------------------------------------------------------------------------
// redo_abort_overrun
// -----------------------------------------------------------------------------
// Slow MRAM keeps the checkpoint of T(g) open while checkpoints run back to
// back, so the postponed boundary comes due at stamp 127 (3.5, 10.8 detail 4)
localparam int CN_MRAM_SLOW = 6000;

task automatic t_redo_abort_overrun();
  int g, gt, commits0, aborts0, v, n, last_stamp, e;
  logic [31:0] seq0, st, d;
  redo_start_or_stop(4, 2, 0, 0);
  next_boundary("capture", g);
  wait_commits(1, 300000, "capture commit");
  wait_redo_quiet(200000, "after the capture commit");
  write_all_lines(1);
  l2_idle();
  cnt_read(CNT_COMMITS, commits0);
  cnt_read(CNT_REDO_ABORTS, aborts0);
  reg_read(R_SB_SEQ_LO, seq0);
  irq_clear_all();
  reg_write(R_ERRLOG_CLEAR, 0);

  u_mram.set_timing(CN_MRAM_SLOW, CN_MRAM_SLOW, 0, 0);
  gt = g;
  next_boundary("into the overrun", g);
  check(g == gt + 1, $sformatf("GEN %0d after the boundary, expected %0d", g, gt + 1));

  // Back-to-back checkpoints until the abort
  n = 0;
  last_stamp = 0;
  v = aborts0;
  while (v == aborts0 && n < 140) begin
    cn_checkpoint(400000, $sformatf("checkpoint %0d after the boundary", n + 1));
    reg_read(R_GEN, d);
    reg_read(R_STATUS, st);
    cnt_read(CNT_REDO_ABORTS, v);
    if (v == aborts0) begin
      check(int'(d[15:0]) == gt + 1, $sformatf("checkpoint %0d: GEN %0d with T(%0d) open, expected %0d", n + 1,
            d[15:0], gt, gt + 1));
      last_stamp = int'(st[22:16]);
    end
    n++;
  end
  check(v == aborts0 + 1, $sformatf("no redo abort after %0d back-to-back checkpoints (stamp %0d)", n, last_stamp));
  if (v != aborts0 + 1) finish_test();
  $display("redo_abort_overrun: abort after %0d checkpoints, last stamp before it %0d", n, last_stamp);
  check(last_stamp == 127, $sformatf("abort with the stamp at %0d, expected 127", last_stamp));
  u_mram.set_timing(10, 10, 0, 0);

  // The boundary taken at the abort or at the next advance
  reg_read(R_GEN, d);
  if (int'(d[15:0]) == gt + 1) begin
    cn_checkpoint(400000, "advance after the abort");
    reg_read(R_GEN, d);
  end
  check(int'(d[15:0]) == gt + 2, $sformatf("GEN %0d after the overrun, expected %0d", d[15:0], gt + 2));
  reg_expect(R_STATUS, 0, 32'h007F_0000, "STAMP after the overrun boundary");
  adopt_stamp_gen();
  cn_abort_checks(RA_OVERRUN, commits0, aborts0, seq0, gt, "overrun");

  // T(gt + 1) carries the folded lines and commits
  wait_commits(commits0 + 1, 400000, "commit after the overrun");
  wait_redo_quiet(200000, "after the commit");
  mram_check("commit after the overrun", 1);
  e = rt_entry_of(gt + 1);
  check(e >= 0, $sformatf("no chain entry ends at generation %0d", gt + 1));
  if (e >= 0)
    check(tr_count[sb_cur][e] == mr_p, $sformatf("entry of generation %0d holds %0d lines, T(%0d) held %0d",
          gt + 1, tr_count[sb_cur][e], gt, mr_p));
  redo_end("redo_abort_overrun");
endtask

// -----------------------------------------------------------------------------
// redo_abort_commit_check
// -----------------------------------------------------------------------------
// Sectors of T(g) in the build slot are corrupted once the copier has written
// its pointers, while slow MRAM holds the commit back on the pool B responses
localparam int CN_CHECK_LINES = 64;

task automatic t_redo_abort_commit_check();
  int g, gt, commits0, aborts0, copies0, t0, t1, flipped, n, cur, len;
  logic [31:0] seq0, st;
  logic [35:0] a;
  bit seen;
  redo_start_or_stop(4, 2, 0, 0);
  next_boundary("capture", g);
  wait_commits(1, 300000, "capture commit");
  wait_redo_quiet(200000, "after the capture commit");
  wait_trie_idle(400);
  t0 = u_mon.trie_total;
  for (int i = 0; i < CN_CHECK_LINES; i++) write_rand_line(i % 16, {prot_line(i * 3), 6'd0});
  l2_idle();
  cnt_read(CNT_COMMITS, commits0);
  cnt_read(CNT_REDO_ABORTS, aborts0);
  reg_read(R_SB_SEQ_LO, seq0);
  irq_clear_all();
  reg_write(R_ERRLOG_CLEAR, 0);

  u_mram.set_timing(CN_MRAM_SLOW, CN_MRAM_SLOW, 0, 0);
  gt = g;
  copies0 = mp_pool_aw[MSRC_COPY];
  next_boundary("checkpoint of the corrupt trie", g);
  copy_start();
  n = 0;
  while (mp_pool_aw[MSRC_COPY] - copies0 < CN_CHECK_LINES && n < 400000) begin
    @(posedge clk);
    n++;
  end
  check(mp_pool_aw[MSRC_COPY] - copies0 == CN_CHECK_LINES, $sformatf("%0d copies of %0d lines",
        mp_pool_aw[MSRC_COPY] - copies0, CN_CHECK_LINES));
  wait_trie_idle(200);
  cnt_read(CNT_COMMITS, n);
  check(n == commits0, "the checkpoint committed before the corruption");
  reg_read(R_REDO_STATUS, st);
  $display("redo_abort_commit_check: REDO_STATUS %h at the corruption", st);

  // One bit in every sector with entries written for T(g)
  t1 = u_mon.trie_total;
  flipped = 0;
  for (int i = t0; i < t1; i++) begin
    a = u_mon.trie_ring[i%8192];
    seen = 0;
    for (int k = t0; k < i; k++) if (u_mon.trie_ring[k%8192] == a) seen = 1;
    if (!seen) begin
      u_dram.flip_bits(a, 100, 1);
      flipped++;
    end
  end
  $display("redo_abort_commit_check: %0d sectors of T(%0d) corrupted", flipped, gt);
  check(flipped > 0, "no trie sector of T(g) written");
  u_mram.set_timing(10, 10, 0, 0);

  wait_counter(CNT_REDO_ABORTS, aborts0 + 1, 400000, "commit check");
  cn_abort_checks(RA_CHECK, commits0, aborts0, seq0, gt, "commit check");
  expect_no_event(EV_TRIE_LOST, "commit check");

  // The fold is a full capture, and the boundary comes at the next advance
  reg_read(R_GEN, st);
  check(int'(st[15:0]) == g, $sformatf("GEN %0d before the forced boundary, expected %0d", st[15:0], g));
  l2_idle();
  checkpoint();
  reg_read(R_GEN, st);
  check(int'(st[15:0]) == g + 1, $sformatf("GEN %0d after the advance that follows the abort, expected %0d",
        st[15:0], g + 1));
  wait_commits(commits0 + 1, 400000, "full capture after the abort");
  wait_redo_quiet(200000, "after the full capture");
  mram_check("full capture after the abort", 1);
  cur = sb_cur;
  len = cur >= 0 ? sb_len[cur] : 0;
  check(len > 0 && sb_ent[cur][len-1][3] && ent_last(sb_ent[cur][len-1]) == g, $sformatf(
        "newest entry %h after the abort, expected a full checkpoint of generation %0d",
        len > 0 ? sb_ent[cur][len-1] : 128'd0, g));
  redo_end("redo_abort_commit_check");
endtask

// -----------------------------------------------------------------------------
// redo_consol_merged_lost
// -----------------------------------------------------------------------------
// A bad interior node of the previous second, B of the merge into the current
// minute at the third commit (10.13.1)
task automatic t_redo_consol_merged_lost();
  int g, cur, len, a, b_first, b_last, m_first, e, c0, ints, bad;
  bit found, ok;
  logic [31:0] d0, addr, st;
  logic [127:0] hdr, z, sec;
  logic [31:0] c;
  logic [511:0] want [MCK_LINES];
  string name;
  name = "merged lost";
  if (CONSOLIDATOR_EN == 0) begin
    check(0, "redo_consol_merged_lost needs the consolidator");
    return;
  end
  redo_start_or_stop(RS_PAGES, RS_RATIO, 0, 0);
  for (int k = 0; k < 2; k++) begin
    redo_traffic(96, 6);
    rs_boundary($sformatf("boundary %0d", k + 1), g);
    wait_commits(k + 1, 400000, $sformatf("commit %0d", k + 1));
  end
  l2_idle();
  rs_quiet("after two commits");
  mram_check("after two commits", 1);
  cur = sb_cur;
  len = sb_len[cur];
  check(len == 2 && sb_ent[cur][0][2:1] == 2'd1 && sb_ent[cur][1][2:1] == 2'd0, $sformatf(
        "%s: chain of %0d entries, levels %0d and %0d, expected a minute and the newest second", name, len,
        sb_ent[cur][0][2:1], sb_ent[cur][1][2:1]));
  if (len != 2) finish_test();

  // Level-2 interior node of the newest second, which the next commit makes the previous one
  a = ent_arena(sb_ent[cur][1]);
  ints = ent_ints(sb_ent[cur][1]);
  b_first = int'(sb_ent[cur][1][31:16]);
  b_last = ent_last(sb_ent[cur][1]);
  m_first = int'(sb_ent[cur][0][31:16]);
  check(ints >= 3, $sformatf("%s: %0d interior nodes in the newest second", name, ints));

  // The merged entry gives no recovery point, so the full checker stays off
  // from here, and the decoder skips the corrupt second and the merged entry
  mck_check_older = 0;
  mck_on = 0;
  mck_bad_ent[0] = sb_ent[cur][1][47:16];
  mck_bad_ent[1] = {16'(b_last), 16'(m_first)};
  wait_cycles(2);
  sb_decode_both();
  u_mram.flip_bits(36'(node_addr(a, 0, ints - 1)) + 36'(urand(64) * 16), urand(96), 1);
  $display("%s: interior node %0d of arena %0d (generations %0d to %0d) corrupted", name, ints - 1, a, b_first,
           b_last);

  irq_clear_all();
  reg_write(R_ERRLOG_CLEAR, 0);
  cnt_read(CNT_COMMITS, c0);
  redo_traffic(96, 6);
  rs_boundary("boundary 3", g);
  wait_commits(c0 + 1, 400000, "commit 3");
  l2_idle();
  rs_quiet("after commit 3");
  find_event(EV_POINT_LOST, 3, 64, found, d0, addr);
  check(found, {name, ": no POINT_LOST (3)"});
  check(!found || addr == 0, $sformatf("%s: POINT_LOST (3) at address %h, expected 0", name, addr));
  irq_expect(IRQ_POINT_LOST, 1, name);
  reg_read(R_ERRLOG_STATUS, st);
  $display("%s: ERRLOG_STATUS %h after the merge", name, st);

  // Merged entry: A's first generation, B's last, root header CRC inverted
  sb_decode_both();
  cur = cn_newest();
  e = -1;
  if (cur >= 0)
    for (int i = 0; i < sb_len[cur]; i++)
      if (int'(sb_ent[cur][i][31:16]) == m_first && ent_last(sb_ent[cur][i]) == b_last) e = i;
  check(e >= 0, $sformatf("%s: no entry from generation %0d to %0d in the newest superblock", name, m_first,
        b_last));
  if (e >= 0) begin
    a = ent_arena(sb_ent[cur][e]);
    hdr = mbeat(hdr_addr(a, 0, 0));
    c = 32'hFFFF_FFFF;
    for (int k = 0; k < 64; k++) begin
      sec = mbeat(node_addr(a, 0, 0) + 30'(k * 16));
      c = crc32c_beat16(c, sec);
    end
    z = hdr;
    z[127:96] = 0;
    c = crc32c_beat16(c, z);
    check(hdr[127:96] == c, $sformatf("%s: root header CRC %h of the merged entry, inverted CRC %h", name,
          hdr[127:96], c));
  end

  // Full capture: the next checkpoint is full and holds the boundary image
  reg_read(R_REDO_STATUS, st);
  $display("%s: REDO_STATUS %h after the merge", name, st);
  l2_idle();
  cnt_read(CNT_COMMITS, c0);
  next_boundary("boundary after the merge", g);
  for (int j = 0; j < mr_p; j++) want[j] = u_ref.shadow[u_ref.line_index({prot_line(j), 6'd0})];
  checkpoint();
  wait_commits(c0 + 1, 400000, "full capture after the merge");
  rs_quiet("after the full capture");
  sb_decode_both();
  cur = cn_newest();
  e = -1;
  if (cur >= 0)
    for (int i = 0; i < sb_len[cur]; i++) if (ent_last(sb_ent[cur][i]) == g - 1) e = i;
  check(e >= 0, $sformatf("%s: no entry of generation %0d after the next commit", name, g - 1));
  if (e >= 0) begin
    check(sb_ent[cur][e][3], $sformatf("%s: checkpoint after the merge not full (%h)", name, sb_ent[cur][e]));
    chain_decode(cur, e, ok);
    check(ok && tr_count[cur][e] == mr_p, $sformatf("%s: full capture decodes %0b with %0d of %0d lines", name,
          ok, tr_count[cur][e], mr_p));
    bad = 0;
    for (int j = 0; j < mr_p; j++)
      if (tr_ptr[cur][e][j] == 0 || pool_line(tr_ptr[cur][e][j]) !== want[j]) bad++;
    check(bad == 0, $sformatf("%s: %0d lines of the full capture differ from the boundary", name, bad));
  end
  compare_dram(name);
  mck_bad_ent[0] = '1;
  mck_bad_ent[1] = '1;
  end_checks();
endtask

// -----------------------------------------------------------------------------
// restore_line_failed
// -----------------------------------------------------------------------------
// A pool line of the newest entry corrupted after the validate pass, once the
// apply pass has written its first line (10.12)
task automatic t_restore_line_failed();
  int cur, e, j, p, n, bad, newer, earlier;
  logic [31:0] st, iq;
  logic [511:0] got, old_line;
  string name;
  name = "line failed";
  rs_chain(2, 96);
  write_all_lines(1);
  l2_idle();
  cur = sb_cur;
  e = sb_len[cur] - 1;
  j = -1;
  for (int i = 0; i < mr_p; i++) if (tr_ptr[cur][e][i] != 0) j = i;
  check(e >= 1 && j >= 0, $sformatf("%s: chain of %0d entries, newest with no line", name, e + 1));
  if (e < 1 || j < 0) finish_test();
  p = tr_ptr[cur][e][j];

  rs_prepare(0, 1, name);
  check(rs_chosen == cur && rs_pick[cur] == e + 1, $sformatf("%s: slot %0d prefix %0d chosen, expected %0d and %0d",
        name, rs_chosen, rs_chosen >= 0 ? rs_pick[rs_chosen] : -1, cur, e + 1));
  rs_command(0, name);
  n = 0;
  while (u_mon.recov_writes == rs_recov0 && n < 200000) begin
    @(posedge clk);
    n++;
  end
  check(u_mon.recov_writes > rs_recov0, {name, ": the apply pass wrote nothing"});
  mck_bad_pool = p;
  u_mram.flip_bits(36'(mr_pool_base) + 36'(p * 64 + 32), 9, 1);
  $display("%s: pool line %0d of line %h corrupted after %0d apply writes", name, p, {prot_line(j), 6'd0},
           u_mon.recov_writes - rs_recov0);
  rs_wait_end(name);

  // Status, event and interrupt
  reg_read(R_RESTORE_STATUS, st);
  check(st[1:0] == 2'd3 && st[18:16] == 3'd2 && st[23:20] == 4'd0, $sformatf(
        "%s: RESTORE_STATUS %h, expected failed with detail 2 and position 0", name, st));
  rs_log_read();
  rs_expect_entry(RS_EV_FAILED, 2, {prot_line(j), 6'd0}, name);
  check(rs_log_count(RS_EV_DONE) == 0, {name, ": RESTORE_DONE after a failed line"});
  reg_read(R_IRQ_STATUS, iq);
  check(iq[RS_IRQ_FAILED] && !iq[RS_IRQ_DONE], $sformatf("%s: IRQ_STATUS %h", name, iq));
  check(quiesce_req !== 1'b1, {name, ": quiesce not released"});
  reg_expect(R_STATUS, 0, 32'h0000_0088, {name, ": STATUS.RESTORE and ROLLBACK"});
  check(sbw_n == rs_sbw0, $sformatf("%s: %0d superblock writes after a failed restore", name, sbw_n - rs_sbw0));

  // Entries are applied oldest first, so a line of the newest entry holds the
  // point or the copy written before it, and the failed line the copy before it
  bad = 0;
  newer = 0;
  earlier = 0;
  for (int i = 0; i < mr_p; i++) begin
    got = u_dram.peek_line({prot_line(i), 6'd0});
    old_line = rs_before[u_ref.line_index({prot_line(i), 6'd0})];
    for (int k = 0; k < e; k++) if (tr_ptr[cur][k][i] != 0) old_line = pool_line(tr_ptr[cur][k][i]);
    if (i == j) begin
      check(got === old_line, $sformatf("%s: the failed line %h holds %0s", name, {prot_line(j), 6'd0},
            got === pool_line(p) ? "the corrupt pool line" : got === rs_want[j] ? "the point" :
            "neither the point nor the copy before it"));
    end else if (tr_ptr[cur][e][i] != 0) begin
      if (got === rs_want[i]) newer++;
      else if (got === old_line) earlier++;
      else bad++;
    end else if (got !== rs_want[i]) begin
      bad++;
    end
  end
  $display("%s: of the newest entry's other lines %0d restored and %0d still at the copy before it", name,
           newer, earlier);
  check(bad == 0, $sformatf("%s: %0d lines hold neither the point nor the copy written before it", name, bad));
  bad = 0;
  for (int i = 0; i < DATA_LINES; i++)
    if (!u_ref.is_protected(DATA_BASE + 36'(i * 64)) && u_dram.peek_line(DATA_BASE + 36'(i * 64)) !== rs_before[i])
      bad++;
  check(bad == 0, $sformatf("%s: %0d unprotected lines changed", name, bad));

  // Superblocks untouched, then the model takes the memory as it stands
  mck_watch_hold = 0;
  wait_cycles(64);
  mram_check({name, ": after the failed restore"}, 1);
  u_ref.resync();
  redo_traffic(32, 0);
  l2_idle();
  compare_dram({name, ": writes after the failed restore"});
  mck_bad_pool = -1;
endtask

// -----------------------------------------------------------------------------
// Selection
// -----------------------------------------------------------------------------
initial begin
  test_names.push_back("rollback_in_checkpoint");
  test_names.push_back("redo_abort_overrun");
  test_names.push_back("redo_abort_commit_check");
  test_names.push_back("redo_consol_merged_lost");
  test_names.push_back("restore_line_failed");
end

initial begin : run_rollback_in_checkpoint
  wait (tests_go);
  if (test_name == "rollback_in_checkpoint") begin
    t_rollback_in_checkpoint();
    finish_test();
  end
end

initial begin : run_redo_abort_overrun
  wait (tests_go);
  if (test_name == "redo_abort_overrun") begin
    t_redo_abort_overrun();
    finish_test();
  end
end

initial begin : run_redo_abort_commit_check
  wait (tests_go);
  if (test_name == "redo_abort_commit_check") begin
    t_redo_abort_commit_check();
    finish_test();
  end
end

initial begin : run_redo_consol_merged_lost
  wait (tests_go);
  if (test_name == "redo_consol_merged_lost") begin
    t_redo_consol_merged_lost();
    finish_test();
  end
end

initial begin : run_restore_line_failed
  wait (tests_go);
  if (test_name == "restore_line_failed") begin
    t_restore_line_failed();
    finish_test();
  end
end
