// =============================================================================
// control.svh : quiesce, freeze, error intake and reset
// =============================================================================

task automatic t_quiesce_timeout();
  int prior;
  basic_start(16, 32);
  reg_write(R_QUIESCE_TIMEOUT, 32'd300);
  u_l2.ack_block = 1;
  prior = u_ref.advances;
  reg_write(R_CMD, 32'h1);
  wait_cycles(600);
  check(quiesce_req && !quiesce_ack, "request not held while the acknowledge is late");
  expect_event(EV_QUIESCE_TIMEOUT, -1, "timeout");
  irq_expect(IRQ_QUIESCE_TIMEOUT, 1, "timeout");
  check(u_ref.advances == prior, "advance without an acknowledge");
  u_l2.ack_block = 0;
  wait_advance(prior, "late acknowledge");
  reg_expect(R_GIN, 32'(u_ref.cur_gin), 32'hFFFF_FFFF, "GIN after late acknowledge");
  end_checks();
endtask

task automatic t_freeze();
  int gin, seq;
  basic_start(16, 32);
  reg_write(R_POLICY0 + 12'd8, 32'(ACT_FREEZE));
  gin = u_ref.cur_gin;
  u_err.pulse(3, 2);
  wait_status(ST_FROZEN, 1, 200, "freeze");
  check(quiesce_req && !quiesce_mode, "freeze without a checkpoint-mode request");
  expect_event(EV_FREEZE, -1, "freeze");
  irq_expect(IRQ_FROZEN, 1, "freeze");
  u_l2.write_line(1, DATA_BASE, rand_line(), seq);
  wait_cycles(500);
  check(!u_l2.c_done[seq], "write completed while frozen");
  u_ref.skip_advance = 1;
  reg_write(R_CMD, 32'h8);
  wait_status(ST_FROZEN, 0, 200, "unfreeze");
  l2_idle();
  check(u_ref.cur_gin == gin, "freeze advanced the interval");
  reg_expect(R_GIN, 32'(gin), 32'hFFFF_FFFF, "GIN after unfreeze");
  compare_dram("freeze");
  end_checks();
endtask

task automatic t_error_intake_order();
  logic [31:0] st, d0;
  int next;
  basic_start(16, 32);
  for (int c = 0; c < 4; c++) reg_write(R_POLICY0 + 12'(4 * c), 32'(ACT_LOG));
  reg_write(R_ERRLOG_CLEAR, 0);
  u_err.pulse_two(5, 1, 2, 1);
  wait_cycles(50);
  u_err.pulse_two(1, 0, 9, 3);
  wait_cycles(50);
  reg_write(R_ERR_MASK, 32'h0000_FFEF);
  u_err.pulse(4, 2);
  wait_cycles(50);
  reg_read(R_ERRLOG_STATUS, st);
  check(st[6:0] == 7'd4, $sformatf("%0d log entries for four events", st[6:0]));
  next = int'(st[13:8]);
  for (int i = 0; i < 4; i++) begin
    reg_write(R_ERRLOG_INDEX, 32'((next - 4 + i + 64) % 64));
    reg_read(R_ERRLOG_DATA0, d0);
    check(d0[7:0] == EV_ERR_INTAKE, "entry is not ERR_INTAKE");
    case (i)
      0:
      check(d0[11:8] == 2 && d0[13:12] == 1, $sformatf(
            "first entry line %0d class %0d", d0[11:8], d0[13:12]));
      1:
      check(d0[11:8] == 5 && d0[13:12] == 1, $sformatf(
            "second entry line %0d class %0d", d0[11:8], d0[13:12]));
      2:
      check(d0[11:8] == 9 && d0[13:12] == 3, $sformatf(
            "third entry line %0d class %0d", d0[11:8], d0[13:12]));
      default:
      check(d0[11:8] == 1 && d0[13:12] == 0, $sformatf(
            "fourth entry line %0d class %0d", d0[11:8], d0[13:12]));
    endcase
  end
  reg_expect(R_CNT0 + 12'd40, 32'd4, 32'hFFFF_FFFF, "error-line events");
  end_checks();
endtask

task automatic t_error_during_rollback();
  logic [31:0] d;
  basic_start(32, 64);
  reg_write(R_POLICY0 + 12'd4, 32'h0000_0302);
  for (int k = 0; k < 4; k++) begin
    for (int i = 0; i < 300; i++) write_rand_line(i % 16, DATA_BASE + 36'(urand(2048) * 64));
    l2_idle();
    if (k < 3) checkpoint();
  end

  // Deeper undo policy abandons and restarts
  u_ref.rb_depth = 1;
  irq_clear_all();
  reg_write(R_CMD, 32'h102);
  while (u_mon.rb_first_rd < 0) @(posedge clk);
  wait_cycles(20);
  u_ref.rb_depth = 3;
  u_err.pulse(0, 1);
  while (quiesce_req) @(posedge clk);
  wait_cycles(10);
  expect_event(EV_ROLLBACK_ABANDON, 1, "abandon");
  expect_event(EV_ROLLBACK_DONE, 3, "deeper rollback");
  compare_dram("deeper rollback");

  // Any other policy lets the rollback finish
  for (int k = 0; k < 2; k++) begin
    for (int i = 0; i < 300; i++) write_rand_line(i % 16, DATA_BASE + 36'(urand(2048) * 64));
    l2_idle();
    checkpoint();
  end
  u_ref.rb_depth = 2;
  reg_write(R_CMD, 32'h202);
  while (u_mon.rb_first_rd < 0) @(posedge clk);
  u_err.pulse(6, 0);
  while (quiesce_req) @(posedge clk);
  wait_cycles(10);
  expect_event(EV_ROLLBACK_DONE, 2, "rollback with an IRQ event");
  expect_event(EV_ERR_INTAKE, -1, "event during rollback");
  compare_dram("rollback with an IRQ event");
  end_checks();
endtask

task automatic t_reset_mid_traffic();
  logic [31:0] d;
  bit err;
  int seq, n, records0;
  basic_start(16, 32);
  set_dram_random(1);
  for (int i = 0; i < 150; i++) write_rand_legal(urand(64), DATA_BASE + 36'(urand(1024) * 64));
  wait_cycles(150);
  check(u_l2.n_out > 0, "no traffic in flight at reset");
  @(posedge clk);
  rst_n <= 1'b0;
  wait_cycles(8);
  check(reset_checks > 4, "reset outputs not checked");
  records0 = u_mon.records;

  // APB access and an AXI write from the first cycle after reset
  u_ref.reset_state();
  fork
    begin
      @(posedge clk);
      rst_n <= 1'b1;
    end
    u_apb.access(0, R_ID, 0, 0, d, err);
  join
  check(d == 32'h464A_4350 && !err && u_apb.last_waits == 0,
        "APB access in the first cycle after reset");
  u_ref.resync();
  u_l2.write_line(1, DATA_BASE + 36'h40, rand_line(), seq);
  n = 0;
  while (u_l2.t_acc[seq] < 0 && n < 400) begin
    @(posedge clk);
    n++;
  end
  check(n <= 257, $sformatf("first write accepted %0d cycles after reset", n));
  l2_idle();
  check(u_mon.records == records0, "write after reset was logged");
  reg_expect(R_STATUS, 0, 32'hFFFF_FFFF, "STATUS after reset");
  reg_expect(R_GIN, 0, 32'hFFFF_FFFF, "GIN after reset");
  compare_dram("after reset");
  basic_start(16, 32);
  write_rand_line(2, DATA_BASE);
  l2_idle();
  check(u_mon.records == records0 + 1, "engine does not log after restart");
endtask

// Run from random or X initial state, then check every output is known after reset
task automatic t_random_init();
  logic [13:0] outputs;
  outputs = {
    s_awready,
    s_wready,
    s_bvalid,
    s_arready,
    s_rvalid,
    d_awvalid,
    d_wvalid,
    d_arvalid,
    d_bready,
    d_rready,
    hint_ready,
    quiesce_req,
    pready,
    irq
  };

  // Icarus 13 returns 1 from $isunknown of a known concatenation, so reduce with XOR instead
  check((^outputs) !== 1'bx, $sformatf("output unknown after reset: %b (s_awready .. irq)", outputs
        ));
  t_smoke();
endtask

task automatic t_policy_redo_refused();
  int gin, prior_adv, prior_rb;
  bit found;
  logic [31:0] d0, a;
  basic_start(16, 32);
  for (int c = 0; c < 4; c++) reg_write(R_POLICY0 + 12'(4 * c), 32'(ACT_LOG));
  reg_write(R_POLICY0 + 12'd4, 32'(ACT_REDO) | 32'h100);
  for (int i = 0; i < 40; i++) write_rand_line(i % 16, DATA_BASE + 36'(i * 64));
  l2_idle();
  checkpoint();
  for (int i = 0; i < 40; i++) write_rand_line(i % 16, DATA_BASE + 36'(i * 128));
  l2_idle();

  // Class 1 on line 2 asks for a redo recovery
  gin = u_ref.cur_gin;
  prior_adv = u_ref.advances;
  prior_rb = u_ref.rb_done;
  irq_clear_all();
  reg_write(R_ERRLOG_CLEAR, 0);
  u_err.pulse(2, 1);
  wait_cycles(300);
  check(
      u_ref.advances == prior_adv && u_ref.rb_done == prior_rb && q_rise_cycle < u_mon.cycle - 300,
      "REDO policy raised a quiesce");
  find_event(EV_ERR_INTAKE, -1, 4, found, d0, a);
  check(found && d0[11:8] == 4'd2 && d0[13:12] == 2'd1, $sformatf(
        "ERR_INTAKE entry %h for line 2 class 1", d0));
  expect_event(EV_ROLLBACK_REFUSED, 4, "REDO policy");
  irq_expect(IRQ_ROLLBACK_FAILED, 1, "REDO policy");
  irq_expect(IRQ_ERR_EVENT, 0, "REDO policy");
  reg_expect(R_GIN, 32'(gin), 32'hFFFF_FFFF, "GIN after a refused redo");
  expect_retained("after a refused redo");
  compare_dram("refused redo");

  // Logging and undo rollback carry on
  for (int i = 0; i < 20; i++) write_rand_line(i % 16, DATA_BASE + 36'(i * 192));
  l2_idle();
  rollback(2, 1);
  compare_dram("rollback after a refused redo");
  end_checks();
endtask

// Line 15 is served last, so its second edge lands while the first is pending
task automatic t_intake_merge();
  logic [31:0] st, d0, classes;
  int next;
  basic_start(16, 32);
  for (int c = 0; c < 4; c++) reg_write(R_POLICY0 + 12'(4 * c), 32'(ACT_LOG));
  reg_write(R_ERRLOG_CLEAR, 0);
  classes = 32'h3FFF_FFFF;
  u_err.pulse_mask(16'hFFFF, classes);
  u_err.pulse(15, 1);
  wait_cycles(200);
  reg_read(R_ERRLOG_STATUS, st);
  check(st[6:0] == 7'd16, $sformatf("%0d log entries for 16 served events", st[6:0]));
  check(st[16] == 1'b0, "error log overflow");
  next = int'(st[13:8]);
  for (int i = 0; i < 16; i++) begin
    reg_write(R_ERRLOG_INDEX, 32'((next - 16 + i + 64) % 64));
    reg_read(R_ERRLOG_DATA0, d0);
    if (i < 15)
      check(d0[7:0] == EV_ERR_INTAKE && d0[11:8] == 4'(i) && d0[13:12] == 2'd3, $sformatf(
            "entry %0d: %h, expected line %0d class 3", i, d0, i));
    else
      check(d0[7:0] == EV_ERR_INTAKE && d0[11:8] == 4'd15 && d0[13:12] == 2'd1, $sformatf(
            "merged entry: %h, expected line 15 class 1", d0));
  end
  reg_expect(R_CNT0 + 12'd40, 32'd16, 32'hFFFF_FFFF, "error-line events");
  end_checks();
endtask
