// =============================================================================
// rollback.svh : undo rollback against the snapshots
// =============================================================================

task automatic write_burst_random(input int count, input int lines, input bit with_reads,
                                  input bit with_hints);
  logic [35:0] a;
  for (int i = 0; i < count; i++) begin
    a = DATA_BASE + 36'(urand(lines) * 64);
    if (with_hints && urand(8) == 0) u_hint.push(a);
    if (with_reads && urand(4) == 0) read_line(urand(64), a);
    else write_rand_legal(urand(64), a);
  end
endtask

// The target holds at a fixed DRAM latency with no backpressure, so a run with
// random memory timing prints its figure without judging it.
task automatic report_replay(input bit judge = 1'b1);
  real rate;
  if (u_mon.last_replay_lines > 0) begin
    rate = real'(u_mon.last_replay_cycles) / u_mon.last_replay_lines;
    if (judge) begin
      $display(
          "FIGURE undo_replay %0.2f cycles per line (%0d lines in %0d cycles) target <= 10 : %s",
          rate, u_mon.last_replay_lines, u_mon.last_replay_cycles, rate <= 10.0 ? "PASS" : "FAIL");
      check(rate <= 10.0, $sformatf("undo replay %0.2f cycles per line, target 10", rate));
    end else begin
      $display("INFO undo_replay %0.2f cycles per line under random memory timing", rate);
    end
  end
endtask

task automatic t_rollback_basic();
  basic_start(16, 32);
  for (int k = 0; k < 4; k++) begin
    for (int i = 0; i < 96; i++)
    write_rand_line(i % 16, DATA_BASE + 36'(((k * 40 + i) % 256) * 64));
    l2_idle();
    if (k < 3) checkpoint();
  end
  expect_retained("four intervals");

  // Depth 1, then 2, then 3 with fresh writes in between
  rollback(1, 1);
  report_replay();
  compare_dram("depth 1");
  expect_retained("after depth 1");
  for (int i = 0; i < 64; i++) write_rand_line(i % 16, DATA_BASE + 36'(i * 128));
  l2_idle();
  rollback(2, 1);
  compare_dram("depth 2");
  expect_retained("after depth 2");
  for (int i = 0; i < 32; i++) write_rand_line(i % 16, DATA_BASE + 36'(i * 64));
  l2_idle();
  checkpoint();
  for (int i = 0; i < 32; i++) write_rand_line(i % 16, DATA_BASE + 36'(i * 192));
  l2_idle();
  expect_retained("before depth 3");
  rollback(3, 1);
  compare_dram("depth 3");
  for (int i = 0; i < 64; i++) read_line(i % 8, DATA_BASE + 36'(i * 64));
  l2_idle();
  reg_expect(R_CNT0 + 12'd20, 32'd3, 32'hFFFF_FFFF, "rollbacks finished");
  end_checks();
endtask

task automatic t_rollback_random();
  int depth, ret;
  basic_start(48, 64);
  set_dram_random(1);
  set_l2_random(1);
  for (int round = 0; round < 6; round++) begin
    for (int k = 0; k < 1 + urand(4); k++) begin
      write_burst_random(60 + urand(120), 3072, 1, 1);
      for (int j = 0; j < urand(4); j++)
      u_l2.add_dirty(DATA_BASE + 36'(urand(3072) * 64), rand_line());
      l2_idle();
      checkpoint();
    end
    write_burst_random(40, 3072, 1, 1);
    l2_idle();
    expect_retained("random");
    ret   = u_ref.retained();
    depth = 1 + urand(ret + 1);
    if (depth > 8) depth = 8;
    rollback(depth, depth <= ret);
    if (depth <= ret) report_replay(1'b0);
    compare_dram($sformatf("round %0d depth %0d", round, depth));
  end
  end_checks();
endtask
