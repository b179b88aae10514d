// =============================================================================
// resets.svh : resets inside redo jobs, then a restore
// =============================================================================

// -----------------------------------------------------------------------------
// Reset with accesses from the first cycle after it
// -----------------------------------------------------------------------------
// Registers whose reset value is fixed, with the bits compared
task automatic rst_reg_values(input string what);
  reg_expect(R_CTRL, 0, 32'h0000_0001, {what, ": CTRL"});
  reg_expect(R_STATUS, 0, 32'hFFFF_FFFF, {what, ": STATUS"});
  reg_expect(R_PROG_ERR, 0, 32'h0000_00FF, {what, ": PROG_ERR"});
  reg_expect(R_GIN, 0, 32'hFFFF_FFFF, {what, ": GIN"});
  reg_expect(R_GEN, 0, 32'h0000_FFFF, {what, ": GEN"});
  reg_expect(R_IRQ_STATUS, 0, IRQ_ALL, {what, ": IRQ_STATUS"});
  reg_expect(R_IRQ_ENABLE, 0, IRQ_ALL, {what, ": IRQ_ENABLE"});
  reg_expect(R_UNDO_PERIOD, 960000, 32'hFFFF_FFFF, {what, ": UNDO_PERIOD"});
  reg_expect(R_REDO_RATIO, 100, 32'h0000_007F, {what, ": REDO_RATIO"});
  reg_expect(R_QUIESCE_TIMEOUT, 65536, 32'hFFFF_FFFF, {what, ": QUIESCE_TIMEOUT"});
  reg_expect(R_SCRUB_PERIOD, 1024, 32'hFFFF_FFFF, {what, ": SCRUB_PERIOD"});
  reg_expect(R_CONSOL_RATIO, 32'h0202, 32'h0000_FFFF, {what, ": CONSOL_RATIO"});
  for (int c = 0; c < 4; c++)
    reg_expect(R_POLICY0 + 12'(4 * c), c < 3 ? ACT_IRQ : ACT_FREEZE, 32'h7, $sformatf("%s: POLICY%0d", what, c));
  reg_expect(R_ERR_MASK, 32'hFFFF, 32'h0000_FFFF, {what, ": ERR_MASK"});
  reg_expect(R_ERRLOG_STATUS, 0, 32'h0001_3F7F, {what, ": ERRLOG_STATUS"});
  reg_expect(R_REGION0_BASE_LO + 12'h8, 0, 32'h00FF_FFFF, {what, ": REGION0_PAGES"});
  reg_expect(R_RING_PAGES, 0, 32'h00FF_FFFF, {what, ": RING_PAGES"});
  reg_expect(R_META_SLOT_PAGES, 0, 32'h00FF_FFFF, {what, ": META_SLOT_PAGES"});
  for (int m = 0; m < 8; m++) reg_expect(R_MRAM0 + 12'(4 * m), 0, 32'hFFFF_FFFF, $sformatf("%s: MRAM layout %0d", what, m));
  for (int n = 0; n < 16; n++) reg_expect(R_CNT0 + 12'(4 * n), 0, 32'hFFFF_FFFF, $sformatf("%s: CNT%0d", what, n));
  reg_expect(R_REDO_STATUS, 0, 32'hFFFF_FFFF, {what, ": REDO_STATUS"});
  reg_expect(R_SB_SEQ_LO, 0, 32'hFFFF_FFFF, {what, ": SB_SEQ_LO"});
  reg_expect(R_REDO_GEN, 0, 32'hFFFF_FFFF, {what, ": REDO_GEN"});
  reg_expect(R_FREE_PLACES, 0, 32'hFFFF_FFFF, {what, ": FREE_PLACES"});
  reg_expect(R_RESTORE_STATUS, 0, 32'hFFFF_FFFF, {what, ": RESTORE_STATUS"});
  reg_expect(R_RESTORE_SEQ_LO, 0, 32'hFFFF_FFFF, {what, ": RESTORE_SEQ_LO"});
  check(irq === 1'b0 && quiesce_req === 1'b0, $sformatf("%s: o_irq %b, o_quiesce_req %b after the reset", what, irq,
        quiesce_req));
endtask

// Reset in the middle of a job. Outputs low from the second reset cycle
// (+STRICT_RESET), an APB read in the first cycle after it, an L2 write to a
// protected line accepted within 256 cycles and not logged, registers at their
// reset values and the superblocks as they were.
task automatic rst_in_job(input int cycles, input string what);
  logic [31:0] d;
  logic [127:0] sb_before[2][16];
  bit err, sb_moved;
  int seq, n, rc0, records0, sbw0, bad;
  for (int s = 0; s < 2; s++) for (int i = 0; i < 16; i++) sb_before[s][i] = mbeat(30'(s * 4096 + i * 16));
  sbw0 = sbw_n;
  rc0 = reset_checks;
  @(posedge clk);
  rst_n <= 1'b0;
  repeat (cycles) @(posedge clk);
  check(reset_checks >= rc0 + cycles - 2, $sformatf("%s: %0d reset cycles checked", what, reset_checks - rc0));
  u_ref.reset_state();
  records0 = u_mon.records;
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
  u_ref.resync();
  u_l2.write_line(1, {prot_line(3), 6'd0}, rand_line(), seq);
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

  // MRAM keeps its contents. A superblock still open at the reset may have landed.
  sb_moved = sbw_n != sbw0 && sbw_resp[(sbw_n-1)%MCK_SBLOG] < 0;
  bad = 0;
  for (int s = 0; s < 2; s++)
  for (int i = 0; i < 16; i++) if (mbeat(30'(s * 4096 + i * 16)) !== sb_before[s][i]) bad++;
  check(sb_moved || bad == 0, $sformatf("%s: %0d superblock beats changed across the reset", what, bad));

  // Disabled and holding no checkpoint: a rollback is refused as not enabled
  reg_write(R_CMD, 32'h102);
  reg_expect(R_PROG_ERR, 13, 32'h0000_00FF, {what, ": PROG_ERR of a rollback after the reset"});
  check(quiesce_req === 1'b0, {what, ": quiesce raised by a rollback while disabled"});
  reg_write(R_PROG_ERR, 0);
  irq_clear_all();
endtask

// Restore from the disabled state after the reset, with every restore check
task automatic rst_restore(input string what);
  rs_program(RS_PAGES, RS_RATIO);
  rs_prepare(0, 0, what);
  check(rs_chosen >= 0, {what, ": no recovery point after the reset"});
  check(rs_chosen < 0 || rs_pick[rs_chosen] == rs_prefix[rs_chosen], {what, ": position 0 did not take the newest point"});
  rs_command(0, what);
  rs_finish(what, -1);
  rs_resume(what);
endtask

// -----------------------------------------------------------------------------
// reset_mid_restore
// -----------------------------------------------------------------------------
// Reset during the apply pass of a restore of position 1, after a seeded number
// of lines, so that RESTORE_STATUS holds a state and a position at the reset
task automatic t_reset_mid_restore();
  int lines, n;
  rs_chain(2, 96);
  redo_traffic(64, 4);
  l2_idle();
  rs_prepare(1, 1, "first restore");
  check(rs_chosen >= 0, "first restore: no recovery point");
  lines = 8 + urand(mr_p / 2);
  rs_command(1, "first restore");
  n = 0;
  while (u_mon.recov_writes - rs_recov0 < lines && n < RS_WAIT) begin
    @(posedge clk);
    n++;
  end
  check(u_mon.recov_writes - rs_recov0 >= lines, $sformatf("first restore: %0d of %0d lines written",
        u_mon.recov_writes - rs_recov0, lines));
  check(quiesce_req === 1'b1 && sbw_n == rs_sbw0, $sformatf(
        "first restore: reset not inside the apply pass (quiesce %b, %0d superblocks written)", quiesce_req,
        sbw_n - rs_sbw0));
  $display("reset_mid_restore: reset after %0d restored lines", u_mon.recov_writes - rs_recov0);
  sbw_rs_first = -1;
  rst_in_job(6, "reset in the restore");
  mram_check("after the reset in the restore", 1);
  rst_restore("restore after the reset");
  redo_end("reset_mid_restore");
endtask

// -----------------------------------------------------------------------------
// reset_mid_copy
// -----------------------------------------------------------------------------
// Reset while the copier copies T(g), with L2 writes in flight
task automatic t_reset_mid_copy();
  int g, c0;
  logic [31:0] st;
  rs_chain(2, 96);
  write_all_lines(1);
  l2_idle();
  next_boundary("boundary before the copy", g);
  c0 = mp_pool_aw[MSRC_COPY];
  checkpoint();
  wait_mram_aw(MSRC_COPY, mr_pool_base, mr_pool_base + 30'(mr_pool_lines * 64), 200000, "copier start");
  wait_cycles(urand(400));
  reg_read(R_REDO_STATUS, st);
  check(st[7], $sformatf("copier not running at the reset (REDO_STATUS %h)", st));
  redo_traffic(48, 4);
  wait_cycles(20);
  check(u_l2.n_out > 0, "no L2 traffic in flight at the reset");
  $display("reset_mid_copy: reset after %0d copier pool writes", mp_pool_aw[MSRC_COPY] - c0);
  rst_in_job(6, "reset in the copy");
  mram_check("after the reset in the copy", 1);
  rst_restore("restore after the reset");
  redo_end("reset_mid_copy");
endtask

// -----------------------------------------------------------------------------
// Selection
// -----------------------------------------------------------------------------
initial begin
  test_names.push_back("reset_mid_restore");
  test_names.push_back("reset_mid_copy");
end

initial begin : run_reset_mid_restore
  wait (tests_go);
  if (test_name == "reset_mid_restore") begin
    t_reset_mid_restore();
    finish_test();
  end
end

initial begin : run_reset_mid_copy
  wait (tests_go);
  if (test_name == "reset_mid_copy") begin
    t_reset_mid_copy();
    finish_test();
  end
end
