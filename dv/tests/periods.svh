// =============================================================================
// periods.svh : timed intervals and redo boundaries
// =============================================================================

localparam int TEST_PERIOD = 2000;
localparam int PERIOD_SLACK = 16;

task automatic t_undo_period();
  int prior;
  longint gap;
  prog_layout(16, 32);
  reg_write(R_UNDO_PERIOD, 32'(TEST_PERIOD));
  enable_engine();

  // Intervals advance on their own, with writes in each
  for (int k = 0; k < 6; k++) begin
    prior = u_ref.advances;
    for (int i = 0; i < 20; i++) write_rand_line(i % 16, DATA_BASE + 36'(urand(256) * 64));
    l2_idle();
    wait_advance(prior, "timed interval");
    gap = q_gap_last;
    if (k > 0)
      check(gap >= TEST_PERIOD - PERIOD_SLACK && gap <= TEST_PERIOD + PERIOD_SLACK, $sformatf(
            "interval %0d: request %0d cycles after the previous advance, period %0d",
            k,
            gap,
            TEST_PERIOD
            ));
    reg_expect(R_GIN, 32'(u_ref.cur_gin), 32'hFFFF_FFFF, "GIN after a timed advance");
    expect_stamp_gen("timed advance");
  end
  check(u_ref.advances >= 6, "fewer than six timed advances");

  // Roll back early in an interval so the timer does not fire during the replay
  prior = u_ref.advances;
  wait_advance(prior, "timed interval before rollback");
  expect_retained("timed intervals");
  rollback(3, 1);
  compare_dram("timed intervals");
  end_checks();
endtask

// A redo job postpones the boundary (3.5), so the advance that the ratio makes
// a boundary is taken only once REDO_STATUS shows no job
task automatic boundary_ready(input string what);
  if (REDO_EN == 0 || (u_ref.stamp + 1 < u_ref.cfg_ratio && !u_ref.redo_forced)) return;
  wait_redo_quiet(400000, what);

  // The next build slot is formatted once the forwarding window has closed
  wait_trie_idle(400);
endtask

task automatic t_redo_boundary();
  int aborts0, aborts1, gen0;
  prog_layout(16, 32);
  prog_ratio(3);
  enable_engine();
  expect_stamp_gen("start");

  // Seven advances cross two redo boundaries
  for (int k = 0; k < 7; k++) begin
    for (int i = 0; i < 24; i++) write_rand_line(i % 16, DATA_BASE + 36'(urand(256) * 64));
    l2_idle();
    wait_trie_idle(400);
    boundary_ready($sformatf("advance %0d", k + 1));
    checkpoint();
    expect_stamp_gen($sformatf("advance %0d", k + 1));
  end
  for (int i = 0; i < 24; i++) write_rand_line(i % 16, DATA_BASE + 36'(urand(256) * 64));
  l2_idle();

  // Depth is capped by the ratio, and the deepest rollback crosses the boundary
  cnt_read(CNT_REDO_ABORTS, aborts0);
  gen0 = u_ref.gen;
  expect_retained("capped by the ratio");
  rollback(3, 1);
  compare_dram("across a redo boundary");
  expect_retained("after depth 3");
  rollback(2, 1);
  compare_dram("second rollback across the boundary");
  adopt_stamp_gen();

  // An aborted checkpoint forces the next advance to be a boundary
  cnt_read(CNT_REDO_ABORTS, aborts1);
  if (aborts1 != aborts0 && u_ref.gen == gen0) u_ref.redo_forced = 1;

  // Boundaries keep their rhythm after the rollback
  for (int k = 0; k < 4; k++) begin
    for (int i = 0; i < 16; i++) write_rand_line(i % 16, DATA_BASE + 36'(urand(256) * 64));
    l2_idle();
    wait_trie_idle(400);
    boundary_ready($sformatf("advance %0d after the rollback", k + 1));
    checkpoint();
    expect_stamp_gen($sformatf("advance %0d after the rollback", k + 1));
  end
  rollback(2, 1);
  compare_dram("after the second rollback");
  expect_cmd_fail(32'h402, PE_DEPTH_RANGE, "depth above the ratio");
  rollback(1, 1);
  compare_dram("after a refused depth");
  end_checks();
endtask
