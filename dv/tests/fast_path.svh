// =============================================================================
// fast_path.svh : added latency and throughput of logged writes
// =============================================================================

task automatic t_fast_path();
  int seq, seq0, seq1, n;
  longint lat_dut, lat_dir, worst;
  real added, rate;
  logic [511:0] d;
  basic_start(16, 32);
  u_dram.set_timing(10, 10, 0, 0);
  u_direct.u_dram.set_timing(10, 10, 0, 0);

  // Log the lines once
  for (int i = 0; i < 128; i++) write_rand_line(i % 16, DATA_BASE + 36'(i * 64));
  l2_idle();

  // One write at a time through both paths
  n = 32;
  lat_dut = 0;
  lat_dir = 0;
  worst = 0;
  for (int i = 0; i < n; i++) begin
    d = rand_line();
    u_l2.write_line(1, DATA_BASE + 36'(i * 64), d, seq);
    u_l2.wait_done(seq);
    lat_dut += u_l2.t_done[seq%65536] - u_l2.t_acc[seq%65536];
    u_direct.u_l2.write_line(1, DATA_BASE + 36'(i * 64), d, seq1);
    u_direct.u_l2.wait_done(seq1);
    lat_dir += u_direct.u_l2.t_done[seq1%65536] - u_direct.u_l2.t_acc[seq1%65536];
    if ((u_l2.t_done[seq%65536] - u_l2.t_acc[seq%65536]) - (u_direct.u_l2.t_done[seq1%65536] - u_direct.u_l2.t_acc[seq1%65536]) > worst)
      worst = (u_l2.t_done[seq%65536] - u_l2.t_acc[seq%65536]) - (u_direct.u_l2.t_done[seq1%65536] - u_direct.u_l2.t_acc[seq1%65536]);
    wait_cycles(4);
  end
  added = real'(lat_dut - lat_dir) / n;
  $display("FIGURE fast_path added_latency %0.2f cycles (worst %0d, direct %0.1f) target <= 2 : %s",
           added, worst, real'(lat_dir) / n, worst <= 2 ? "PASS" : "FAIL");
  check(worst <= 2, $sformatf("added write latency %0d cycles, target 2", worst));

  // Back-to-back full-line writes to logged lines
  n = 128;
  for (int i = 0; i < n; i++) begin
    u_l2.write_line(i % 16, DATA_BASE + 36'(i * 64), rand_line(), seq);
    if (i == 0) seq0 = seq;
  end
  l2_idle();
  rate = real'(u_l2.t_done[seq%65536] - u_l2.t_done[seq0%65536]) / (n - 1);
  $display("FIGURE fast_path throughput %0.2f cycles per line target <= 4 : %s", rate,
           rate <= 4.0 ? "PASS" : "FAIL");
  check(rate <= 4.0, $sformatf("logged-write throughput %0.2f cycles per line, target 4", rate));
  check(u_mon.records == 128, $sformatf("%0d records for 128 lines", u_mon.records));
  compare_dram("fast_path");
  end_checks();
endtask
