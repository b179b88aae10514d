// =============================================================================
// first_write.svh : first-write rate at DRAM latency 40
// =============================================================================

task automatic first_write_run(input string name, input bit new_page);
  int seq, seq0, n;
  real rate, whole;
  logic [35:0] a;
  basic_start(64, 32);
  u_dram.set_timing(40, 40, 0, 0);
  n = new_page ? 64 : 512;
  for (int i = 0; i < n; i++) begin
    a = new_page ? DATA_BASE + 36'(i * 4096 + (i % 64) * 64) : DATA_BASE + 36'(i * 64);
    u_l2.write_line(i % 16, a, rand_line(), seq);
    if (i == 0) seq0 = seq;
  end
  l2_idle();
  whole = real'(u_l2.t_done[seq%65536] - u_l2.t_acc[seq0%65536]) / n;
  rate  = real'(u_l2.t_done[seq%65536] - u_l2.t_done[seq0%65536]) / (n - 1);
  $display(
      "FIGURE %s %0.2f cycles per line (B spacing over %0d lines, %0.2f from first AW) target <= 12 : %s",
      name, rate, n, whole, rate <= 12.0 ? "PASS" : "FAIL");
  check(rate <= 12.0, $sformatf("first-write rate %0.2f cycles per line, target 12", rate));
  check(u_mon.records == n, $sformatf("%0d records for %0d first writes", u_mon.records, n));
  compare_dram(name);
  end_checks();
endtask

task automatic t_first_write_seq();
  first_write_run("first_write_seq", 0);
endtask

task automatic t_first_write_page();
  first_write_run("first_write_page", 1);
endtask
