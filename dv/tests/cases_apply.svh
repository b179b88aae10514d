// =============================================================================
// cases_apply.svh : read errors during a base apply
// =============================================================================

localparam int AR_PAGES = 4;
localparam int AR_LEAF_LINES = 64;

// Protected lines whose apply source cannot be read, and those logged
bit ar_lost [MCK_LINES];
bit ar_seen [MCK_LINES];
int ar_ptr  [MCK_LINES];

// Writes to lines the apply did not lose, then a boundary and its commit
task automatic ar_commit(input int lines, input string what);
  int g, c, j;
  cnt_read(CNT_COMMITS, c);
  for (int i = 0; i < lines; i++) begin
    j = urand(mr_p);
    while (ar_lost[j]) j = (j + 1) % mr_p;
    write_rand_line(i % 16, {prot_line(j), 6'd0});
  end
  next_boundary(what, g);
  wait_commits(c + 1, 200000, what);
endtask

// Serial number of the newest log entry, -1 when the log is empty
task automatic ar_serial(output int s);
  logic [31:0] st, d3;
  s = -1;
  reg_read(R_ERRLOG_STATUS, st);
  if (st[6:0] == 0) return;
  reg_write(R_ERRLOG_INDEX, 32'((int'(st[13:8]) - 1 + 64) % 64));
  reg_read(R_ERRLOG_DATA0 + 12'hC, d3);
  s = int'(d3[31:16]);
endtask

// Entries after serial s0: logged in all, still held, POINT_LOST (1) of a lost
// line held (each line once), and held entries other than those and one
// REDO_COMMIT and one BASE_APPLIED
task automatic ar_log_since(input int s0, output int total, output int held, output int pl, output int odd,
                            output logic [31:0] st);
  logic [31:0] d0, d2, d3;
  logic [35:0] a;
  int j, newest, sn, commits, applied;
  commits = 0;
  applied = 0;
  total = 0;
  held = 0;
  pl = 0;
  odd = 0;
  for (int k = 0; k < MCK_LINES; k++) ar_seen[k] = 0;
  reg_read(R_ERRLOG_STATUS, st);
  ar_serial(newest);
  total = (newest - s0 + 65536) % 65536;
  for (int i = 1; i <= int'(st[6:0]) && i <= total; i++) begin
    reg_write(R_ERRLOG_INDEX, 32'((int'(st[13:8]) - i + 64) % 64));
    reg_read(R_ERRLOG_DATA0, d0);
    reg_read(R_ERRLOG_DATA0 + 12'h8, d2);
    reg_read(R_ERRLOG_DATA0 + 12'hC, d3);
    sn = int'(d3[31:16]);
    if (sn != (newest - i + 1 + 65536) % 65536) begin
      odd++;
      fail($sformatf("log entry %0d back from the newest has serial %0d, newest %0d", i, sn, newest));
      continue;
    end
    held++;
    a = {d3[3:0], d2};
    j = prot_index(a[35:6]);
    if (int'(d0[7:0]) == EV_REDO_COMMIT && commits == 0) begin
      commits++;
      continue;
    end
    if (int'(d0[7:0]) == EV_BASE_APPLIED && applied == 0) begin
      applied++;
      continue;
    end
    if (int'(d0[7:0]) == EV_POINT_LOST && int'(d0[31:16]) == 1 && a[5:0] == 0 && j >= 0 && ar_lost[j] &&
        !ar_seen[j]) begin
      ar_seen[j] = 1;
      pl++;
      continue;
    end
    odd++;
    if (odd <= 3)
      fail($sformatf("entry code %0h detail %0d address %h after the fifth boundary", d0[7:0], d0[31:16], a));
  end
endtask

// -----------------------------------------------------------------------------
// apply_read_err
// -----------------------------------------------------------------------------
// The first apply meets SLVERR on the reads of one pool line of entry 0, or
// with +APPLY_ERR_LEAF on the reads of one leaf of entry 0. The lines are
// folded and logged, and the redo path goes on.
task automatic t_apply_read_err();
  bit leaf, found;
  int j, p, arena, lf, lost, gen0, n0, mark, a0, c0, errb0, rd0, n, det, held, odd, s0, total, pl;
  logic [127:0] hdr;
  logic [29:0] lo, hi, line;
  logic [35:0] addr;
  logic [31:0] d0, st;
  string name;

  leaf = $test$plusargs("APPLY_ERR_LEAF");
  name = leaf ? "unreadable leaf" : "unreadable line";
  redo_start_or_stop(AR_PAGES, 1, 0, 0);
  for (int k = 0; k < MCK_LINES; k++) ar_lost[k] = 0;

  // Chain of four, entry 0 the full capture of the start
  commits_to(4, 32);
  l2_idle();
  wait_redo_quiet(200000, "four entries");
  mram_check("four entries", 1);
  check(sb_len[sb_cur] == 4 && !sb_bvalid[sb_cur] && sb_ent[sb_cur][0][3], $sformatf(
        "chain %0d, base %0b, entry 0 full %0b before the fifth", sb_len[sb_cur], sb_bvalid[sb_cur],
        sb_ent[sb_cur][0][3]));
  if (errors != 0) return;
  gen0 = ent_last(sb_ent[sb_cur][0]);

  // Source that answers reads with SLVERR
  if (!leaf) begin
    j = urand(mr_p);
    p = tr_ptr[sb_cur][0][j];
    check(p != 0, $sformatf("%s: entry 0 does not hold line %0d", name, j));
    lo = mr_pool_base + 30'(p * 64);
    hi = lo + 30'd64;
    ar_lost[j] = 1;
  end else begin
    arena = ent_arena(sb_ent[sb_cur][0]);
    lf = 1 + urand(ent_leaves(sb_ent[sb_cur][0]) - 1);
    hdr = mbeat(hdr_addr(arena, 1, lf));
    lo = node_addr(arena, 1, lf);
    hi = lo + 30'd512;
    for (int k = 0; k < mr_p; k++) begin
      line = prot_line(k);
      if (line[29:6] == hdr[31:8]) ar_lost[k] = 1;
    end
  end
  lost = 0;
  for (int k = 0; k < mr_p; k++) begin
    ar_ptr[k] = tr_ptr[sb_cur][0][k];
    mck_lost[k] = ar_lost[k];
    if (ar_lost[k]) lost++;
  end

  // Step 3 returns no pointer below a leaf it cannot read (10.7)
  if (leaf)
    for (int k = 0; k < mr_p; k++) if (ar_lost[k]) fr_lost[ar_ptr[k]] = 1;
  check(lost == (leaf ? AR_LEAF_LINES : 1), $sformatf("%s: %0d lines under the source", name, lost));
  $display("[%0d] %s: reads of %h to %h fail, %0d lines lost", cycle, name, lo, hi, lost);
  u_mram.add_err_range(0, -1, 36'(lo), 36'(hi), 0, 32'h7FFF_FFFF, 0);

  // Fifth commit and its apply
  ar_serial(s0);
  check(s0 >= 0, {name, ": error log empty before the fifth boundary"});
  irq_clear_all();
  cnt_read(CNT_REDO_ABORTS, a0);
  cnt_read(CNT_COMMITS, c0);
  errb0 = mp_err_b;
  rd0 = u_mram.n_err_reads;
  n0 = sbw_n;
  ar_commit(32, "fifth commit");
  found = 0;
  for (int t = 0; t < 400 && !found; t++) begin
    find_event(EV_BASE_APPLIED, -1, 64, found, d0, addr);
    if (!found) wait_cycles(500);
  end
  l2_idle();
  wait_redo_quiet(200000, {name, ": apply"});
  u_mram.clear_rules();

  // Only source reads failed, so the pool check stays strict
  fr_rd_errs_seen = u_mram.n_err_reads;
  n = u_mram.n_err_reads - rd0;
  $display("[%0d] %s: %0d read error responses in the apply", cycle, name, n);
  check(n > 0, {name, ": no read took the error"});

  // No abort (10.7)
  cr_count(EV_REDO_ABORT, -1, n);
  cr_find(EV_REDO_ABORT, -1, found, det, addr);
  check(n == 0, $sformatf("%s: %0d REDO_ABORT entries, newest with detail %0d", name, n, det));
  expect_counter(CNT_REDO_ABORTS, a0, {name, ": abort counter"});
  irq_expect(IRQ_REDO_ABORT, 0, name);
  check(mp_err_b == errb0, $sformatf("%s: %0d MRAM write error responses", name, mp_err_b - errb0));
  if (errors != 0) return;

  // The apply's superblocks (10.7 steps 1 and 3)
  find_event(EV_BASE_APPLIED, -1, 64, found, d0, addr);
  check(found && int'(d0[31:16]) == gen0, $sformatf("%s: BASE_APPLIED %0s with generation %0d, entry 0 had %0d",
        name, found ? "logged" : "missing", d0[31:16], gen0));
  mark = marked_since(n0);
  check(mark >= 0, {name, ": no superblock with the apply mark"});
  mram_check({name, ": after the apply"}, 1);
  check(sb_bvalid[sb_cur] && sb_bgen[sb_cur] == gen0 && sb_len[sb_cur] == 4 && !sb_mark[sb_cur], $sformatf(
        "%s: superblock after the apply: base %0b generation %0d chain %0d mark %0b", name, sb_bvalid[sb_cur],
        sb_bgen[sb_cur], sb_len[sb_cur], sb_mark[sb_cur]));
  expect_redo_regs({name, ": after the apply"});

  // Pool lines of the lost lines: returned from a readable leaf, kept from an unreadable one
  n = 0;
  for (int k = 0; k < mr_p; k++)
  if (ar_lost[k] && fr_free[ar_ptr[k]] != (leaf ? 0 : 1)) n++;
  check(n == 0, $sformatf("%s: %0d pool lines of lost lines %0s the free list", name, n,
        leaf ? "back in" : "missing from"));

  // POINT_LOST (1) for every lost line and no other entry (10.7, 6.5). The
  // leaf case logs more entries than the log holds, so the serial numbers
  // account for the ones overwritten.
  ar_log_since(s0, total, held, pl, odd, st);
  $display("[%0d] %s: %0d entries since the fifth boundary, %0d held, %0d POINT_LOST held", cycle, name, total,
           held, pl);
  check(odd == 0, $sformatf("%s: %0d other entries since the fifth boundary", name, odd));
  check(total == lost + 2, $sformatf("%s: %0d entries since the fifth boundary, expected %0d", name, total,
        lost + 2));
  check(pl + (total - held) >= lost && pl <= lost, $sformatf(
        "%s: POINT_LOST (1) held for %0d of %0d lost lines, %0d entries overwritten", name, pl, lost, total - held));
  check(st[16] == (total > 64), $sformatf("%s: error log OVERFLOW %0b after %0d entries", name, st[16], total));
  irq_expect(IRQ_POINT_LOST, 1, name);
  if (errors != 0) return;

  // The next checkpoint takes the lost lines again (10.7, 10.8), and one more commits
  ar_commit(8, {name, ": commit after the apply"});
  l2_idle();
  wait_redo_quiet(200000, {name, ": commit after the apply"});
  mram_check({name, ": commit after the apply"}, 1);
  n = 0;
  for (int k = 0; k < mr_p; k++)
  if (ar_lost[k] && tr_ptr[sb_cur][sb_len[sb_cur]-1][k] == 0) n++;
  check(n == 0, $sformatf("%s: %0d of %0d lost lines not in the next checkpoint", name, n, lost));
  ar_commit(8, {name, ": second commit after the apply"});
  cnt_read(CNT_COMMITS, n);
  check(n >= c0 + 3, $sformatf("%s: %0d commits after the four, expected 3", name, n - c0));
  cr_count(EV_REDO_ABORT, -1, n);
  check(n == 0, $sformatf("%s: %0d REDO_ABORT entries after the apply", name, n));
  irq_expect(IRQ_REDO_ABORT, 0, {name, ": end"});
  redo_end("apply_read_err");
endtask

// -----------------------------------------------------------------------------
// Registration
// -----------------------------------------------------------------------------
initial begin
  test_names.push_back("apply_read_err");
end

initial begin : run_apply_read_err
  wait (tests_go);
  if (test_name == "apply_read_err") begin
    t_apply_read_err();
    finish_test();
  end
end
