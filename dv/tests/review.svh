// =============================================================================
// review.svh : hint latency bound and error log under load
// =============================================================================

// -----------------------------------------------------------------------------
// Record AW tracking
// -----------------------------------------------------------------------------
// Record AWs are queued with their cycle and matched, in order, to the records
// the DRAM monitor completes, which gives the AW cycle of each record's line.
longint      rv_rec_aw_q  [$];
int          rv_rec_seen;
longint      rv_hint_fire [logic [29:0]];
longint      rv_hint_aw   [logic [29:0]];

bit          rv_trace;

initial begin
  rv_rec_seen = 0;
  rv_trace    = $test$plusargs("HINT_TRACE");
end

always @(posedge clk) begin
  if (!rst_n) begin
    rv_rec_aw_q.delete();
    rv_rec_seen = 0;
  end else begin
    if (d_awvalid === 1'b1 && d_awready === 1'b1 && d_awid[7:6] == 2'd1)
      rv_rec_aw_q.push_back(cycle);
    if (hint_valid === 1'b1 && hint_ready === 1'b1 && !rv_hint_fire.exists(hint_addr[35:6]))
      rv_hint_fire[hint_addr[35:6]] = cycle;
    // DRAM traffic while a hint is open, with +HINT_TRACE
    if (rv_trace && rv_hint_fire.size() > rv_hint_aw.size()) begin
      if (d_arvalid === 1'b1 && d_arready === 1'b1)
        $display("[%0d] HINT_TRACE AR id %h addr %h len %0d", cycle, d_arid, d_araddr, d_arlen);
      if (d_awvalid === 1'b1 && d_awready === 1'b1)
        $display("[%0d] HINT_TRACE AW id %h addr %h len %0d", cycle, d_awid, d_awaddr, d_awlen);
    end
    while (rv_rec_seen < u_mon.h_n && rv_rec_aw_q.size() > 0) begin
      logic [29:0] line;
      longint      aw_cycle;
      line     = u_mon.h_line[rv_rec_seen%8192];
      aw_cycle = rv_rec_aw_q.pop_front();
      if (rv_hint_fire.exists(line) && !rv_hint_aw.exists(line)) rv_hint_aw[line] = aw_cycle;
      rv_rec_seen++;
    end
  end
end

// -----------------------------------------------------------------------------
// Hint bound
// -----------------------------------------------------------------------------
// Cycles from the hint handshake to the AW of its record, for DRAM latency L:
// up to four node fills and the old-line read in series, plus queueing
localparam int HINT_BOUND_PER_L = 6;
localparam int HINT_BOUND_BASE = 200;

function automatic longint hint_bound_cycles(input int latency);
  return longint'(HINT_BOUND_PER_L) * latency + HINT_BOUND_BASE;
endfunction

task automatic hint_measure(input logic [35:0] a, input string what, inout longint worst,
                            inout int late);
  longint took;
  if (!rv_hint_fire.exists(a[35:6]) || !rv_hint_aw.exists(a[35:6])) begin
    check(0, $sformatf("%s: hint at %h has no record", what, a));
    late++;
  end else begin
    took = rv_hint_aw[a[35:6]] - rv_hint_fire[a[35:6]];
    $display("INFO hint_bound %s hint %h accepted at %0d, record AW after %0d cycles", what, a,
             rv_hint_fire[a[35:6]], took);
    if (took > worst) worst = took;
    if (took > hint_bound_cycles(40)) late++;
  end
endtask

task automatic t_hint_bound();
  logic [35:0] hints[$];
  logic [35:0] a;
  longint lone_worst, load_worst;
  int late, n_hints, writes;
  basic_start(16, 32);
  u_dram.set_timing(40, 40, 0, 0);
  lone_worst = 0;
  load_worst = 0;
  late = 0;

  // Lone hints, nothing else in flight
  for (int i = 0; i < 8; i++) begin
    a = DATA_BASE + 36'((i * 32 + 31) * 64);
    u_hint.push(a);
    wait_cycles(3000);
    hint_measure(a, "lone", lone_worst, late);
  end

  // Hints among first writes streaming to other lines
  n_hints = 0;
  writes  = 0;
  fork
    begin
      for (int i = 0; i < 640; i++) begin
        a = DATA_BASE + 36'(((i * 37 + 11) % 1024) * 64);
        if (((i * 37 + 11) % 32) == 31) continue;
        write_rand_line(i % 16, a);
        writes++;
      end
    end
    begin
      wait_cycles(200);
      for (int i = 0; i < 24; i++) begin
        a = DATA_BASE + 36'(((i + 8) * 32 + 31) * 64);
        hints.push_back(a);
        u_hint.push(a);
        n_hints++;
        wait_cycles(150 + urand(100));
      end
    end
  join
  l2_idle();
  wait_cycles(4000);
  foreach (hints[i]) hint_measure(hints[i], "loaded", load_worst, late);

  $display("FIGURE hint_bound lone %0d, loaded %0d cycles (%0d hints, %0d writes), bound %0d at L 40 : %s",
           lone_worst, load_worst, n_hints, writes, hint_bound_cycles(40), late == 0 ? "PASS" : "FAIL");
  check(late == 0, $sformatf("%0d hints over the bound of %0d cycles", late, hint_bound_cycles(40)));
  end_checks();
endtask

// -----------------------------------------------------------------------------
// Selection
// -----------------------------------------------------------------------------
initial begin
  test_names.push_back("hint_bound");
end

initial begin : run_hint_bound
  wait (tests_go);
  if (test_name == "hint_bound") begin
    t_hint_bound();
    finish_test();
  end
end
