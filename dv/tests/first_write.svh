// =============================================================================
// first_write.svh : first-write rate at DRAM latency 40
// =============================================================================

localparam int FIRST_WRITE_LINES = 512;
localparam real FIRST_WRITE_TARGET = 12.0;

task automatic first_write_run(input string name, input bit new_page);
  int seq, seq0, n, pages;
  real spacing, whole;
  logic [35:0] a;

  n = FIRST_WRITE_LINES;
  pages = SNAP_LINES / 64;
  basic_start(pages, 32);
  u_dram.set_timing(40, 40, 0, 0);

  // Every write a first write
  // The testbench follows 64 protected pages, so the page walk wraps every 64
  // writes and each pass moves eight lines on within the page.
  for (int i = 0; i < n; i++) begin
    if (new_page) a = DATA_BASE + 36'((i % pages) * 4096 + ((i + (i / pages) * 8) % 64) * 64);
    else a = DATA_BASE + 36'(i * 64);
    u_l2.write_line(i % 16, a, rand_line(), seq);
    if (i == 0) seq0 = seq;
  end
  l2_idle();

  // Rates
  spacing = real'(u_l2.t_done[seq%65536] - u_l2.t_done[seq0%65536]) / (n - 1);
  whole   = real'(u_l2.t_done[seq%65536] - u_l2.t_acc[seq0%65536]) / n;
  $display("FIGURE %s spacing %0.2f cycles per line (B to B over %0d lines) target <= 12 : %s", name,
           spacing, n, spacing <= FIRST_WRITE_TARGET ? "PASS" : "FAIL");
  $display("FIGURE %s whole %0.2f cycles per line (first AW to last B over %0d lines) target <= 12 : %s",
           name, whole, n, whole <= FIRST_WRITE_TARGET ? "PASS" : "FAIL");
  check(spacing <= FIRST_WRITE_TARGET,
        $sformatf("first-write spacing %0.2f cycles per line, target 12", spacing));
  check(whole <= FIRST_WRITE_TARGET,
        $sformatf("first-write rate from the first AW %0.2f cycles per line, target 12", whole));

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
