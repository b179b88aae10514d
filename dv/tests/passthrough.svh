// =============================================================================
// passthrough.svh : disabled engine passes random traffic
// =============================================================================

task automatic t_passthrough();
  logic [35:0] a;
  set_dram_random(1);
  set_l2_random(1);
  for (int i = 0; i < 400; i++) begin
    a = DATA_BASE + 36'(urand(512) * 64);
    if (urand(3) == 0) read_line(urand(16), a);
    else write_rand_legal(urand(16), a);
  end
  l2_idle();
  compare_dram("passthrough");
  check(u_ref.reads_checked > 100, "too few reads compared");
  check(u_mon.records == 0, "records written while disabled");
endtask
