// =============================================================================
// smoke.svh : start, logged writes and read-back
// =============================================================================

task automatic t_smoke();
  basic_start(16, 32);
  for (int i = 0; i < 64; i++) write_rand_line(i % 8, DATA_BASE + 36'(i * 64));
  for (int i = 0; i < 16; i++) write_rand_line(9, DATA_BASE + 36'h8_0000 + 36'(i * 64));
  for (int i = 0; i < 32; i++) write_rand_legal(i % 4, DATA_BASE + 36'(i * 64));
  l2_idle();
  for (int i = 0; i < 64; i++) read_line(i % 16, DATA_BASE + 36'(i * 64));
  for (int i = 0; i < 16; i++) read_line(3, DATA_BASE + 36'h8_0000 + 36'(i * 64));
  l2_idle();
  check(u_ref.reads_checked == 80 * 4, $sformatf("%0d read beats compared", u_ref.reads_checked));
  check(u_mon.records == 64, $sformatf("%0d records for 64 first writes", u_mon.records));
  reg_expect(R_CNT0 + 12'd0, 32'd96, 32'hFFFF_FFFF, "protected writes decided");
  reg_expect(R_CNT0 + 12'd8, 32'd64, 32'hFFFF_FFFF, "undo records acknowledged");
  compare_dram("smoke");
  end_checks();
endtask
