// =============================================================================
// cases_pool_restore.svh : pool accounts across restores that meet returns
// =============================================================================

localparam int PA_POOL = 10 * RS_PAGES * 64 + 1;
localparam int PA_AFTER = 3;
localparam int PA_LIMIT = 400000;
localparam int PA_CASES = 4;
localparam int PA_SHOW = 4;

// -----------------------------------------------------------------------------
// Ring writes at the MRAM port
// -----------------------------------------------------------------------------
int     pa_ring_aw;
longint pa_ring_cycle;
int     pa_ring_sbw;

initial begin
  pa_ring_aw = 0;
  pa_ring_cycle = -1;
  pa_ring_sbw = 0;
end

// Superblock AWs issued before the newest ring-line AW
always @(posedge clk) begin
  if (rst_n && REDO_EN != 0 && mr_p != 0 && m_awvalid && m_awready_dut && m_awaddr >= mr_ring_base &&
      m_awaddr < mr_ring_base + 30'(ring_lines() * 64)) begin
    pa_ring_aw++;
    pa_ring_cycle = cycle;
    pa_ring_sbw = sbw_n;
  end
end

// -----------------------------------------------------------------------------
// Pool audit
// -----------------------------------------------------------------------------
int    pa_free       [MCK_POOL];
int    pa_refs       [MCK_POOL];
bit    pa_back       [MCK_POOL];
string pa_back_name;
int    pa_slow;

string pa_case_name  [PA_CASES];
string pa_case_label [PA_CASES];
int    pa_case_lost  [PA_CASES];
int    pa_case_back  [PA_CASES];
int    pa_case_twice [PA_CASES];
int    pa_case_n;

task automatic pa_back_clear(input string name);
  for (int i = 0; i < MCK_POOL; i++) pa_back[i] = 0;
  pa_back_name = name;
endtask

// Pointers of entries first to last of the current slot, right after mram_check
task automatic pa_back_entries(input int first, input int last);
  for (int e = first; e <= last && e < sb_len[sb_cur]; e++)
  for (int j = 0; j < mr_p; j++) if (tr_ptr[sb_cur][e][j] != 0) pa_back[tr_ptr[sb_cur][e][j]] = 1;
endtask

// Every pool line once: free from the head to the tail of the current slot,
// or in a valid leaf entry of its chain. Runs right after mram_check, whose
// decode it reads. A ring line that fails its check keeps its pointers out
// of the free count, because the allocator skips it.
task automatic pa_count(input string what, output int lost, output int back, output int twice);
  logic [31:0] p;
  logic [511:0] d;
  int cur, k, last_k, n, w, t, places, refs, bad_lines, shown;
  bit line_ok;
  lost = 0;
  back = 0;
  twice = 0;
  cur = sb_cur;
  if (cur < 0) begin
    fail({what, ": no current superblock to audit"});
    lost = -1;
    return;
  end
  for (int i = 0; i < mr_pool_lines; i++) begin
    pa_free[i] = 0;
    pa_refs[i] = 0;
  end

  // Free places
  p = sb_head[cur];
  n = 0;
  last_k = -1;
  line_ok = 0;
  places = 0;
  bad_lines = 0;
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
      pa_free[w]++;
      places++;
    end
    p = pos_next(p);
    n++;
  end
  check(n <= ring_lines() * 15, $sformatf("%s: tail of slot %0d not reached from its head", what, cur));
  check(bad_lines == 0, $sformatf("%s: %0d ring lines before the tail fail their check", what, bad_lines));

  // References
  refs = 0;
  for (int e = 0; e < sb_len[cur] && e < MCK_CHAIN; e++)
  for (int j = 0; j < mr_p; j++)
  if (tr_ptr[cur][e][j] != 0) begin
    pa_refs[tr_ptr[cur][e][j]]++;
    refs++;
  end

  // Exactly once
  shown = 0;
  for (int i = 1; i < mr_pool_lines; i++) begin
    t = pa_free[i] + pa_refs[i];
    if (t == 0) begin
      lost++;
      if (pa_back[i]) back++;
    end else if (t > 1) begin
      twice++;
    end
    if (t != 1 && shown < PA_SHOW) begin
      string origin;
      origin = "other";
      if (pa_back[i]) origin = pa_back_name;
      $display("[%0d] %s: pool line %0d free %0d times and referenced %0d times (%s)", cycle, what, i,
               pa_free[i], pa_refs[i], origin);
      shown++;
    end
  end
  $display("[%0d] %s: slot %0d seq %0d, %0d free places and %0d references for %0d pool lines, %0d lost (%0d %s), %0d twice",
           cycle, what, cur, sb_seq[cur], places, refs, mr_pool_lines - 1, lost, back, pa_back_name, twice);
  check(lost == 0 && twice == 0, $sformatf("%s: %0d pool lines lost (%0d %s) and %0d held twice", what, lost,
        back, pa_back_name, twice));
endtask

// Audit at a quiet point, kept for the summary
task automatic pa_audit(input string what);
  int lost, back, twice;
  l2_idle();
  wait_redo_quiet(PA_LIMIT, what);
  rs_quiet(what);
  mram_check({what, ": audit"}, 1);
  pa_count({what, ": audit"}, lost, back, twice);
  if (pa_case_n < PA_CASES) begin
    pa_case_name[pa_case_n] = what;
    pa_case_label[pa_case_n] = pa_back_name;
    pa_case_lost[pa_case_n] = lost;
    pa_case_back[pa_case_n] = back;
    pa_case_twice[pa_case_n] = twice;
    pa_case_n++;
  end
endtask

// -----------------------------------------------------------------------------
// Shared steps
// -----------------------------------------------------------------------------
// Fresh start, stopping a running engine first
task automatic pa_restart(input int ratio, input string what);
  int e0;
  if (u_ref.enabled) begin
    l2_idle();
    wait_redo_quiet(PA_LIMIT, what);
    rs_quiet(what);
    reg_write(R_CTRL, 32'd0);
    u_ref.stopped();
    wait_redo_quiet(PA_LIMIT, what);
  end
  u_mram.set_timing(10, 10, 0, 0);
  sbw_rs_first = -1;
  e0 = errors;
  redo_start(RS_PAGES, ratio, PA_POOL, 0);
  if (errors != e0) finish_test();
  reg_write(R_ERRLOG_CLEAR, 0);
  irq_clear_all();
  $display("[%0d] %s: started with REDO_RATIO %0d and %0d pool lines", cycle, what, ratio, mr_pool_lines);
endtask

// Commits, each of a boundary after writes to every protected line
task automatic pa_full_commits(input int n, input string what);
  int c0, taken;
  for (int k = 0; k < n; k++) begin
    cnt_read(CNT_COMMITS, c0);
    write_all_lines(1);
    l2_idle();
    cr_commit_within(c0, 4, 0, $sformatf("%s, commit %0d", what, k + 1), taken);
  end
endtask

// Commits of random traffic after a restore
task automatic pa_more_commits(input string what);
  int c0, taken;
  for (int k = 0; k < PA_AFTER; k++) begin
    cnt_read(CNT_COMMITS, c0);
    redo_traffic(96, 4);
    l2_idle();
    cr_commit_within(c0, 4, 0, $sformatf("%s, commit %0d after the restore", what, k + 1), taken);
  end
endtask

// Until the quiesce that follows fall0 has been released
task automatic pa_wait_release(input longint fall0, input string what);
  int n;
  n = 0;
  while (!(q_fall_cycle != fall0 && quiesce_req !== 1'b1) && n < RS_WAIT) begin
    @(posedge clk);
    n++;
  end
  check(q_fall_cycle != fall0, $sformatf("%s: no quiesce released within %0d cycles", what, RS_WAIT));
  if (q_fall_cycle == fall0) finish_test();
endtask

// Protected lines at the expected point, every other line unchanged
task automatic pa_memory_check(input string what);
  int bad;
  bad = 0;
  for (int j = 0; j < mr_p; j++) if (u_dram.peek_line({prot_line(j), 6'd0}) !== rs_want[j]) bad++;
  check(bad == 0, $sformatf("%s: %0d protected lines differ from the recovery point", what, bad));
  bad = 0;
  for (int i = 0; i < DATA_LINES; i++)
  if (!u_ref.is_protected(DATA_BASE + 36'(i * 64)) && u_dram.peek_line(DATA_BASE + 36'(i * 64)) !== rs_before[i])
    bad++;
  check(bad == 0, $sformatf("%s: %0d unprotected lines changed", what, bad));
endtask

// =============================================================================
// Failed restore during the returns of an apply or a merge
// =============================================================================
// Boundaries with every line written until a step of a commit writes a ring
// line (the apply of entry 0 without the consolidator, the first merge with
// it). CMD.RESTORE of position 7 follows a random one of the first three
// ring writes, before the superblock that publishes them.
task automatic pa_case_step(input string what);
  int ring0, n0, mark, fire_sbw, skip, n, quiet, rounds, gen0, e0;
  longint cmd_done;
  bit fired;
  logic [31:0] iq;
  string kind;
  kind = CONSOLIDATOR_EN != 0 ? "merge" : "apply";
  e0 = errors;
  pa_restart(1, what);
  fired = 0;
  rounds = 0;
  fire_sbw = -1;
  cmd_done = -1;
  while (!fired && rounds < 8 && errors == e0) begin
    write_all_lines(1);
    l2_idle();
    wait_redo_quiet(PA_LIMIT, what);
    rs_quiet(what);
    mram_check($sformatf("%s: before boundary %0d", what, rounds + 1), rounds > 0);
    pa_back_clear(CONSOLIDATOR_EN != 0 ? "held by the chain before the merge" : "of entry 0");
    if (sb_len[sb_cur] > 0) pa_back_entries(0, CONSOLIDATOR_EN != 0 ? sb_len[sb_cur] - 1 : 0);
    irq_clear_all();
    reg_write(R_ERRLOG_CLEAR, 0);
    reg_write(R_PROG_ERR, 0);
    n0 = sbw_n;
    ring0 = pa_ring_aw;
    skip = urand(3);
    u_mram.set_timing(pa_slow, pa_slow, 0, 0);
    next_boundary($sformatf("%s: boundary %0d", what, rounds + 1), gen0);

    // Ring writes after the commit superblock, and after the mark for an apply
    n = 0;
    quiet = 0;
    while (!fired && n < PA_LIMIT && quiet < 3000) begin
      mark = marked_since(n0);
      if (pa_ring_aw > ring0 + skip && pa_ring_sbw > n0 && (CONSOLIDATOR_EN != 0 || (mark >= 0 && pa_ring_sbw > mark)))
      begin
        check(sbw_n == pa_ring_sbw, $sformatf("%s: the %s superblock was issued before the ring write was seen", what,
              kind));
        fire_sbw = sbw_n;
        rs_chosen = -1;
        rs_pos = 7;
        rs_seen_status = 0;
        reg_write(R_CMD, 32'h4 | (32'd7 << 12));
        cmd_done = cycle;
        fired = 1;
        $display("[%0d] %s: CMD.RESTORE of position 7 after ring write %0d of the %s at cycle %0d, MRAM latency %0d",
                 cycle, what, pa_ring_aw - ring0, kind, pa_ring_cycle, pa_slow);
      end else begin
        @(posedge clk);
        n++;
        quiet = mp_wr_open == 0 && mp_rd_open == 0 && sbw_n > n0 ? quiet + 1 : 0;
      end
    end
    if (!fired) u_mram.set_timing(10, 10, 0, 0);
    rounds++;
  end
  check(fired, $sformatf("%s: no %s wrote a ring line in %0d boundaries", what, kind, rounds));
  if (!fired) return;

  // Failed restore, with the returns not yet published at the command
  rs_wait_end(what);
  if (sbw_n > fire_sbw)
    check(sbw_cycle[fire_sbw%MCK_SBLOG] > cmd_done, $sformatf(
          "%s: the %s superblock AW at cycle %0d came before the command ended at %0d", what, kind,
          sbw_cycle[fire_sbw%MCK_SBLOG], cmd_done));
  $display("[%0d] %s: restore ended, %0d superblock writes since the command, the first at cycle %0d", cycle, what,
           sbw_n - fire_sbw, sbw_n > fire_sbw ? sbw_cycle[fire_sbw%MCK_SBLOG] : -1);
  u_mram.set_timing(10, 10, 0, 0);
  rs_status_check(what);
  rs_log_read();
  rs_expect_entry(RS_EV_FAILED, 1, 0, what);
  check(rs_log_count(RS_EV_DONE) == 0, {what, ": RESTORE_DONE without a recovery point"});
  reg_read(R_IRQ_STATUS, iq);
  check(iq[RS_IRQ_FAILED] && !iq[RS_IRQ_DONE], $sformatf("%s: IRQ_STATUS %h", what, iq));
  reg_expect(R_CTRL, 1, 32'h1, {what, ": CTRL.ENABLE"});
  compare_dram({what, ": after the failed restore"});

  // Checkpoints go on from the newest superblock
  wait_redo_quiet(PA_LIMIT, what);
  rs_quiet(what);
  mram_check({what, ": after the failed restore"}, 1);
  gen0 = newest_gen();
  pa_more_commits(what);
  pa_audit(what);
  check(newest_gen() > gen0, $sformatf("%s: newest entry %0d, %0d before the commits", what, newest_gen(), gen0));
  if (CONSOLIDATOR_EN == 0)
    check(sb_bvalid[sb_cur] && !sb_mark[sb_cur], $sformatf("%s: base valid %0b and mark %0b after the commits",
          what, sb_bvalid[sb_cur], sb_mark[sb_cur]));
endtask

// =============================================================================
// Second restore during the returns of a first one
// =============================================================================
// Four commits with every line written, a restore that keeps entry 0 alone,
// then CMD.RESTORE of position 0 (second_ok) or 7 after a random one of the
// first three ring writes of the returns, before the two return superblocks.
task automatic pa_case_return(input bit second_ok, input string what);
  int p1, p2, pick1, ring0, skip, fire_sbw, n, first_done;
  longint fall0, cmd_done, seq1;
  logic [31:0] d, iq;
  pa_restart(1, what);
  pa_full_commits(4, what);
  l2_idle();
  wait_redo_quiet(PA_LIMIT, what);
  rs_quiet(what);
  mram_check({what, ": before the first restore"}, 1);
  p1 = sb_len[sb_cur] - 1;

  // First restore, keeping entry 0
  rs_prepare(p1, 1, {what, ": first restore"});
  check(rs_chosen >= 0 && rs_pick[rs_chosen] == 1 && rs_back_n > 0, $sformatf(
        "%s: position %0d takes %0d entries and returns %0d lines", what, p1, rs_chosen >= 0 ? rs_pick[rs_chosen] : -1,
        rs_back_n));
  if (rs_chosen < 0) return;
  pick1 = rs_pick[rs_chosen];
  seq1 = rs_seq[rs_chosen];
  pa_back_clear("of the dropped entries");
  for (int q = 1; q < mr_pool_lines; q++) pa_back[q] = rs_back[q] && !rs_keep[q];
  fall0 = q_fall_cycle;
  rs_command(p1, {what, ": first restore"});

  // The returns can start at the second restore superblock, ahead of the
  // release, so MRAM slows down from its AW to keep them running past it
  n = 0;
  while (sbw_n < rs_sbw0 + 2 && n < RS_WAIT) begin
    @(posedge clk);
    n++;
  end
  u_mram.set_timing(pa_slow, pa_slow, 0, 0);
  pa_wait_release(fall0, {what, ": first restore"});
  check(sbw_n >= rs_sbw0 + 2, $sformatf("%s: %0d superblock writes by the first restore", what, sbw_n - rs_sbw0));

  // Second command after a ring write of the returns
  ring0 = pa_ring_aw;
  skip = urand(3);
  n = 0;
  while (pa_ring_aw <= ring0 + skip && sbw_n <= rs_sbw0 + 2 && n < PA_LIMIT) begin
    @(posedge clk);
    n++;
  end
  check(pa_ring_aw > ring0 + skip && sbw_n == rs_sbw0 + 2, $sformatf(
        "%s: %0d ring writes and %0d superblock writes after the first restore's two", what, pa_ring_aw - ring0,
        sbw_n - rs_sbw0 - 2));
  p2 = second_ok ? 0 : 7;
  fire_sbw = sbw_n;
  fall0 = q_fall_cycle;
  rs_pos = p2;
  rs_seen_status = 0;
  reg_write(R_CMD, 32'h4 | (32'(p2) << 12));
  cmd_done = cycle;
  $display("[%0d] %s: CMD.RESTORE of position %0d after return ring write %0d, MRAM latency %0d", cycle, what, p2,
           pa_ring_aw - ring0, pa_slow);
  pa_wait_release(fall0, {what, ": second restore"});
  wait_cycles(16);
  u_mram.set_timing(10, 10, 0, 0);
  reg_read(R_PROG_ERR, d);
  check(d[7:0] == 0, $sformatf("%s: second CMD.RESTORE refused with PROG_ERR %0d", what, d[7:0]));
  if (sbw_n > fire_sbw)
    check(sbw_cycle[fire_sbw%MCK_SBLOG] > cmd_done, $sformatf(
          "%s: a superblock AW at cycle %0d came before the second command ended at %0d", what,
          sbw_cycle[fire_sbw%MCK_SBLOG], cmd_done));

  // Both outcomes
  rs_quiet({what, ": after the second restore"});
  rs_log_read();
  reg_read(R_IRQ_STATUS, iq);
  first_done = -1;
  for (int i = 0; i < rs_log_n && first_done < 0; i++) if (int'(rs_log_d0[i][7:0]) == RS_EV_DONE) first_done = i;
  check(first_done >= 0 && int'(rs_log_d0[first_done][31:16]) == pick1 &&
        {rs_log_d3[first_done][3:0], rs_log_d2[first_done]} == 36'(seq1), $sformatf(
        "%s: first RESTORE_DONE missing or not for prefix %0d of sequence %0d", what, pick1, seq1));
  reg_read(R_RESTORE_STATUS, d);
  if (second_ok) begin
    check(rs_log_count(RS_EV_DONE) == 2 && rs_log_count(RS_EV_FAILED) == 0, $sformatf(
          "%s: %0d RESTORE_DONE and %0d RESTORE_FAILED entries, expected 2 and 0", what, rs_log_count(RS_EV_DONE),
          rs_log_count(RS_EV_FAILED)));
    if (rs_log_count(RS_EV_DONE) == 2)
      check(int'(rs_log_d0[rs_log_find(RS_EV_DONE)][31:16]) == pick1, $sformatf(
            "%s: second RESTORE_DONE with prefix %0d, the restored chain holds %0d", what,
            rs_log_d0[rs_log_find(RS_EV_DONE)][31:16], pick1));
    check(iq[RS_IRQ_DONE] && !iq[RS_IRQ_FAILED], $sformatf("%s: IRQ_STATUS %h", what, iq));
    check(d[1:0] == 2'd2 && int'(d[5:3]) == pick1 && d[23:20] == 4'd0, $sformatf(
          "%s: RESTORE_STATUS %h, expected done with prefix %0d and position 0", what, d, pick1));
  end else begin
    check(rs_log_count(RS_EV_DONE) == 1, $sformatf("%s: %0d RESTORE_DONE entries, expected 1", what,
          rs_log_count(RS_EV_DONE)));
    rs_expect_entry(RS_EV_FAILED, 1, 0, what);
    check(iq[RS_IRQ_DONE] && iq[RS_IRQ_FAILED], $sformatf("%s: IRQ_STATUS %h", what, iq));
    check((d & 32'h00F7_0003) == 32'h0071_0003, $sformatf(
          "%s: RESTORE_STATUS %h, expected failed with detail 1 and position 7", what, d));
  end
  reg_expect(R_CTRL, 1, 32'h1, {what, ": CTRL.ENABLE"});
  reg_expect(R_STATUS, 32'h0000_0001, 32'h0000_00FF, {what, ": STATUS"});
  pa_memory_check(what);

  // Commits from the restored chain
  sbw_rs_first = -1;
  mram_check({what, ": after the second restore"}, 1);
  rs_adopt();
  pa_more_commits(what);
  pa_audit(what);
endtask

// =============================================================================
// Restore escalated from a rollback that dropped T(g)
// =============================================================================
// REDO_RATIO 4, a full capture and a second commit T(g). Two advances into
// g+1 a depth-4 rollback reaches the last interval of g, so the engine writes
// the drop superblock to both slots, and a corrupt record of the newest
// interval then escalates to a restore of position 0 before T(g) is folded.
task automatic pa_case_drop(input string what);
  int g, len0, pick, n0, n, e0;
  logic [31:0] st;
  logic [35:0] rec;
  logic [127:0] ent0[MCK_CHAIN];
  bit found, ok;
  logic [31:0] d0, addr;
  e0 = errors;
  pa_restart(4, what);
  write_all_lines(1);
  l2_idle();
  next_boundary({what, ": first boundary"}, g);
  wait_commits(1, PA_LIMIT, {what, ": full capture"});
  for (int i = 0; i < 128; i++) write_rand_line(i % 16, {prot_line(urand(mr_p)), 6'd0});
  l2_idle();
  next_boundary({what, ": boundary into g+1"}, g);
  wait_commits(2, PA_LIMIT, {what, ": commit of T(g)"});
  for (int i = 0; i < 32; i++) write_rand_line(i % 16, {prot_line(urand(mr_p)), 6'd0});
  l2_idle();
  wait_redo_quiet(PA_LIMIT, what);
  rs_quiet(what);

  // T(g) is the newest entry, and the rollback reaches into g
  mram_check({what, ": before the rollback"}, 1);
  len0 = sb_len[sb_cur];
  check(newest_gen() == g - 1 && len0 >= 2, $sformatf("%s: newest entry %0d in a chain of %0d, expected %0d", what,
        newest_gen(), len0, g - 1));
  for (int e = 0; e < MCK_CHAIN; e++) ent0[e] = sb_ent[sb_cur][e];
  pa_back_clear("of T(g)");
  pa_back_entries(len0 - 1, len0 - 1);
  wait_gen_told(what);
  reg_read(R_STATUS, st);
  check(int'(st[11:8]) >= 4 && int'(st[22:16]) + 1 < 4, $sformatf(
        "%s: STATUS %h, depth 4 does not reach the last interval of g", what, st));
  if (errors != e0) return;

  // One bit of a record of the newest interval
  pick = u_mon.h_n - 1 - urand(8);
  rec = u_mon.h_pos[pick%8192];
  check(u_mon.h_gin[pick%8192] == u_ref.cur_gin, {what, ": record picked outside the newest interval"});
  u_dram.flip_bits(rec, 128 + urand(512), 1);

  // Rollback of depth 4, expected to stop on the record
  rs_prepare(0, 1, what);
  sbw_rs_first = -1;
  n0 = sbw_n;
  u_ref.rb_depth = 4;
  u_ref.rb_expect_fail = 1;
  reg_write(R_CMD, 32'h402);
  n = 0;
  while (!(sbw_n >= n0 + 2 && sbw_resp[(n0+1)%MCK_SBLOG] >= 0) && n < PA_LIMIT) begin
    @(posedge clk);
    n++;
  end
  check(sbw_n >= n0 + 2, $sformatf("%s: %0d superblock writes after the rollback command", what, sbw_n - n0));
  if (errors != e0) finish_test();

  // Drop superblocks in both slots, then the choice the restore must make from them
  for (int k = n0; k < n0 + 2; k++) begin
    rs_call(RS_DO_SB, 4, -1 - k, what);
    ok = rs_ok[4] && sbw_resp[k%MCK_SBLOG] == 0 && rs_len[4] == len0 - 1;
    for (int e = 0; e < len0 - 1; e++) if (rs_ent[4][e] != ent0[e]) ok = 0;
    check(ok, $sformatf("%s: superblock %0d after the rollback: valid %0b response %0d chain %0d, expected %0d without T(g)",
          what, k - n0 + 1, rs_ok[4], sbw_resp[k%MCK_SBLOG], rs_len[4], len0 - 1));
  end
  check(sbw_slot[n0%MCK_SBLOG] != sbw_slot[(n0+1)%MCK_SBLOG], {what, ": drop superblocks in one slot"});
  rs_call(RS_DO_EVAL, 0, 0, {what, ": after the drop"});
  rs_seq_top = 0;
  for (int s = 0; s < 2; s++) if (rs_valid[s] && rs_seq[s] > rs_seq_top) rs_seq_top = rs_seq[s];
  sbw_rs_first = sbw_n;
  sbw_rs_slot = 1 - rs_chosen;
  sbw_rs_seq = rs_seq_top + 1;
  rs_sbw0 = sbw_n;
  check(rs_chosen >= 0 && rs_pick[rs_chosen] == len0 - 1, $sformatf(
        "%s: position 0 of the drop superblocks takes %0d entries, expected %0d", what,
        rs_chosen >= 0 ? rs_pick[rs_chosen] : -1, len0 - 1));

  // Escalated restore
  rs_finish(what, -1);
  find_event(EV_RECORD_BAD, -1, 64, found, d0, addr);
  check(found && d0[16] && addr == rec[31:0], $sformatf("%s: RECORD_BAD %0b detail %h at %h, record at %h", what,
        found, d0[31:16], addr, rec));
  expect_event(EV_ROLLBACK_ESCALATE, -1, what);
  expect_no_event(EV_ROLLBACK_DONE, what);
  irq_expect(IRQ_ROLLBACK_FAILED, 1, what);
  pa_more_commits(what);
  pa_audit(what);
endtask

// =============================================================================
// pool_restore_audit
// =============================================================================
task automatic t_pool_restore_audit();
  int bad;
  pa_case_n = 0;
  pa_slow = 100 + urand(101);
  pa_case_step(CONSOLIDATOR_EN != 0 ? "failed restore in a merge" : "failed restore in an apply");
  pa_case_return(1, "restore in the returns of a restore");
  pa_case_return(0, "failed restore in the returns of a restore");
  pa_case_drop("restore after a drop");

  // Summary
  bad = 0;
  for (int i = 0; i < pa_case_n; i++) begin
    $display("pool_restore_audit: %s: %0d lost (%0d of them %s), %0d twice", pa_case_name[i], pa_case_lost[i],
             pa_case_back[i], pa_case_label[i], pa_case_twice[i]);
    if (pa_case_lost[i] != 0 || pa_case_twice[i] != 0) bad++;
  end
  check(pa_case_n == PA_CASES, $sformatf("%0d of %0d audits ran", pa_case_n, PA_CASES));
  $display("pool_restore_audit: %0d of %0d audits failed", bad, pa_case_n);
  redo_end("pool_restore_audit");
endtask

// -----------------------------------------------------------------------------
// Registration
// -----------------------------------------------------------------------------
initial begin
  test_names.push_back("pool_restore_audit");
end

initial begin : run_pool_restore_audit
  wait (tests_go);
  if (test_name == "pool_restore_audit") begin
    t_pool_restore_audit();
    finish_test();
  end
end
