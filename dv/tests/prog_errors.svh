// =============================================================================
// prog_errors.svh : programming checks and command refusals
// =============================================================================

// Try a start and expect the given code, with CTRL.ENABLE left at 0
task automatic expect_start_fail(input int code, input string what);
  irq_clear_all();
  reg_write(R_PROG_ERR, 0);
  reg_write(R_CTRL, 32'd1);
  wait_cycles(50);
  reg_expect(R_PROG_ERR, 32'(code), 32'hFF, what);
  reg_expect(R_CTRL, 0, 32'h1, {what, ": CTRL.ENABLE"});
  reg_expect(R_STATUS, 0, 32'h3, {what, ": STATUS"});
  irq_expect(IRQ_PROG_ERR, 1, what);
  expect_event(EV_PROG_ERR, code, what);
endtask

task automatic expect_cmd_fail(input logic [31:0] cmd, input int code, input string what);
  irq_clear_all();
  reg_write(R_PROG_ERR, 0);
  reg_write(R_CMD, cmd);
  wait_cycles(8);
  reg_expect(R_PROG_ERR, 32'(code), 32'hFF, what);
  irq_expect(IRQ_PROG_ERR, 1, what);
endtask

task automatic t_prog_errors();
  int nodes, slot;
  logic [31:0] d;

  // No region, and NO_REGION ahead of RING_TOO_SMALL
  prog_layout(16, 32);
  prog_region(0, DATA_BASE, 0);
  expect_start_fail(PE_NO_REGION, "no region");
  prog_ring(RING_BASE, 8);
  expect_start_fail(PE_NO_REGION, "check order");
  prog_layout(16, 32);

  // Alignment
  prog_region(1, DATA_BASE + 36'h2_0100, 4);
  expect_start_fail(PE_UNALIGNED, "unaligned region");
  prog_region(1, DATA_BASE + 36'h1_0000, 4);
  prog_ring(RING_BASE + 36'h40, 32);
  expect_start_fail(PE_UNALIGNED, "unaligned ring");
  prog_ring(RING_BASE, 32);
  reg_write(R_META_BASE_LO, META_BASE[31:0] + 32'h800);
  expect_start_fail(PE_UNALIGNED, "unaligned metadata");
  prog_layout(16, 32);

  // Overlaps and the top of the address space
  prog_region(1, DATA_BASE + 36'h8000, 4);
  expect_start_fail(PE_OVERLAP, "regions overlap");
  prog_region(1, RING_BASE + 36'h1_F000, 4);
  expect_start_fail(PE_OVERLAP, "region over the ring");
  prog_region(1, 36'hF_FFFF_F000, 2);
  expect_start_fail(PE_OVERLAP, "region past the top");
  prog_region(1, 36'd0, 0);
  meta_need(nodes, slot);
  prog_meta(RING_BASE + 36'h1_0000, slot, nodes);
  expect_start_fail(PE_OVERLAP, "metadata over the ring");
  prog_meta(DATA_BASE + 36'h1_0000 - 36'(3 * slot * 4096) + 36'h1000, slot, nodes);
  expect_start_fail(PE_OVERLAP, "third slot over a region");
  prog_layout(16, 32);

  // Sizes
  prog_ring(RING_BASE, 15);
  expect_start_fail(PE_RING_TOO_SMALL, "ring of 15 pages");
  prog_ring(RING_BASE, 16);
  meta_need(nodes, slot);
  prog_meta(META_BASE, slot, nodes - 1);
  expect_start_fail(PE_META_TOO_SMALL, "interior nodes");
  prog_meta(META_BASE, (nodes * 1024 + 16 * 512) / 4096, nodes);
  expect_start_fail(PE_META_TOO_SMALL, "leaves");
  prog_layout(16, 32);

  // Ranges
  reg_write(R_UNDO_PERIOD, 32'd1023);
  expect_start_fail(PE_PERIOD_RANGE, "period");
  reg_write(R_UNDO_PERIOD, 32'h7FFF_FFFF);
  prog_ratio(0);
  expect_start_fail(PE_RATIO_RANGE, "ratio 0");
  reg_write(R_REDO_RATIO, 32'd128);
  u_ref.cfg_ratio = 128;
  expect_start_fail(PE_RATIO_RANGE, "ratio 128");
  prog_ratio(4);
  reg_write(R_POLICY0, 32'h0000_0002);
  expect_start_fail(PE_DEPTH_RANGE, "policy depth 0");
  reg_write(R_POLICY0, 32'h0000_0902);
  expect_start_fail(PE_DEPTH_RANGE, "policy depth 9");
  reg_write(R_POLICY0, 32'h0000_0502);
  expect_start_fail(PE_DEPTH_RANGE, "policy depth above the ratio");
  reg_write(R_POLICY0, 32'h0000_0402);

  // MRAM layout
  reg_write(R_MRAM0 + 12'h00, 32'(MR_BASE_IMAGE) + 32'h800);
  expect_start_fail(PE_MRAM_LAYOUT, "unaligned base image");
  reg_write(R_MRAM0 + 12'h00, 32'h0000_1000);
  expect_start_fail(PE_MRAM_LAYOUT, "base image over superblock slot 1");
  reg_write(R_MRAM0 + 12'h00, 32'(MR_BASE_IMAGE));
  reg_write(R_MRAM0 + 12'h14, 32'(MR_ARENA_BASE) + 32'h1000);
  expect_start_fail(PE_MRAM_LAYOUT, "pool over arena 0");
  reg_write(R_MRAM0 + 12'h14, 32'h3FFF_F000);
  expect_start_fail(PE_MRAM_LAYOUT, "pool past the top");
  reg_write(R_MRAM0 + 12'h14, 32'(MR_POOL_BASE));
  reg_write(R_MRAM0 + 12'h04, 32'(MR_TAG_BASE) - 32'h1000);
  expect_start_fail(PE_MRAM_LAYOUT, "arenas over the tags");
  reg_write(R_MRAM0 + 12'h04, 32'(MR_ARENA_BASE));

  // MRAM sizes, checked after the layout
  reg_write(R_MRAM0 + 12'h18, 32'(2 * mr_p));
  reg_write(R_MRAM0 + 12'h1C, 32'(MR_TAG_BASE) + 32'h40);
  expect_start_fail(PE_MRAM_LAYOUT, "layout ahead of size");
  reg_write(R_MRAM0 + 12'h1C, 32'(MR_TAG_BASE));
  expect_start_fail(PE_MRAM_TOO_SMALL, "pool of 2P lines");
  reg_write(R_MRAM0 + 12'h18, 32'(2 * mr_p + 1));
  reg_write(R_MRAM0 + 12'h08, 32'(arena_need() - 1));
  expect_start_fail(PE_MRAM_TOO_SMALL, "arena one page short");
  reg_write(R_MRAM0 + 12'h08, 32'(arena_need()));
  reg_write(R_MRAM0 + 12'h10, 32'((2 * mr_p + 1 + mr_p) / 960));
  expect_start_fail(PE_MRAM_TOO_SMALL, "ring short of pool plus P places");
  prog_layout(16, 32);
  prog_ratio(4);
  reg_write(R_POLICY0, 32'h0000_0402);

  // Quiesce input high at start
  force quiesce_ack = 1'b1;
  expect_start_fail(PE_START_QUIESCING, "acknowledge high");
  release quiesce_ack;
  wait_cycles(4);

  // Commands while disabled
  expect_cmd_fail(32'h1, PE_NOT_ENABLED, "checkpoint while disabled");
  expect_cmd_fail(32'h102, PE_NOT_ENABLED, "rollback while disabled");
  // A redo build takes the restore command (10.12)
  if (REDO_EN == 0) expect_cmd_fail(32'h4, PE_NOT_BUILT, "restore");
  expect_cmd_fail(32'h3, PE_BUSY, "two command bits");

  // Running engine
  enable_engine();
  reg_write(R_PROG_ERR, 0);
  reg_write(R_UNDO_PERIOD, 32'd5000);
  reg_expect(R_UNDO_PERIOD, 32'h7FFF_FFFF, 32'hFFFF_FFFF, "configuration write while enabled");
  reg_expect(R_PROG_ERR, PE_CHANGE_ENABLED, 32'hFF, "configuration write while enabled");
  irq_expect(IRQ_PROG_ERR, 1, "configuration write while enabled");
  expect_cmd_fail(32'h002, PE_DEPTH_RANGE, "rollback depth 0");
  expect_cmd_fail(32'h902, PE_DEPTH_RANGE, "rollback depth 9");
  expect_cmd_fail(32'h502, PE_DEPTH_RANGE, "rollback depth above the ratio");
  if (REDO_EN == 0) expect_cmd_fail(32'h4, PE_NOT_BUILT, "restore while enabled");

  // Command during a rollback
  for (int i = 0; i < 200; i++) write_rand_line(i % 16, DATA_BASE + 36'(i * 64));
  l2_idle();
  u_ref.rb_depth = 1;
  reg_write(R_CMD, 32'h102);
  reg_write(R_PROG_ERR, 0);
  reg_write(R_CMD, 32'h1);
  reg_expect(R_PROG_ERR, PE_BUSY, 32'hFF, "checkpoint during a rollback");
  reg_write(R_CTRL, 32'd0);
  reg_expect(R_CTRL, 1, 32'h1, "stop during a rollback");
  wait_status(ST_ROLLBACK, 0, 2000, "rollback end");
  compare_dram("after the busy rollback");

  // Stop
  reg_write(R_CTRL, 32'd0);
  u_ref.stopped();
  wait_cycles(4);
  reg_expect(R_STATUS, 0, 32'h0000_0F01, "stopped");
  end_checks();
endtask
