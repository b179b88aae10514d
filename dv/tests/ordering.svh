// =============================================================================
// ordering.svh : same-line writes across an interval advance
// =============================================================================

// Old data of the newest record for a line in an interval, from DRAM
task automatic record_old_data(input logic [35:0] a, input int gin, output bit found,
                               output logic [511:0] old);
  logic [35:0] pos;
  found = 0;
  old   = '0;
  for (int i = u_mon.h_n - 1; i >= 0 && i >= u_mon.h_n - 8192; i--) begin
    if (u_mon.h_line[i%8192] == a[35:6] && u_mon.h_gin[i%8192] == gin) begin
      pos = u_mon.h_pos[i%8192];
      for (int b = 0; b < 4; b++) old[128*b+:128] = u_dram.peek_beat(pos + 36'(16 * (b + 1)));
      found = 1;
      return;
    end
  end
endtask

function automatic int records_for(input logic [35:0] a);
  int n;
  n = 0;
  for (int i = 0; i < u_mon.h_n && i < 8192; i++) if (u_mon.h_line[i] == a[35:6]) n++;
  return n;
endfunction

// W0 hits the filter and is still without its B when W1 of the next interval misses
task automatic t_old_read_order();
  logic [35:0] a;
  logic [511:0] w0, old;
  int seq0, seq1, prior, aw_before;
  bit found;
  basic_start(16, 32);
  u_dram.set_timing(10, 10, 0, 0);
  a = DATA_BASE + 36'h1C0;
  write_rand_line(1, a);
  l2_idle();
  check(u_mon.records == 1, "first write not logged");

  // W0 reaches the store only with its B, 200 cycles late
  u_dram.hold_write(0, a, 200);
  aw_before = u_dram.n_aw[0];
  w0 = rand_line();
  u_l2.write_line(1, a, w0, seq0);
  while (u_dram.n_aw[0] == aw_before) @(posedge clk);
  prior = u_ref.advances;
  reg_write(R_CMD, 32'h1);
  wait_advance(prior, "advance behind W0");
  check(!u_l2.c_done[seq0%65536], "W0 had its B before the advance");
  u_l2.write_line(2, a, rand_line(), seq1);
  l2_idle();
  check(u_dram.holds_done == 1, "W0 was not held");

  // The new interval's record holds W0, and so does the line after the rollback
  record_old_data(a, u_ref.cur_gin, found, old);
  check(found, "no record for the second interval");
  check(!found || old === w0, "record of the second interval does not hold W0's data");
  rollback(1, 1);
  compare_dram("after the rollback over W1");
  check(u_dram.peek_line(a) === w0, "rollback did not restore W0's data");
  end_checks();
endtask

// A first write whose decision is still open at the advance
task automatic t_filter_fill_advance();
  logic [35:0] a;
  logic [511:0] w0, old;
  logic [31:0] hits0, hits1, trie0, trie1;
  int seq0, seq1, prior, gin0;
  bit found;
  basic_start(16, 32);
  u_dram.set_timing(200, 200, 0, 0);
  a = DATA_BASE + 36'h2C0;
  gin0 = u_ref.cur_gin;
  w0 = rand_line();
  u_l2.write_line(1, a, w0, seq0);
  while (u_l2.t_acc[seq0%65536] < 0) @(posedge clk);
  prior = u_ref.advances;
  reg_write(R_CMD, 32'h1);
  wait_advance(prior, "advance behind the first write");
  check(!u_l2.c_done[seq0%65536], "first write finished before the advance");
  reg_read(R_CNT0 + 12'd4, hits0);
  reg_read(R_CNT0 + 12'd12, trie0);

  // The next interval logs the line again, then hits
  u_l2.write_line(2, a, rand_line(), seq1);
  l2_idle();
  reg_read(R_CNT0 + 12'd4, hits1);
  reg_read(R_CNT0 + 12'd12, trie1);
  check(hits1 == hits0 && trie1 == trie0, $sformatf(
        "first write of the new interval hit (filter %0d, trie %0d)", hits1 - hits0, trie1 - trie0
        ));
  u_l2.write_line(3, a, rand_line(), seq1);
  l2_idle();
  reg_read(R_CNT0 + 12'd4, hits1);
  reg_read(R_CNT0 + 12'd12, trie1);
  check(hits1 + trie1 == hits0 + trie0 + 1, "second write of the new interval did not hit");
  check(records_for(a) == 2, $sformatf("%0d records for the line over two intervals", records_for(a)
        ));
  record_old_data(a, gin0 + 1, found, old);
  check(found && old === w0, "record of the new interval does not hold the first write");
  u_dram.set_timing(10, 10, 0, 0);
  rollback(1, 1);
  compare_dram("after the rollback");
  end_checks();
endtask

// A lone hint, with nothing behind it, is logged in its own interval
task automatic t_hint_alone();
  basic_start(16, 32);
  u_hint.push(DATA_BASE + 36'h240);
  l2_idle();
  wait_cycles(1000);
  checkpoint();
  wait_cycles(1000);
  check(records_for(DATA_BASE + 36'h240) == 1, $sformatf(
        "%0d records for a lone hint", records_for(DATA_BASE + 36'h240)));
  end_checks();
endtask
