// =============================================================================
// restart.svh : hint port across reset, stop and restart
// =============================================================================

task automatic t_hint_reset();
  int n, accepted, reads, rec0;
  basic_start(16, 32);
  set_dram_random(1);

  // Reset with hints and writes in flight
  for (int i = 0; i < 40; i++) begin
    u_hint.push(DATA_BASE + 36'(i * 64));
    write_rand_legal(urand(64), DATA_BASE + 36'((64 + i) * 64));
  end
  wait_cycles(60);
  @(posedge clk);
  rst_n <= 1'b0;
  wait_cycles(8);
  check(reset_checks > 4, "reset outputs not checked");
  u_ref.reset_state();

  // Records of the first phase may land before the reset, so count from here
  rec0 = u_mon.records;

  // A hint is presented from the first cycle after reset
  u_hint.keep_in_reset = 1;
  u_hint.push(DATA_BASE + 36'h400);
  wait_cycles(2);
  check(hint_valid === 1'b1 && hint_ready === 1'b0, "hint not presented during reset");
  accepted = u_hint.accepted;
  reads = u_dram.n_ar[1];
  @(posedge clk);
  rst_n <= 1'b1;
  n = 0;
  while (u_hint.accepted == accepted && n < 400) begin
    @(posedge clk);
    n++;
  end
  u_hint.keep_in_reset = 0;
  check(n <= 257, $sformatf("hint accepted %0d cycles after reset", n));
  u_ref.resync();
  wait_cycles(200);
  check(u_dram.n_ar[1] == reads && u_mon.records == rec0, "hint after reset was logged");
  reg_expect(R_STATUS, 0, 32'hFFFF_FFFF, "STATUS after reset");

  // After a restart a hint is logged once, and the write behind it is not logged again
  basic_start(16, 32);
  for (int i = 0; i < 8; i++) u_hint.push(DATA_BASE + 36'(i * 64));
  l2_idle();
  wait_cycles(300);
  check(u_mon.records - rec0 == 8, $sformatf("%0d records for 8 hints after restart", u_mon.records - rec0));
  for (int i = 0; i < 8; i++) write_rand_line(i, DATA_BASE + 36'(i * 64));
  l2_idle();
  check(u_mon.records - rec0 == 8, "writes behind hints logged again");
  rollback(1, 1);
  compare_dram("hint after reset");
  end_checks();
endtask

task automatic t_stop_restart();
  int gin, records_before, seq;
  basic_start(16, 32);
  set_dram_random(1);
  for (int i = 0; i < 60; i++) write_rand_line(i % 16, DATA_BASE + 36'(i * 64));
  l2_idle();
  checkpoint();

  // Stop with writes in flight
  gin = u_ref.cur_gin;
  fork
    for (int i = 0; i < 200; i++) write_rand_legal(urand(64), DATA_BASE + 36'(urand(512) * 64));
    begin
      wait_cycles(150);
      reg_write(R_CTRL, 32'd0);
      u_ref.stopped();
    end
  join
  l2_idle();
  wait_cycles(100);
  reg_expect(R_STATUS, 0, 32'h0000_0F01, "STATUS after stop");
  reg_expect(R_GIN, 32'(gin), 32'hFFFF_FFFF, "GIN after stop");
  expect_cmd_fail(32'h102, PE_NOT_ENABLED, "rollback after stop");

  // Writes pass unlogged while stopped
  records_before = u_mon.records;
  for (int i = 0; i < 100; i++) write_rand_legal(urand(64), DATA_BASE + 36'(urand(512) * 64));
  l2_idle();
  wait_cycles(100);
  check(u_mon.records == records_before, $sformatf(
        "%0d records while stopped", u_mon.records - records_before));
  compare_dram("writes while stopped");

  // Restart: new interval number, empty ring, nothing to roll back to
  if (REDO_EN != 0) wait_redo_quiet(100000, "stop");
  enable_engine();
  check(u_ref.cur_gin == gin + 1, "start did not take a new interval number");
  expect_stamp_gen("restart");
  expect_retained("restart");
  rollback(2, 0);
  for (int i = 0; i < 40; i++) write_rand_line(i % 16, DATA_BASE + 36'(urand(512) * 64));
  l2_idle();
  check(u_mon.h_n > 0 && u_mon.h_pos[0] == RING_BASE,
        "first record after restart not at the ring base");
  checkpoint();
  for (int i = 0; i < 40; i++) write_rand_line(i % 16, DATA_BASE + 36'(urand(512) * 64));
  l2_idle();
  rollback(2, 1);
  compare_dram("after restart");
  end_checks();
endtask
