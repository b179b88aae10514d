// =============================================================================
// redo_top.svh : connected redo path, claims, aborts and rates
// =============================================================================

// -----------------------------------------------------------------------------
// Copier line reads at the DRAM port
// -----------------------------------------------------------------------------
// Source 3 with ID bit 5 set reading a protected line is a copier claim read
localparam int CL_LOG = 64;
int          cl_reads;
logic [35:0] cl_addr[CL_LOG];
longint      cl_cycle[CL_LOG];

// Source of the newest MRAM write to each pool line
int          pl_src[MCK_POOL];

initial begin
  cl_reads = 0;
  for (int i = 0; i < MCK_POOL; i++) pl_src[i] = -1;
end

always @(posedge clk) begin
  if (rst_n && d_arvalid && d_arready && d_arid[7:6] == 2'd3 && d_arid[5] &&
      u_ref.is_protected(d_araddr)) begin
    cl_addr[cl_reads%CL_LOG]  = d_araddr;
    cl_cycle[cl_reads%CL_LOG] = cycle;
    cl_reads++;
  end
  if (rst_n && REDO_EN != 0 && mr_p != 0 && m_awvalid && m_awready_dut && m_awaddr >= mr_pool_base &&
      m_awaddr < mr_pool_base + 30'(mr_pool_lines * 64))
    pl_src[int'(m_awaddr - mr_pool_base)/64] = int'(m_awid[7:6]);
end

// -----------------------------------------------------------------------------
// Shared steps
// -----------------------------------------------------------------------------
task automatic rt_redo_status(output logic [31:0] st);
  reg_read(R_REDO_STATUS, st);
endtask

// Wait for a claim read newer than the given count
task automatic rt_wait_claim(input int after, input int limit, input string what);
  int n;
  n = 0;
  while (cl_reads <= after && n < limit) begin
    @(posedge clk);
    n++;
  end
  check(cl_reads > after, $sformatf("%s: no copier line read within %0d cycles", what, limit));
endtask

// Slow claim reads: every read of the protected lines by the recovery source
task automatic rt_slow_claims(input int lat);
  u_dram.add_slow_reads(3, DATA_BASE, DATA_BASE + 36'(SNAP_LINES * 64), lat);
endtask

// Protected line index j of the line at address a
function automatic int rt_index(input logic [35:0] a);
  return prot_index(a[35:6]);
endfunction

// Entry of the current slot that ends at generation g, or -1
function automatic int rt_entry_of(input int g);
  if (sb_cur < 0) return -1;
  for (int e = 0; e < sb_len[sb_cur]; e++) if (ent_last(sb_ent[sb_cur][e]) == g) return e;
  return -1;
endfunction

// Stop the engine and wait for the MRAM port to go quiet
task automatic rt_stop(input string what);
  reg_write(R_CTRL, 0);
  u_ref.stopped();
  wait_redo_quiet(200000, what);
endtask

// -----------------------------------------------------------------------------
// redo_cr4_order
// -----------------------------------------------------------------------------
localparam int CR4_SLOW = 300;
localparam int CR4_LINES = 256;

// Lines of T(g) written in g+1 against the copier's position, with the walker's
// interior fills of every build slot slow and every other read fast
task automatic t_redo_cr4_order();
  int g, gt, e, j, fwd0, cop0, fwd, cop, n, last_claim, raced, by_copy, by_fwd, bad, slow0;
  bit written[CR4_LINES];
  logic [35:0] a, base;
  logic [511:0] want;
  redo_start_or_stop(16, 2, 0, 0);
  next_boundary("capture", g);
  wait_commits(1, 300000, "capture commit");

  // T(g): sixteen lines in each page
  for (int i = 0; i < CR4_LINES; i++) write_rand_line(i % 16, DATA_BASE + 36'((i / 16) * 4096 + (i % 16) * 256));
  gt = g;
  next_boundary("into g+1", g);
  wait_trie_idle(400);
  cnt_read(CNT_FORWARDED, fwd0);
  cnt_read(CNT_COPIED, cop0);
  for (int s = 0; s < 3; s++) begin
    base = u_ref.cfg_meta_base + 36'(s * u_ref.cfg_slot_pages * 4096);
    u_dram.add_slow_reads(-1, base, base + 36'(u_ref.cfg_int_nodes * 1024), CR4_SLOW);
  end
  slow0 = u_dram.slow_reads;
  for (int i = 0; i < CR4_LINES; i++) written[i] = 0;

  // The copier starts at this advance; each round writes the next lines of T(g)
  // above the newest claim, so that write and claim meet on one line
  last_claim = cl_reads;
  checkpoint();
  n = 0;
  raced = 0;
  cnt_read(CNT_COPIED, cop);
  cnt_read(CNT_FORWARDED, fwd);
  while ((cop - cop0) + (fwd - fwd0) < CR4_LINES && n < 3000) begin
    if (cl_reads > last_claim) begin
      last_claim = cl_reads;
      a = cl_addr[(cl_reads-1)%CL_LOG];
      for (int i = 0; i < 3; i++) begin
        j = (int'(a[35:6]) / 64) * 16 + (int'(a[11:6]) / 4) + 1 + i;
        if (j < CR4_LINES && !written[j]) begin
          written[j] = 1;
          raced++;
          write_rand_line(raced % 16, DATA_BASE + 36'((j / 16) * 4096 + (j % 16) * 256));
        end
      end
    end
    wait_cycles(8);
    n++;
    if (n % 16 == 0) begin
      cnt_read(CNT_COPIED, cop);
      cnt_read(CNT_FORWARDED, fwd);
    end
  end
  l2_idle();
  $display("redo_cr4_order: %0d lines written against the copier, %0d slow interior reads",
           raced, u_dram.slow_reads - slow0);
  check(raced > 0, "no line of T(g) was written while the copier ran");
  check(u_dram.slow_reads > slow0, "no interior node of a build slot was read while the copier ran");
  u_dram.clear_slow_reads();

  // The checkpoint of T(g) against memory at the boundary into g+1
  next_boundary("after the copy", g);
  wait_commits(2, 300000, "commit of T(g)");
  cnt_read(CNT_COPIED, cop);
  cnt_read(CNT_FORWARDED, fwd);
  check((cop - cop0) + (fwd - fwd0) == CR4_LINES, $sformatf(
        "%0d copies and %0d forwards for %0d lines of T(g)", cop - cop0, fwd - fwd0, CR4_LINES));
  mram_check("after the commit of T(g)", 1);
  e = rt_entry_of(gt);
  check(e >= 0, $sformatf("no chain entry ends at generation %0d", gt));
  bad = 0;
  by_copy = 0;
  by_fwd = 0;
  if (e >= 0) begin
    for (int i = 0; i < CR4_LINES; i++) begin
      j = rt_index(DATA_BASE + 36'((i / 16) * 4096 + (i % 16) * 256));
      want = snap_line(gt + 1, j);
      if (tr_ptr[sb_cur][e][j] == 0) begin
        bad++;
        if (bad <= 4) check(0, $sformatf("line %h of T(g) has no pool line", prot_line(j)));
        continue;
      end
      if (written[i]) begin
        if (pl_src[tr_ptr[sb_cur][e][j]] == MSRC_COPY) by_copy++;
        else if (pl_src[tr_ptr[sb_cur][e][j]] == MSRC_FWD) by_fwd++;
      end
      if (pool_line(tr_ptr[sb_cur][e][j]) !== want) begin
        bad++;
        if (bad <= 4)
          check(0, $sformatf("line %h: pool line %0d holds %h, memory at the boundary %h", prot_line(j),
                             tr_ptr[sb_cur][e][j], pool_line(tr_ptr[sb_cur][e][j]) >> 448, want >> 448));
      end
    end
  end
  $display("redo_cr4_order: written lines taken by the copier %0d, by forwards %0d", by_copy, by_fwd);
  check(bad == 0, $sformatf("%0d lines of T(g) differ from the boundary", bad));
  check(by_copy + by_fwd == raced, $sformatf("%0d of %0d written lines traced to a pool write", by_copy + by_fwd,
        raced));
  compare_dram("redo_cr4_order");
  redo_end("redo_cr4_order");
endtask

// -----------------------------------------------------------------------------
// redo_cr8_spec_err
// -----------------------------------------------------------------------------
// Eight lines of one filter set, 32 KB apart, so that four are evicted
localparam int CR8_WAYS_OVER = 8;

task automatic t_redo_cr8_spec_err();
  int g, gt, hits0, hits1, recs, errs0, owed, aborts;
  bit found;
  logic [31:0] st, iq, d0, addr;
  redo_start_or_stop(64, 2, 0, 0);
  next_boundary("capture", g);
  wait_commits(1, 400000, "capture commit");
  irq_clear_all();
  reg_write(R_ERRLOG_CLEAR, 0);

  // Logged, then evicted by the other lines of the set
  for (int k = 0; k < CR8_WAYS_OVER; k++) write_rand_line(k, DATA_BASE + 36'(k * 32768 + 64 * 5));
  l2_idle();
  cnt_read(3, hits0);
  recs = u_mon.records;
  errs0 = u_dram.n_err_resp;
  owed = u_mon.skips_seen;

  // Written again: the first old-line read of the undo writer gets SLVERR
  u_dram.add_err_range(0, 1, DATA_BASE, DATA_BASE + 36'(SNAP_LINES * 64), 0, 1, 0);
  for (int k = 0; k < CR8_WAYS_OVER; k++) write_rand_line(k, DATA_BASE + 36'(k * 32768 + 64 * 5));
  l2_idle();
  wait_cycles(50);
  cnt_read(3, hits1);
  $display("redo_cr8_spec_err: %0d trie hits, %0d error responses, %0d records", hits1 - hits0,
           u_dram.n_err_resp - errs0, u_mon.records - recs);
  check(hits1 > hits0, "no write found its line evicted from the filter and logged in the trie");
  check(u_dram.n_err_resp - errs0 == 1, $sformatf(
        "%0d error responses: no old-line read of a logged line was issued", u_dram.n_err_resp - errs0));
  check(u_mon.records == recs, $sformatf("%0d records for lines already logged", u_mon.records - recs));
  u_dram.clear_rules();

  // Discarded data: no record position is given up
  check(u_mon.skips_seen == owed, $sformatf("%0d record positions skipped after a discarded read",
        u_mon.skips_seen - owed));

  // Nothing aborted: status, interrupts, log and counters
  reg_read(R_STATUS, st);
  check(!st[ST_ABORTED], $sformatf("STATUS %h: interval aborted", st));
  reg_read(R_IRQ_STATUS, iq);
  check(iq[IRQ_INTERVAL_ABORTED] == 0 && iq[IRQ_REDO_ABORT] == 0 && iq[IRQ_ROLLBACK_FAILED] == 0 &&
        iq[IRQ_TRACKING_LOST] == 0 && iq[IRQ_POINT_LOST] == 0,
        $sformatf("IRQ_STATUS %h after a discarded read error", iq));
  expect_no_event(EV_REDO_ABORT, "discarded read error");
  expect_no_event(EV_TRIE_LOST, "discarded read error");
  find_event(EV_UNDO_AXI_ERR, -1, 64, found, d0, addr);
  check(found, "no UNDO_AXI_ERR for the discarded read");
  check(!found || d0[31:16] == 16'd2, $sformatf("UNDO_AXI_ERR with detail %0d, expected 2 for discarded data",
        d0[31:16]));
  check(!found || addr == {u_dram.err_last_addr[31:6], 6'd0}, $sformatf(
        "UNDO_AXI_ERR at %h, the erroring read was of line %h", addr, {u_dram.err_last_addr[31:6], 6'd0}));
  cnt_read(CNT_REDO_ABORTS, aborts);
  check(aborts == 0, $sformatf("%0d redo aborts", aborts));

  // The interval ends normally and stays available, and T(g) commits
  gt = g;
  checkpoint();
  expect_retained("interval with the discarded error");
  reg_read(R_STATUS, st);
  check(!st[ST_ABORTED], $sformatf("STATUS %h after the advance", st));
  next_boundary("into g+1", g);
  wait_commits(2, 400000, "commit of the generation with the error");
  mram_check("after the commit", 1);
  check(rt_entry_of(gt) >= 0, $sformatf("no chain entry ends at generation %0d", gt));
  reg_read(R_IRQ_STATUS, iq);
  check((iq & ~(32'd1 << IRQ_REDO_COMMIT)) == 0, $sformatf("IRQ_STATUS %h at the end", iq));
  compare_dram("redo_cr8_spec_err");
  redo_end("redo_cr8_spec_err");
endtask

// -----------------------------------------------------------------------------
// redo_rollback_claims, redo_abort_claims
// -----------------------------------------------------------------------------
localparam int CLAIM_SLOW = 400;

// Every claim read still open takes a write to its line; gives the writes
// still waiting a little later
task automatic claims_hold(input string what, output int held);
  int seq[8];
  int n;
  logic [35:0] a;
  n = 0;
  for (int i = cl_reads - 1; i >= 0 && i >= cl_reads - 8; i--) begin
    if (cycle - cl_cycle[i%CL_LOG] < CLAIM_SLOW - 60) begin
      a = cl_addr[i%CL_LOG];
      u_l2.write_line(n % 16, {a[35:6], 6'd0}, rand_line(), seq[n]);
      n++;
    end
  end
  wait_cycles(20);
  held = 0;
  for (int i = 0; i < n; i++) if (!u_l2.c_done[seq[i]%65536]) held++;
  check(held > 0, $sformatf("%s: no write waits behind a claim (%0d written to claimed lines)", what, n));
endtask

// A T(g) of 512 lines, then the copier started with slow claim reads
task automatic claims_setup(input string what, output int gt);
  int g, c0;
  redo_start_or_stop(16, 2, 0, 0);
  next_boundary({what, ": capture"}, g);
  wait_commits(1, 300000, {what, ": capture commit"});
  for (int i = 0; i < 512; i++) write_rand_line(i % 16, DATA_BASE + 36'(i * 128));
  gt = g;
  next_boundary({what, ": into g+1"}, g);
  wait_trie_idle(400);
  rt_slow_claims(CLAIM_SLOW);
  c0 = cl_reads;
  checkpoint();
  rt_wait_claim(c0, 100000, what);
  wait_cycles(40);
endtask

task automatic t_redo_rollback_claims();
  int gt, held, g, c0;
  claims_setup("rollback", gt);

  // Inside g+1, twice: the claims finish, the writes land and are rolled back
  for (int round = 0; round < 2; round++) begin
    c0 = cl_reads;
    rt_wait_claim(c0, 100000, $sformatf("round %0d", round));
    wait_cycles(20);
    claims_hold($sformatf("round %0d", round), held);
    $display("redo_rollback_claims: round %0d, %0d writes behind claims at the rollback", round, held);
    rollback(1, 1);
    compare_dram($sformatf("rollback %0d with claims", round));
    adopt_stamp_gen();
    l2_idle();
  end
  u_dram.clear_slow_reads();
  expect_no_event(EV_REDO_ABORT, "rollbacks inside g+1");

  // T(g) still commits with every line at the boundary. The commit is awaited
  // before the next boundary is forced, because software checkpoints issued
  // back to back reach stamp 127 first and the overrun would abort it.
  wait_commits(2, 300000, "commit after the rollbacks");
  next_boundary("after the rollbacks", g);
  mram_check("after the commit", 1);
  check(rt_entry_of(gt) >= 0, $sformatf("no chain entry ends at generation %0d", gt));
  redo_end("redo_rollback_claims");
endtask

task automatic t_redo_abort_claims();
  int gt, held, g, aborts, commits0;
  logic [31:0] d;
  claims_setup("abort", gt);
  claims_hold("abort", held);
  cnt_read(CNT_COMMITS, commits0);
  irq_clear_all();
  u_mram.add_err_range(1, MSRC_COPY, 36'(mr_pool_base), 36'(mr_pool_base) + 36'(mr_pool_lines * 64), 4, 1, 0);
  for (int i = 0; i < 64; i++) begin
    write_rand_line(i % 16, DATA_BASE + 36'((200 + i) * 128));
    if (i % 8 == 0) wait_cycles(60);
  end
  wait_counter(CNT_REDO_ABORTS, 1, 200000, "abort");
  $display("redo_abort_claims: %0d writes behind claims, %0d claim reads at the abort", held, cl_reads);
  l2_idle();
  u_dram.clear_slow_reads();
  wait_cycles(200);
  expect_event(EV_REDO_ABORT, RA_MRAM, "MRAM write error");
  irq_expect(IRQ_REDO_ABORT, 1, "MRAM write error");
  expect_counter(CNT_COMMITS, commits0, "no commit for the aborted checkpoint");
  mram_check("after the abort", 1);
  check(rt_entry_of(gt) < 0, $sformatf("aborted generation %0d is in the chain", gt));
  compare_dram("after the abort");

  // The boundary is forced at the next advance, and the fold takes T(g) along
  reg_read(R_GEN, d);
  g = int'(d[15:0]);
  checkpoint();
  reg_read(R_GEN, d);
  check(int'(d[15:0]) == g + 1, $sformatf("GEN %0d after the advance that follows the abort, expected %0d",
        d[15:0], g + 1));
  checkpoint();
  wait_commits(commits0 + 1, 300000, "commit after the abort");
  cnt_read(CNT_REDO_ABORTS, aborts);
  check(aborts == 1, $sformatf("%0d redo aborts", aborts));
  redo_end("redo_abort_claims");
endtask

// -----------------------------------------------------------------------------
// redo_first_write_copier, redo_first_write_capture
// -----------------------------------------------------------------------------
bit     fw_watch_on;
longint fw_bg_end;

// Cycle at which a REDO_STATUS bit is first seen low, polled until stopped
task automatic fw_watch(input int bit_index);
  logic [31:0] st;
  fw_bg_end = -1;
  while (fw_watch_on) begin
    reg_read(R_REDO_STATUS, st);
    if (!st[bit_index] && fw_bg_end < 0) fw_bg_end = cycle;
    wait_cycles(16);
  end
endtask

// 512 first writes while a background job runs, counted over the writes that
// completed before the job ended
task automatic fw_phase(input string name, input bit new_page, input int first_page, input int pages,
                        input int bit_index);
  int seq[FIRST_WRITE_LINES];
  int rec0, n_in;
  real spacing, whole;
  logic [35:0] a;
  logic [31:0] st;
  rec0 = u_mon.records;
  reg_read(R_REDO_STATUS, st);
  check(st[bit_index], $sformatf("%s: REDO_STATUS %h, background job not running at the start", name, st));
  fw_watch_on = 1;
  fork
    fw_watch(bit_index);
    begin
      for (int i = 0; i < FIRST_WRITE_LINES; i++) begin
        if (new_page) a = DATA_BASE + 36'((first_page + i % pages) * 4096 + (i / pages) * 64);
        else a = DATA_BASE + 36'(first_page * 4096 + i * 64);
        u_l2.write_line(i % 16, a, rand_line(), seq[i]);
      end
      l2_idle();
      fw_watch_on = 0;
    end
  join
  n_in = 0;
  while (n_in < FIRST_WRITE_LINES && (fw_bg_end < 0 || u_l2.t_done[seq[n_in]%65536] <= fw_bg_end)) n_in++;
  if (n_in < 2) begin
    check(0, $sformatf("%s: the background job ended before the second write", name));
    return;
  end
  spacing = real'(u_l2.t_done[seq[n_in-1]%65536] - u_l2.t_done[seq[0]%65536]) / (n_in - 1);
  whole = real'(u_l2.t_done[seq[n_in-1]%65536] - u_l2.t_acc[seq[0]%65536]) / n_in;
  $display("FIGURE %s spacing %0.2f cycles per line (B to B over %0d lines) target <= 12 : %s", name, spacing,
           n_in, spacing <= FIRST_WRITE_TARGET ? "PASS" : "FAIL");
  $display("FIGURE %s whole %0.2f cycles per line (first AW to last B over %0d lines) target <= 12 : %s", name,
           whole, n_in, whole <= FIRST_WRITE_TARGET ? "PASS" : "FAIL");
  check(n_in == FIRST_WRITE_LINES, $sformatf("%s: the background job ended after %0d of %0d writes", name, n_in,
        FIRST_WRITE_LINES));
  check(spacing <= FIRST_WRITE_TARGET, $sformatf("%s: %0.2f cycles per line, target 12", name, spacing));
  check(whole <= FIRST_WRITE_TARGET, $sformatf("%s: %0.2f cycles per line from the first AW, target 12", name,
        whole));
  check(u_mon.records - rec0 == FIRST_WRITE_LINES, $sformatf("%s: %0d records for %0d first writes", name,
        u_mon.records - rec0, FIRST_WRITE_LINES));
endtask

task automatic fw_latency(input int lat);
  u_dram.set_timing(lat, lat, 0, 0);
  u_mram.set_timing(lat, lat, 0, 0);
endtask

// The copier walks up from page 0, so the writes go to pages it reaches only
// after them: sequential lines in pages 56 to 63, then a new page per write over
// pages 24 to 55. A write to a line under a claim would wait for the claim's read.
task automatic t_redo_first_write_copier();
  int g, c0;
  redo_start_or_stop(64, 2, 0, 0);
  next_boundary("capture", g);
  wait_trie_idle(400);
  fw_latency(40);
  c0 = mp_aw[MSRC_COPY];
  checkpoint();
  wait_mram_aw(MSRC_COPY, 30'd0, '1, 200000, "copier start");
  fw_phase("redo_first_write_copier seq", 0, 56, 8, 7);
  fw_phase("redo_first_write_copier page", 1, 24, 32, 7);
  check(cl_reads > 0 && cl_addr[(cl_reads-1)%CL_LOG] < DATA_BASE + 36'(24 * 4096), $sformatf(
        "copier reached %h during the first writes", cl_addr[(cl_reads-1)%CL_LOG]));
  check(mp_aw[MSRC_COPY] > c0, "no copier write during the first writes");
  compare_dram("redo_first_write_copier");
  fw_latency(10);

  // The next boundary is taken only after the capture's commit. Back-to-back
  // checkpoints would reach stamp 127 first, which aborts the capture as an
  // overrun and folds it into the next trie (10.8, detail 4).
  wait_commits(1, 400000, "commit of the full capture");
  next_boundary("after the copy", g);
  wait_commits(2, 400000, "commit after the copy");
  redo_end("redo_first_write_copier");
endtask

// Each phase right after its own start, while the full capture runs
task automatic t_redo_first_write_capture();
  int g;
  redo_start_or_stop(64, 2, 0, 0);
  fw_latency(40);
  fw_phase("redo_first_write_capture seq", 0, 0, 8, 11);
  fw_latency(10);
  l2_idle();
  rt_stop("stop after the sequential phase");
  redo_start_or_stop(64, 2, 0, 0);
  fw_latency(40);
  fw_phase("redo_first_write_capture page", 1, 8, 56, 11);
  compare_dram("redo_first_write_capture");
  fw_latency(10);
  next_boundary("after the capture", g);
  wait_commits(1, 400000, "commit of the full capture");
  redo_end("redo_first_write_capture");
endtask

// -----------------------------------------------------------------------------
// redo_fast_path_bg
// -----------------------------------------------------------------------------
// Latency against the direct connection and back-to-back rate of logged lines
task automatic fp_measure(input string name, input int first_line);
  int seq, seq0, seq1, n;
  longint worst, lat_dut, lat_dir, t_dut, t_dir;
  real rate;
  logic [511:0] d;
  n = 32;
  worst = 0;
  lat_dut = 0;
  lat_dir = 0;
  for (int i = 0; i < n; i++) begin
    d = rand_line();
    u_l2.write_line(1, DATA_BASE + 36'((first_line + i) * 64), d, seq);
    u_l2.wait_done(seq);
    t_dut = u_l2.t_done[seq%65536] - u_l2.t_acc[seq%65536];
    u_direct.u_l2.write_line(1, DATA_BASE + 36'((first_line + i) * 64), d, seq1);
    u_direct.u_l2.wait_done(seq1);
    t_dir = u_direct.u_l2.t_done[seq1%65536] - u_direct.u_l2.t_acc[seq1%65536];
    lat_dut += t_dut;
    lat_dir += t_dir;
    if (t_dut - t_dir > worst) worst = t_dut - t_dir;
    wait_cycles(4);
  end
  $display("FIGURE %s added_latency %0.2f cycles (worst %0d, direct %0.1f) target <= 2 : %s", name,
           real'(lat_dut - lat_dir) / n, worst, real'(lat_dir) / n, worst <= 2 ? "PASS" : "FAIL");
  check(worst <= 2, $sformatf("%s: added write latency %0d cycles, target 2", name, worst));
  n = 128;
  for (int i = 0; i < n; i++) begin
    u_l2.write_line(i % 16, DATA_BASE + 36'((first_line + i) * 64), rand_line(), seq);
    if (i == 0) seq0 = seq;
  end
  l2_idle();
  rate = real'(u_l2.t_done[seq%65536] - u_l2.t_done[seq0%65536]) / (n - 1);
  $display("FIGURE %s throughput %0.2f cycles per line target <= 4 : %s", name, rate, rate <= 4.0 ? "PASS" : "FAIL");
  check(rate <= 4.0, $sformatf("%s: logged-write throughput %0.2f cycles per line, target 4", name, rate));
endtask

task automatic fp_log_lines(input int first_line);
  for (int i = 0; i < 128; i++) write_rand_line(i % 16, DATA_BASE + 36'((first_line + i) * 64));
  l2_idle();
endtask

task automatic t_redo_fast_path_bg();
  int g, rec0, c0, z0, commits0;
  logic [31:0] st;
  longint t0;
  redo_start_or_stop(64, 2, 0, 0);
  u_direct.u_dram.set_timing(10, 10, 0, 0);
  next_boundary("capture", g);

  // Copier running on the full capture
  fp_log_lines(0);
  c0 = mp_aw[MSRC_COPY];
  checkpoint();
  wait_mram_aw(MSRC_COPY, 30'd0, '1, 200000, "copier start");
  fp_log_lines(0);
  rec0 = u_mon.records;
  fp_measure("redo_fast_path_bg copier", 0);
  rt_redo_status(st);
  check(st[7], $sformatf("copier not running at the end of the measurement (REDO_STATUS %h)", st));
  check(mp_aw[MSRC_COPY] > c0, "no copier write during the measurement");
  check(u_mon.records == rec0, $sformatf("%0d records for logged lines", u_mon.records - rec0));

  // Formatting of the slot retired at the next boundary, which waits until the
  // copier has closed the forwarding window
  cnt_read(CNT_COMMITS, commits0);
  wait_commits(commits0 + 1, 400000, "commit of the capture");
  next_boundary("retire the slot", g);
  checkpoint();
  fp_log_lines(256);
  z0 = u_mon.meta_zero_beats;
  t0 = cycle;
  while (u_mon.meta_zero_beats == z0 && cycle - t0 < 100000) @(posedge clk);
  check(u_mon.meta_zero_beats > z0, $sformatf("no slot formatting after the boundary (%0d empty sectors before)",
        z0));
  z0 = u_mon.meta_zero_beats;
  rec0 = u_mon.records;
  t0 = cycle;
  fp_measure("redo_fast_path_bg format", 256);
  $display("redo_fast_path_bg: %0d empty sectors written in %0d measured cycles, last %0d cycles before the end",
           u_mon.meta_zero_beats - z0, cycle - t0, cycle - u_mon.meta_zero_cycle);
  check(u_mon.meta_zero_beats > z0, "no slot formatting during the measurement");
  check(u_mon.records == rec0, $sformatf("%0d records for logged lines", u_mon.records - rec0));
  compare_dram("redo_fast_path_bg");
  next_boundary("after the measurements", g);
  wait_commits(commits0 + 3, 400000, "commit after the measurements");
  redo_end("redo_fast_path_bg");
endtask

// -----------------------------------------------------------------------------
// redo_corrupt_sample
// -----------------------------------------------------------------------------
// Fixed-seed sample of single-bit flips and bursts of up to 32 bits in the
// current superblock, a leaf of the newest entry and a tag of one of its lines.
// CRC-32C detects every such error, so each must make the restore fall back.
localparam int CS_SAMPLES = 9;

task automatic t_redo_corrupt_sample();
  int kind, nbits, first, cur, len, a, lf, p, injected, detected, e0;
  bit seen, fell_back;
  logic [31:0] st;
  logic [35:0] addr;
  string name, what;

  // A restore that keeps the newest superblock leaves the lines of the entry
  // it drops out of the free list until the next start (10.12). Six of the
  // nine samples do, about 85 lines each, so with the default pool of 3P + 1
  // the checkpoint after the eighth restore meets exhaustion (10.8).
  rs_pool = 6 * RS_PAGES * 64 + 1;
  rs_chain(3, 96);
  rs_pool = 0;
  injected = 0;
  detected = 0;
  for (int k = 0; k < CS_SAMPLES; k++) begin
    kind = k % 3;
    nbits = k < 3 ? 1 : 2 + urand(31);
    first = urand(128 - nbits + 1);
    name = $sformatf("sample %0d", k);
    rs_quiet(name);
    rs_call(RS_DO_EVAL, 0, 0, {name, ": before the corruption"});
    cur = rs_current();
    len = cur >= 0 ? rs_len[cur] : 0;
    if (cur < 0 || len < 2 || rs_prefix[cur] != len) begin
      check(0, $sformatf("%s: chain %0d with valid prefix %0d before the corruption", name, len,
                         cur >= 0 ? rs_prefix[cur] : 0));
      break;
    end

    // Injection
    if (kind == 0) begin
      addr = 36'(cur * 4096 + (1 + urand(14)) * 16);
      what = "superblock";
    end else begin
      rs_call(RS_DO_WALK, cur, len - 1, name);
      a = int'(rs_ent[cur][len-1][6:4]);
      if (kind == 1) begin
        lf = rs_leaf_n[urand(rs_leaf_cnt > 0 ? rs_leaf_cnt : 1)];
        addr = 36'(node_addr(a, 1, lf)) + 36'(urand(32) * 16);
        what = $sformatf("leaf %0d of arena %0d", lf, a);
      end else begin
        p = rs_ptr_n[urand(rs_ptr_cnt > 0 ? rs_ptr_cnt : 1)];
        addr = 36'(mr_tag_base) + 36'(p * 16);
        what = $sformatf("tag of pool line %0d", p);
      end
    end
    u_mram.flip_bits(addr, first, nbits);
    injected++;
    mck_check_older = 0;

    // The decoder here must see it, and the restore must fall back to the same point
    rs_prepare(0, 1, name);
    seen = kind == 0 ? !rs_ok[cur] : rs_prefix[cur] == len - 1;
    check(seen, $sformatf("%s: %0d bits at bit %0d of %s at %h not seen by the testbench decoder", name, nbits,
          first, what, addr));
    e0 = errors;
    rs_command(0, name);
    rs_finish(name, 1);
    reg_read(R_RESTORE_STATUS, st);
    fell_back = st[1:0] == 2'd2 && (int'(st[2]) != cur || (kind != 0 && int'(st[11:9]) == len - 1));
    if (seen && fell_back && errors == e0) detected++;
    ct_add(kind == 0 ? CT_SB : kind == 1 ? CT_NODE : CT_TAG, nbits, seen && fell_back && errors == e0);
    $display("%s: %0d bits at bit %0d of %s, RESTORE_STATUS %h, %0s", name, nbits, first, what, st,
             fell_back ? "fell back" : "not detected");
    check(fell_back, $sformatf("%s: %0d bits in %s, restore did not fall back (RESTORE_STATUS %h)", name, nbits,
          what, st));
    ct_report("redo_corrupt_sample", $sformatf("after sample %0d", k), CT_NODE, CT_SB);
    rs_resume(name);
  end
  ct_figures("redo_corrupt_sample", CT_NODE, CT_SB);
  $display("FIGURE redo_corrupt_sample detected %0d of %0d injected (target all) : %s", detected, injected,
           detected == injected && injected == CS_SAMPLES ? "PASS" : "FAIL");
  check(injected == CS_SAMPLES && detected == injected, $sformatf("%0d of %0d corruptions detected", detected,
        injected));
  redo_end("redo_corrupt_sample");
endtask

// -----------------------------------------------------------------------------
// Selection
// -----------------------------------------------------------------------------
initial begin
  test_names.push_back("redo_cr4_order");
  test_names.push_back("redo_cr8_spec_err");
  test_names.push_back("redo_rollback_claims");
  test_names.push_back("redo_abort_claims");
  test_names.push_back("redo_first_write_copier");
  test_names.push_back("redo_first_write_capture");
  test_names.push_back("redo_fast_path_bg");
  test_names.push_back("redo_corrupt_sample");
end

initial begin : run_redo_cr4_order
  wait (tests_go);
  if (test_name == "redo_cr4_order") begin
    t_redo_cr4_order();
    finish_test();
  end
end

initial begin : run_redo_cr8_spec_err
  wait (tests_go);
  if (test_name == "redo_cr8_spec_err") begin
    t_redo_cr8_spec_err();
    finish_test();
  end
end

initial begin : run_redo_rollback_claims
  wait (tests_go);
  if (test_name == "redo_rollback_claims") begin
    t_redo_rollback_claims();
    finish_test();
  end
end

initial begin : run_redo_abort_claims
  wait (tests_go);
  if (test_name == "redo_abort_claims") begin
    t_redo_abort_claims();
    finish_test();
  end
end

initial begin : run_redo_first_write_copier
  wait (tests_go);
  if (test_name == "redo_first_write_copier") begin
    t_redo_first_write_copier();
    finish_test();
  end
end

initial begin : run_redo_first_write_capture
  wait (tests_go);
  if (test_name == "redo_first_write_capture") begin
    t_redo_first_write_capture();
    finish_test();
  end
end

initial begin : run_redo_fast_path_bg
  wait (tests_go);
  if (test_name == "redo_fast_path_bg") begin
    t_redo_fast_path_bg();
    finish_test();
  end
end

initial begin : run_redo_corrupt_sample
  wait (tests_go);
  if (test_name == "redo_corrupt_sample") begin
    t_redo_corrupt_sample();
    finish_test();
  end
end
