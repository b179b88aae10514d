// =============================================================================
// intervals.svh : hints, filter, collisions and illegal bursts
// =============================================================================

task automatic t_hint_then_write();
  basic_start(16, 32);
  for (int i = 0; i < 32; i++) u_hint.push(DATA_BASE + 36'(i * 64));
  u_hint.push(DATA_BASE + 36'h8_0000);
  l2_idle();
  wait_cycles(500);
  check(u_mon.records == 32, $sformatf("%0d records for 32 hints", u_mon.records));
  for (int i = 0; i < 32; i++) write_rand_line(i % 16, DATA_BASE + 36'(i * 64));
  l2_idle();
  check(u_mon.records == 32, "writes after hints logged again");
  checkpoint();
  for (int i = 0; i < 8; i++) begin
    write_rand_line(i, DATA_BASE + 36'(i * 64));
    u_hint.push(DATA_BASE + 36'(i * 64));
  end
  l2_idle();
  wait_cycles(500);
  check(u_mon.records == 40, $sformatf("%0d records after write then hint", u_mon.records));
  reg_expect(R_CNT0 + 12'd16, 32'd40, 32'hFFFF_FFFF, "protected hints decided");
  rollback(2, 1);
  compare_dram("hint");
  end_checks();
endtask

// Lines 32 KB apart share filter set bits [8:0]
task automatic t_filter_evict_rewrite();
  logic [31:0] hits;
  basic_start(64, 32);
  for (int pass = 0; pass < 3; pass++)
    for (int k = 0; k < 8; k++) write_rand_line(k, DATA_BASE + 36'(k * 32768 + 64 * 5));
  l2_idle();
  check(u_mon.records == 8, $sformatf("%0d records for 8 lines of one set", u_mon.records));
  reg_read(R_CNT0 + 12'd12, hits);
  check(hits >= 4, $sformatf("trie hits %0d after evictions", hits));
  checkpoint();
  for (int k = 7; k >= 0; k--) write_rand_line(k, DATA_BASE + 36'(k * 32768 + 64 * 5));
  for (int k = 0; k < 8; k++) write_rand_line(k, DATA_BASE + 36'(k * 32768 + 64 * 5));
  l2_idle();
  check(u_mon.records == 16, $sformatf("%0d records after the second interval", u_mon.records));
  rollback(1, 1);
  compare_dram("filter rewrite");
  end_checks();
endtask

task automatic t_same_line_collisions();
  logic [35:0] a;
  basic_start(16, 32);
  set_dram_random(1);
  for (int round = 0; round < 3; round++) begin
    fork
      begin
        for (int i = 0; i < 300; i++) begin
          a = DATA_BASE + 36'(urand(4) * 64);
          case (urand(
              4
          ))
            0: read_line(urand(64), a);
            1: u_hint.push(a);
            default: write_rand_legal(urand(64), a);
          endcase
        end
      end
      begin
        wait_cycles(300);
        checkpoint();
      end
    join
    l2_idle();
    compare_dram($sformatf("collisions round %0d", round));
  end
  check(u_mon.order_checks > 500, "few ordering checks ran");
  rollback(2, 1);
  compare_dram("collisions rollback");
  end_checks();
endtask

task automatic t_illegal_bursts();
  int seq;
  basic_start(16, 32);
  for (int i = 0; i < 16; i++) begin
    u_l2.st_data[i] = {4{trnd()}};
    u_l2.st_strb[i] = 16'hFFFF;
  end
  u_l2.write(1, DATA_BASE + 36'h40, 3, 4, 0, 2, seq);
  u_l2.write(2, DATA_BASE + 36'h0A0, 3, 4, 1, 2, seq);
  u_l2.write(3, DATA_BASE + 36'h100, 7, 4, 1, 2, seq);
  u_l2.write(4, DATA_BASE + 36'h140, 3, 3, 1, 2, seq);
  u_l2.write(5, DATA_BASE + 36'h180, 2, 4, 2, 2, seq);
  u_l2.write(6, DATA_BASE + 36'h8_0000, 0, 4, 0, 2, seq);
  l2_idle();
  check(u_mon.records == 0, "an illegal burst was logged");
  check(u_mon.write_checks == 0, "an illegal burst reached DRAM");
  compare_dram("illegal bursts");
  u_l2.write(1, DATA_BASE + 36'h60, 1, 4, 2, 0, seq);
  u_l2.write(1, DATA_BASE + 36'h90, 1, 4, 1, 0, seq);
  l2_idle();
  check(u_mon.records == 2, "legal writes after illegal ones not logged");
  compare_dram("legal after illegal");
  end_checks();
endtask
