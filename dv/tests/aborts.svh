// =============================================================================
// aborts.svh : ring limits, AXI errors and corruption
// =============================================================================

task automatic wait_advance(input int prior, input string what);
  int n;
  n = 0;
  while (u_ref.advances == prior && n < 50000) begin
    @(posedge clk);
    n++;
  end
  check(u_ref.advances != prior, {what, ": no checkpoint"});
endtask

task automatic t_ring_overflow();
  int prior;
  basic_start(32, 16);
  prior = u_ref.advances;
  for (int i = 0; i < 900; i++) write_rand_line(i % 16, DATA_BASE + 36'(i * 64));
  l2_idle();
  check(u_ref.overflows == 1, "model saw no overflow");
  wait_advance(prior, "ring overflow");
  expect_event(EV_RING_OVERFLOW, -1, "ring overflow");
  irq_expect(IRQ_INTERVAL_ABORTED, 1, "ring overflow");
  expect_retained("after overflow");
  rollback(2, 0);
  for (int i = 0; i < 50; i++) write_rand_line(i % 16, DATA_BASE + 36'(i * 64));
  l2_idle();
  rollback(1, 1);
  compare_dram("after overflow");
  end_checks();
endtask

task automatic t_ring_wrap_drop();
  basic_start(32, 16);
  for (int i = 0; i < 500; i++) write_rand_line(i % 16, DATA_BASE + 36'(i * 64));
  l2_idle();
  checkpoint();
  for (int i = 0; i < 500; i++) write_rand_line(i % 16, DATA_BASE + 36'((1000 + i) * 64));
  l2_idle();
  check(u_ref.dropped == 1, "model dropped no interval");
  expect_event(EV_CKPT_DROPPED, -1, "wrap");
  irq_expect(IRQ_CKPT_DROPPED, 1, "wrap");
  reg_expect(R_CNT0 + 12'd36, 32'd1, 32'hFFFF_FFFF, "intervals dropped");
  expect_retained("after wrap");
  rollback(2, 0);
  rollback(1, 1);
  compare_dram("after wrap");
  end_checks();
endtask

task automatic axi_err_run(input bit on_write);
  int prior, errs;
  logic [35:0] a;
  basic_start(16, 32);
  for (int i = 0; i < 20; i++) write_rand_line(i % 16, DATA_BASE + 36'(i * 64));
  l2_idle();
  checkpoint();
  a = DATA_BASE + 36'(200 * 64);
  u_dram.add_err(on_write, 1, a, on_write, 1);
  prior = u_ref.advances;
  errs  = u_dram.n_err_resp;
  write_rand_line(3, a);
  for (int i = 0; i < 20; i++) write_rand_line(i % 16, DATA_BASE + 36'((300 + i) * 64));
  while (u_dram.n_err_resp == errs) @(posedge clk);
  u_ref.abort_current();
  l2_idle();
  wait_advance(prior, "AXI error");
  expect_event(EV_UNDO_AXI_ERR, on_write ? 1 : 0, "AXI error");
  irq_expect(IRQ_INTERVAL_ABORTED, 1, "AXI error");
  expect_retained("after AXI error");
  rollback(2, 0);
  for (int i = 0; i < 20; i++) write_rand_line(i % 16, DATA_BASE + 36'(i * 64));
  l2_idle();
  rollback(1, 1);
  compare_dram("after AXI error");
  end_checks();
endtask

task automatic t_axi_err_old_read();
  axi_err_run(0);
endtask

task automatic t_axi_err_record_write();
  axi_err_run(1);
endtask

// Corrupt one record of the newest interval, then roll back over it
task automatic corrupt_rollback(input int first_bit, input int nbits, input string what);
  int prior, pick, writes, e0;
  bit found;
  logic [31:0] d0, addr;
  logic [35:0] rec;
  for (int i = 0; i < 40; i++) write_rand_line(i % 16, DATA_BASE + 36'((urand(1024)) * 64));
  l2_idle();
  pick = u_mon.h_n - 1 - urand(8);
  rec  = u_mon.h_pos[pick%8192];
  u_dram.flip_bits(rec, first_bit, nbits);
  e0     = errors;
  prior  = u_ref.advances;
  writes = u_mon.recov_writes;
  irq_clear_all();
  u_ref.rb_depth = 1;
  u_ref.rb_expect_fail = 1;
  reg_write(R_CMD, 32'h102);
  wait_advance(prior, what);
  wait_cycles(8);
  find_event(EV_RECORD_BAD, -1, 8, found, d0, addr);
  check(found && d0[16] == 1'b1, $sformatf("%s: no RECORD_BAD with the CRC bit", what));
  check(!found || addr == rec[31:0], $sformatf(
        "%s: RECORD_BAD address %h, record at %h", what, addr, rec));
  irq_expect(IRQ_ROLLBACK_FAILED, 1, what);

  // The undo-only part checks every record before it writes a line
  if (REDO_EN != 0) begin
    expect_event(EV_ROLLBACK_ESCALATE, -1, what);
    u_ref.resync();
  end else begin
    expect_event(EV_ROLLBACK_REFUSED, 2, what);
    expect_no_event(EV_ROLLBACK_ESCALATE, what);
    check(u_mon.recov_writes == writes, $sformatf(
          "%s: %0d lines written by a refused rollback", what, u_mon.recov_writes - writes));
    u_ref.shadow_valid = 1;
    compare_dram({what, ": nothing written"});
  end
  ct_add(CT_RECORD, nbits, errors == e0);
  $display("record_corrupt %s: %0d bits from bit %0d of the record at %h, %0s", what, nbits, first_bit, rec,
           errors == e0 ? "detected" : "not detected");
  ct_report("record_corrupt", what, CT_RECORD, CT_RECORD);
endtask

localparam int RC_SAMPLES = 8;
localparam int RC_BITS = 640;

task automatic t_record_corrupt();
  int nbits;
  basic_start(16, 32);
  corrupt_rollback(128 + 77, 1, "single bit in old data");
  corrupt_rollback(3, 1, "single bit in header");
  corrupt_rollback(256 + 40, 32, "32-bit burst");
  corrupt_rollback(20, 32, "32-bit burst across header fields");

  // Sample over the 640 bits of a record: single bits, then bursts of 2 to 32
  for (int k = 0; k < RC_SAMPLES; k++) begin
    nbits = k < RC_SAMPLES / 2 ? 1 : 2 + urand(31);
    corrupt_rollback(urand(RC_BITS - nbits + 1), nbits, $sformatf("sample %0d", k));
  end
  ct_figures("record_corrupt", CT_RECORD, CT_RECORD);
  check(ct_all(CT_RECORD), "a corrupted record was not detected");
  compare_dram("after corrupt rollbacks");
  l2_idle();
endtask

localparam int TC_SAMPLES = 8;
localparam int TC_SECTORS = 65536;
bit tc_flipped[TC_SECTORS];

// One interval of first writes on 64 pages, the pattern flipped in every sector
// with entries written since, and the same lines written in the next interval
task automatic tc_sample(input int k, input int nbits);
  int t0, first, flipped, prior, e0, idx;
  bit found, lost;
  logic [31:0] g0, g1, d0, addr, iq;
  logic [35:0] a;
  string what;
  what = $sformatf("sample %0d", k);
  wait_trie_idle(400);
  t0 = u_mon.trie_total;
  for (int p = 0; p < 64; p++) write_rand_line(p % 16, DATA_BASE + 36'(p * 4096 + 64 * (1 + k)));
  l2_idle();
  checkpoint();
  wait_trie_idle(400);
  first = urand(128 - nbits + 1);
  for (int i = 0; i < TC_SECTORS; i++) tc_flipped[i] = 0;
  flipped = 0;
  if (t0 < u_mon.trie_total - u_mon.TRIE_RING) t0 = u_mon.trie_total - u_mon.TRIE_RING;
  for (int i = t0; i < u_mon.trie_total; i++) begin
    a = u_mon.trie_ring[i%u_mon.TRIE_RING];
    idx = int'((a - u_ref.cfg_meta_base) >> 4);
    if (a < u_ref.cfg_meta_base || idx >= TC_SECTORS || tc_flipped[idx]) continue;
    tc_flipped[idx] = 1;
    u_dram.flip_bits(a, first, nbits);
    flipped++;
  end
  check(flipped > 0, $sformatf("%s: no sector with entries written", what));

  // The second writes read the corrupt sectors back
  e0 = errors;
  reg_read(R_GEN, g0);
  prior = u_ref.advances;
  irq_clear_all();
  reg_write(R_ERRLOG_CLEAR, 0);
  u_ref.lose_trie();
  for (int p = 0; p < 64; p++) write_rand_line(p % 16, DATA_BASE + 36'(p * 4096 + 64 * (1 + k)));
  wait_advance(prior, {what, ": forced checkpoint"});
  l2_idle();
  find_event(EV_TRIE_LOST, -1, 64, found, d0, addr);
  reg_read(R_IRQ_STATUS, iq);
  reg_read(R_GEN, g1);
  lost = found && iq[IRQ_TRACKING_LOST] && g1[15:0] == g0[15:0] + 16'd1;
  check(lost, $sformatf("%s: %0d bits from bit %0d in %0d sectors: TRIE_LOST %0b, IRQ_STATUS %h, GEN %0d after %0d",
        what, nbits, first, flipped, found, iq, g1[15:0], g0[15:0]));
  u_ref.stamp = 0;
  u_ref.gen = int'(g0[15:0]) + 1;
  ct_add(CT_TRIE, nbits, lost && errors == e0);
  $display("trie_corrupt %s: %0d bits from bit %0d in each of %0d sectors, %0s", what, nbits, first, flipped,
           lost ? "detected" : "not detected");
  ct_report("trie_corrupt", what, CT_TRIE, CT_TRIE);
endtask

task automatic t_trie_corrupt();
  int flipped, prior, n, records;
  bit seen;
  logic [31:0] g0, st;
  basic_start(64, 32);
  for (int p = 0; p < 64; p++) write_rand_line(p % 16, DATA_BASE + 36'(p * 4096 + 128));
  l2_idle();
  checkpoint();
  flipped = 0;
  for (int i = 0; i < u_mon.trie_n; i++) begin
    seen = 0;
    for (int j = 0; j < i; j++) if (u_mon.trie_addr[j] == u_mon.trie_addr[i]) seen = 1;
    if (u_mon.trie_nz[i] && !seen) begin
      u_dram.flip_bits(u_mon.trie_addr[i], 2, 1);
      flipped++;
    end
  end
  check(flipped > 0, "the trie wrote no sector with entries to DRAM");

  // The loss forces a checkpoint; hold its acknowledge to see TRACKING_LOST
  reg_read(R_GEN, g0);
  prior = u_ref.advances;
  u_l2.ack_block = 1;
  u_ref.lose_trie();
  for (int p = 0; p < 64; p++) write_rand_line(p % 16, DATA_BASE + 36'(p * 4096 + 128));
  n = 0;
  while (quiesce_req !== 1'b1 && n < 20000) begin
    @(posedge clk);
    n++;
  end
  check(quiesce_req === 1'b1, "trie loss: no forced checkpoint");
  reg_expect(R_STATUS, 32'h24, 32'h24, "TRACKING_LOST while the checkpoint is held");
  u_l2.ack_block = 0;
  wait_advance(prior, "forced checkpoint after the loss");
  l2_idle();
  expect_event(EV_TRIE_LOST, -1, "trie");
  irq_expect(IRQ_TRACKING_LOST, 1, "trie");
  reg_expect(R_STATUS, 32'h0, 32'h20, "TRACKING_LOST after the forced boundary");
  reg_expect(R_STATUS, 32'h0, 32'h007F_0000, "stamp after the forced boundary");
  reg_expect(R_GEN, g0 + 1, 32'h0000_FFFF, "GEN after the forced boundary");
  u_ref.stamp = 0;
  u_ref.gen = int'(g0[15:0]) + 1;

  // Logging goes on in the new interval; the lost interval is not available
  records = u_mon.records;
  for (int i = 0; i < 32; i++) write_rand_line(i % 16, DATA_BASE + 36'(i * 64));
  l2_idle();
  wait_cycles(200);
  check(u_mon.records - records == 32, $sformatf("%0d records for 32 first writes after the loss",
        u_mon.records - records));
  rollback(2, 0);
  rollback(1, 1);
  compare_dram("after trie loss");

  // Sample of single bits and bursts, each pattern in every sector with entries
  for (int k = 0; k < TC_SAMPLES; k++) tc_sample(k, k < TC_SAMPLES / 2 ? 1 : 2 + urand(31));
  ct_figures("trie_corrupt", CT_TRIE, CT_TRIE);
  check(ct_all(CT_TRIE), "a corrupted trie sector was not detected");
  compare_dram("after the trie samples");
  end_checks();
endtask
