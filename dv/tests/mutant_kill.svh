// =============================================================================
// mutant_kill.svh : added latency of every write in a logged stream
// =============================================================================

localparam int STREAM_LINES = 128;
localparam int STREAM_WRITES = 600;

// Queue one write on the engine and on the direct connection in the same cycle
task automatic stream_write(input int id, input logic [35:0] addr, input int len, output int seq,
                            output int seq_direct);
  logic [511:0] d;
  d = rand_line();
  for (int b = 0; b < 4; b++) begin
    u_l2.st_data[b] = d[128*b+:128];
    u_l2.st_strb[b] = 16'hFFFF;
    u_direct.u_l2.st_data[b] = d[128*b+:128];
    u_direct.u_l2.st_strb[b] = 16'hFFFF;
  end
  u_l2.write(id, addr, len, 4, 1, 0, seq);
  u_direct.u_l2.write(id, addr, len, 4, 1, 0, seq_direct);
endtask

task automatic t_stream_latency();
  int seq[STREAM_WRITES];
  int seq_direct[STREAM_WRITES];
  int len, gap, added, worst, late;
  longint sum_added;
  logic [35:0] a;
  basic_start(16, 32);
  u_dram.set_timing(10, 10, 0, 0);
  u_direct.u_dram.set_timing(10, 10, 0, 0);

  // Log the lines once
  for (int i = 0; i < STREAM_LINES; i++) write_rand_line(i % 16, DATA_BASE + 36'(i * 64));
  l2_idle();

  // Paced stream of INCR writes from the line start, one to four beats
  // Consecutive writes never share a line, so no write waits on a hazard.
  for (int i = 0; i < STREAM_WRITES; i++) begin
    a   = DATA_BASE + 36'(((i * 37) % STREAM_LINES) * 64);
    len = urand(4) == 0 ? urand(3) : 3;
    stream_write(urand(16), a, len, seq[i], seq_direct[i]);
    case (urand(4))
      0, 1: gap = len + 1;
      2: gap = urand(3);
      default: gap = len + 1 + urand(8);
    endcase
    wait_cycles(gap);
  end
  l2_idle();
  u_direct.u_l2.wait_idle();
  wait_cycles(20);

  // Per-write comparison
  worst = 0;
  late = 0;
  sum_added = 0;
  for (int i = 0; i < STREAM_WRITES; i++) begin
    added = (u_l2.t_done[seq[i]%65536] - u_l2.t_acc[seq[i]%65536]) -
        (u_direct.u_l2.t_done[seq_direct[i]%65536] - u_direct.u_l2.t_acc[seq_direct[i]%65536]);
    sum_added += added;
    if (added > worst) worst = added;
    if (added > 2) begin
      late++;
      if (late <= 5) $display("[%0d] write %0d: added latency %0d cycles", cycle, i, added);
    end
  end
  $display("FIGURE stream_latency added_latency %0.2f cycles (worst %0d over %0d writes) target <= 2 : %s",
           real'(sum_added) / STREAM_WRITES, worst, STREAM_WRITES, worst <= 2 ? "PASS" : "FAIL");
  check(late == 0, $sformatf("%0d writes with added latency above 2 cycles, worst %0d", late, worst));

  check(u_mon.records == STREAM_LINES, $sformatf("%0d records for %0d lines", u_mon.records, STREAM_LINES));
  compare_dram("stream_latency");
  end_checks();
endtask

initial test_names.push_back("stream_latency");

initial begin : run_stream_latency
  wait (tests_go);
  if (test_name == "stream_latency") begin
    t_stream_latency();
    finish_test();
  end
end
