// =============================================================================
// reg_reset.svh : reset values, access types and PSLVERR
// =============================================================================

task automatic t_reg_reset();
  logic [31:0] d;
  bit err;
  logic [31:0] unused;
  reg_expect(R_ID, 32'h464A_4350, 32'hFFFF_FFFF, "ID");
  reg_expect(R_BUILD, 32'h0804_0100 | (REDO_EN != 0 ? 32'h3 : 32'h0), 32'h0F0F_FF03, "BUILD");
  reg_expect(R_CTRL, 0, 32'hFFFF_FFFF, "CTRL");
  reg_expect(R_STATUS, 0, 32'hFFFF_FFFF, "STATUS");
  reg_expect(R_PROG_ERR, 0, 32'hFFFF_FFFF, "PROG_ERR");
  reg_expect(R_GIN, 0, 32'hFFFF_FFFF, "GIN");
  reg_expect(R_GEN, 0, 32'h0000_FFFF, "GEN");
  reg_expect(R_IRQ_STATUS, 0, 32'hFFFF_FFFF, "IRQ_STATUS");
  reg_expect(R_IRQ_ENABLE, 0, 32'hFFFF_FFFF, "IRQ_ENABLE");
  reg_expect(R_UNDO_PERIOD, 32'd960000, 32'hFFFF_FFFF, "UNDO_PERIOD");
  reg_expect(R_REDO_RATIO, 32'd100, 32'h0000_007F, "REDO_RATIO");
  reg_expect(R_QUIESCE_TIMEOUT, 32'd65536, 32'hFFFF_FFFF, "QUIESCE_TIMEOUT");
  reg_expect(R_SCRUB_PERIOD, 32'd1024, 32'hFFFF_FFFF, "SCRUB_PERIOD");
  for (int c = 0; c < 4; c++)
    reg_expect(R_POLICY0 + 12'(4 * c), c == 3 ? 32'd4 : 32'd1, 32'h0000_0F07, "POLICY");
  reg_expect(R_ERR_MASK, 32'h0000_FFFF, 32'h0000_FFFF, "ERR_MASK");
  reg_expect(R_ERRLOG_STATUS, 0, 32'h0001_3F7F, "ERRLOG_STATUS");
  for (int r = 0; r < 4; r++)
    for (int w = 0; w < 3; w++)
      reg_expect(R_REGION0_BASE_LO + 12'(16 * r + 4 * w), 0, 32'hFFFF_FFFF, "REGION");
  for (int n = 0; n < 16; n++) reg_expect(R_CNT0 + 12'(4 * n), 0, 32'hFFFF_FFFF, "counter");
  for (int w = 0; w < 8; w++) reg_expect(R_MRAM0 + 12'(4 * w), 0, 32'hFFFF_FFFF, "MRAM layout");
  reg_expect(R_REDO_STATUS, 0, 32'hFFFF_FFFF, "REDO_STATUS");
  reg_expect(R_SB_SEQ_LO, 0, 32'hFFFF_FFFF, "SB_SEQ_LO");
  reg_expect(R_SB_SEQ_HI, 0, 32'hFFFF_FFFF, "SB_SEQ_HI");
  reg_expect(R_REDO_GEN, 0, 32'hFFFF_FFFF, "REDO_GEN");
  reg_expect(R_FREE_PLACES, 0, 32'hFFFF_FFFF, "FREE_PLACES");
  check(irq == 1'b0, "o_irq high after reset");

  // Read-only registers ignore writes without an error
  u_apb.access(1, R_ID, 32'h1234_5678, 4'hF, unused, err);
  check(!err, "write to ID got PSLVERR");
  reg_expect(R_ID, 32'h464A_4350, 32'hFFFF_FFFF, "ID after write");
  u_apb.access(1, R_STATUS, 32'hFFFF_FFFF, 4'hF, unused, err);
  reg_expect(R_STATUS, 0, 32'hFFFF_FFFF, "STATUS after write");

  // Unlisted offsets
  u_apb.access(0, 12'h038, 0, 0, d, err);
  check(err && d == 0, "read of 0x038 not PSLVERR with zero data");
  u_apb.access(1, 12'h7F0, 32'hFFFF_FFFF, 4'hF, unused, err);
  check(err, "write of 0x7F0 not PSLVERR");
  u_apb.access(0, 12'h154, 0, 0, d, err);
  check(err && d == 0, "read past FREE_PLACES not PSLVERR");
  u_apb.access(0, R_CNT0 + 12'h3C, 0, 0, d, err);
  check(!err, "read of counter 15 got PSLVERR");
  u_apb.access(1, R_SB_SEQ_LO, 32'hFFFF_FFFF, 4'hF, unused, err);
  check(!err, "write to SB_SEQ_LO got PSLVERR");
  reg_expect(R_SB_SEQ_LO, 0, 32'hFFFF_FFFF, "SB_SEQ_LO after write");
  u_apb.access(0, R_GIN, 0, 0, d, err);
  check(!err, "read of GIN got PSLVERR");
  check(u_apb.last_waits == 0, "register read took wait states");
  u_apb.access(0, R_ERRLOG_DATA0, 0, 0, d, err);
  check(u_apb.last_waits == 1, $sformatf("ERRLOG_DATA0 read took %0d wait states", u_apb.last_waits
        ));

  // Byte strobes on a read-write register
  reg_write(R_QUIESCE_TIMEOUT, 32'h0000_0000);
  u_apb.write_strb(R_QUIESCE_TIMEOUT, 32'hAABB_CCDD, 4'b0101);
  reg_expect(R_QUIESCE_TIMEOUT, 32'h00BB_00DD, 32'hFFFF_FFFF, "PSTRB");

  // Write-one-to-clear and the interrupt line
  reg_write(R_IRQ_ENABLE, 32'h0000_0040);
  reg_write(R_CMD, 32'h1);
  wait_cycles(4);
  reg_expect(R_PROG_ERR, PE_NOT_ENABLED, 32'hFF, "checkpoint while disabled");
  irq_expect(IRQ_PROG_ERR, 1, "PROG_ERR interrupt");
  check(irq == 1'b1, "o_irq low with an enabled bit set");
  reg_write(R_IRQ_STATUS, 32'h0000_0001);
  irq_expect(IRQ_PROG_ERR, 1, "W1C of another bit");
  reg_write(R_IRQ_STATUS, 32'h0000_0040);
  irq_expect(IRQ_PROG_ERR, 0, "W1C");
  wait_cycles(2);
  check(irq == 1'b0, "o_irq high after clear");
  reg_write(R_PROG_ERR, 32'h0);
  reg_expect(R_PROG_ERR, 0, 32'hFF, "PROG_ERR cleared by a write");
endtask
