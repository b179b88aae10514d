// =============================================================================
// tb_regmap.sv : C register header against the RTL package
// =============================================================================

module tb_regmap;

  import fj_cpr_pkg::*;
  import fj_regs_pkg::*;

  import "DPI-C" function int fj_hdr_count();
  import "DPI-C" function int fj_hdr_lookup(
    input string name,
    output int value
  );

  int errors;
  int checked;

  task automatic cmp(input string name, input int pkg_value);
    int c_value;
    checked++;
    if (fj_hdr_lookup(name, c_value) == 0) begin
      errors++;
      $display("ERROR: %s missing from the header", name);
    end else if (c_value != pkg_value) begin
      errors++;
      $display("ERROR: %s is 0x%0h in the header and 0x%0h in the package", name, c_value,
               pkg_value);
    end
  endtask

  initial begin
    errors  = 0;
    checked = 0;

    // Every name below is compared, and the header table must hold exactly these
    cmp("REG_ID", REG_ID);
    cmp("REG_BUILD", REG_BUILD);
    cmp("REG_CTRL", REG_CTRL);
    cmp("REG_CMD", REG_CMD);
    cmp("REG_STATUS", REG_STATUS);
    cmp("REG_PROG_ERR", REG_PROG_ERR);
    cmp("REG_GIN", REG_GIN);
    cmp("REG_GEN", REG_GEN);
    cmp("REG_IRQ_STATUS", REG_IRQ_STATUS);
    cmp("REG_IRQ_ENABLE", REG_IRQ_ENABLE);
    cmp("REG_UNDO_PERIOD", REG_UNDO_PERIOD);
    cmp("REG_REDO_RATIO", REG_REDO_RATIO);
    cmp("REG_QUIESCE_TIMEOUT", REG_QUIESCE_TIMEOUT);
    cmp("REG_SCRUB_PERIOD", REG_SCRUB_PERIOD);
    cmp("REG_CONSOL_RATIO", REG_CONSOL_RATIO);
    cmp("REG_POLICY0", REG_POLICY0);
    cmp("REG_ERR_MASK", REG_ERR_MASK);
    cmp("REG_ERRLOG_STATUS", REG_ERRLOG_STATUS);
    cmp("REG_ERRLOG_INDEX", REG_ERRLOG_INDEX);
    cmp("REG_ERRLOG_DATA0", REG_ERRLOG_DATA0);
    cmp("REG_ERRLOG_CLEAR", REG_ERRLOG_CLEAR);
    cmp("REG_REGION0", REG_REGION0);
    cmp("REG_RING_BASE_LO", REG_RING_BASE_LO);
    cmp("REG_RING_BASE_HI", REG_RING_BASE_HI);
    cmp("REG_RING_PAGES", REG_RING_PAGES);
    cmp("REG_META_BASE_LO", REG_META_BASE_LO);
    cmp("REG_META_BASE_HI", REG_META_BASE_HI);
    cmp("REG_META_SLOT_PAGES", REG_META_SLOT_PAGES);
    cmp("REG_META_INT_NODES", REG_META_INT_NODES);
    cmp("REG_MRAM_BASE_IMAGE", REG_MRAM_BASE_IMAGE);
    cmp("REG_MRAM_ARENA_BASE", REG_MRAM_ARENA_BASE);
    cmp("REG_MRAM_ARENA_PAGES", REG_MRAM_ARENA_PAGES);
    cmp("REG_MRAM_RING_BASE", REG_MRAM_RING_BASE);
    cmp("REG_MRAM_RING_PAGES", REG_MRAM_RING_PAGES);
    cmp("REG_MRAM_POOL_BASE", REG_MRAM_POOL_BASE);
    cmp("REG_MRAM_POOL_LINES", REG_MRAM_POOL_LINES);
    cmp("REG_MRAM_TAG_BASE", REG_MRAM_TAG_BASE);
    cmp("REG_CNT0", REG_CNT0);
    cmp("REG_REDO_STATUS", REG_REDO_STATUS);
    cmp("REG_SB_SEQ_LO", REG_SB_SEQ_LO);
    cmp("REG_SB_SEQ_HI", REG_SB_SEQ_HI);
    cmp("REG_REDO_GEN", REG_REDO_GEN);
    cmp("REG_FREE_PLACES", REG_FREE_PLACES);
    cmp("REG_RESTORE_STATUS", REG_RESTORE_STATUS);
    cmp("REG_RESTORE_SEQ_LO", REG_RESTORE_SEQ_LO);
    cmp("REG_RESTORE_SEQ_HI", REG_RESTORE_SEQ_HI);
    cmp("REGION_STRIDE", REGION_STRIDE);
    cmp("NUM_COUNTERS", NUM_COUNTERS);
    cmp("ID_VALUE", ID_VALUE);
    cmp("VERSION", VERSION);
    cmp("CTRL_ENABLE", CTRL_ENABLE);
    cmp("CMD_CHECKPOINT", CMD_CHECKPOINT);
    cmp("CMD_ROLLBACK", CMD_ROLLBACK);
    cmp("CMD_RESTORE", CMD_RESTORE);
    cmp("CMD_UNFREEZE", CMD_UNFREEZE);
    cmp("CMD_DEPTH_LSB", CMD_DEPTH_LSB);
    cmp("CMD_POS_LSB", CMD_POS_LSB);
    cmp("CR_MINUTE_LSB", CR_MINUTE_LSB);
    cmp("CR_HOUR_LSB", CR_HOUR_LSB);
    cmp("ST_ENABLED", ST_ENABLED);
    cmp("ST_STARTING", ST_STARTING);
    cmp("ST_QUIESCING", ST_QUIESCING);
    cmp("ST_ROLLBACK", ST_ROLLBACK);
    cmp("ST_FROZEN", ST_FROZEN);
    cmp("ST_TRACKING_LOST", ST_TRACKING_LOST);
    cmp("ST_ABORTED", ST_ABORTED);
    cmp("ST_RESTORE", ST_RESTORE);
    cmp("ST_RETAINED_LSB", ST_RETAINED_LSB);
    cmp("ST_STAMP_LSB", ST_STAMP_LSB);
    cmp("IRQ_ROLLBACK_DONE", IRQ_ROLLBACK_DONE);
    cmp("IRQ_ROLLBACK_FAILED", IRQ_ROLLBACK_FAILED);
    cmp("IRQ_INTERVAL_ABORTED", IRQ_INTERVAL_ABORTED);
    cmp("IRQ_CKPT_DROPPED", IRQ_CKPT_DROPPED);
    cmp("IRQ_QUIESCE_TIMEOUT", IRQ_QUIESCE_TIMEOUT);
    cmp("IRQ_ERR_EVENT", IRQ_ERR_EVENT);
    cmp("IRQ_PROG_ERR", IRQ_PROG_ERR);
    cmp("IRQ_ECC_UNCORR", IRQ_ECC_UNCORR);
    cmp("IRQ_GUARD", IRQ_GUARD);
    cmp("IRQ_TRACKING_LOST", IRQ_TRACKING_LOST);
    cmp("IRQ_FROZEN", IRQ_FROZEN);
    cmp("IRQ_START_DONE", IRQ_START_DONE);
    cmp("IRQ_REDO_COMMIT", IRQ_REDO_COMMIT);
    cmp("IRQ_REDO_ABORT", IRQ_REDO_ABORT);
    cmp("IRQ_RESTORE_DONE", IRQ_RESTORE_DONE);
    cmp("IRQ_RESTORE_FAILED", IRQ_RESTORE_FAILED);
    cmp("IRQ_LOG_OVERFLOW", IRQ_LOG_OVERFLOW);
    cmp("IRQ_POINT_LOST", IRQ_POINT_LOST);
    cmp("IRQ_W", IRQ_W);
    cmp("CNT_WRITES", CNT_WRITES);
    cmp("CNT_FAST", CNT_FAST);
    cmp("CNT_RECORDS", CNT_RECORDS);
    cmp("CNT_TRIE_HITS", CNT_TRIE_HITS);
    cmp("CNT_HINTS", CNT_HINTS);
    cmp("CNT_ROLLBACKS", CNT_ROLLBACKS);
    cmp("CNT_RESTORED", CNT_RESTORED);
    cmp("CNT_ECC_CORR", CNT_ECC_CORR);
    cmp("CNT_ECC_UNCORR", CNT_ECC_UNCORR);
    cmp("CNT_DROPPED", CNT_DROPPED);
    cmp("CNT_ERR_EVENTS", CNT_ERR_EVENTS);
    cmp("CNT_FORWARDED", CNT_FORWARDED);
    cmp("CNT_COPIED", CNT_COPIED);
    cmp("CNT_COMMITS", CNT_COMMITS);
    cmp("CNT_REDO_ABORTS", CNT_REDO_ABORTS);
    cmp("CNT_RING_BAD", CNT_RING_BAD);
    cmp("RBAD_CRC", RBAD_CRC);
    cmp("RBAD_SEQ", RBAD_SEQ);
    cmp("RBAD_INTERVAL", RBAD_INTERVAL);
    cmp("RBAD_ADDR", RBAD_ADDR);
    cmp("RBAD_AXI", RBAD_AXI);
    cmp("RST_CHAIN_POS", RST_CHAIN_LSB);
    cmp("RST_BASE_VALID_POS", RST_BASE_VALID);
    cmp("RST_BASE_AREA_POS", RST_BASE_AREA);
    cmp("RST_APPLY_MARK_POS", RST_APPLY_MARK);
    cmp("RST_WINDOW_POS", RST_WINDOW);
    cmp("RST_COPYING_POS", RST_COPYING);
    cmp("RST_COMMITTING_POS", RST_COMMITTING);
    cmp("RST_APPLYING_POS", RST_APPLYING);
    cmp("RST_FOLDING_POS", RST_FOLDING);
    cmp("RST_CAPTURE_POS", RST_CAPTURE);
    cmp("RST_SB_SLOT_POS", RST_SB_SLOT);
    cmp("RS_STATE_POS", RS_STATE_LSB);
    cmp("RS_SLOT_POS", RS_SLOT);
    cmp("RS_PREFIX_POS", RS_PREFIX_LSB);
    cmp("RS_CHAIN_POS", RS_CHAIN_LSB);
    cmp("RS_VALID_POS", RS_VALID_LSB);
    cmp("RS_OTHER_POS", RS_OTHER);
    cmp("RS_OTHER_LEN_POS", RS_OTHER_LEN_LSB);
    cmp("RS_DETAIL_POS", RS_DETAIL_LSB);
    cmp("RS_POSITION_POS", RS_POSITION_LSB);
    cmp("RSTATE_NONE", int'(RSTATE_NONE));
    cmp("RSTATE_RUNNING", int'(RSTATE_RUNNING));
    cmp("RSTATE_DONE", int'(RSTATE_DONE));
    cmp("RSTATE_FAILED", int'(RSTATE_FAILED));
    cmp("RABORT_MRAM", int'(RABORT_MRAM));
    cmp("RABORT_EXHAUST", int'(RABORT_EXHAUST));
    cmp("RABORT_CHECK", int'(RABORT_CHECK));
    cmp("RABORT_OVERRUN", int'(RABORT_OVERRUN));
    cmp("RABORT_ROLLBACK", int'(RABORT_ROLLBACK));
    cmp("RABORT_LOST", int'(RABORT_LOST));
    cmp("RABORT_SB_ERR", int'(RABORT_SB_ERR));
    cmp("PERR_NONE", int'(PERR_NONE));
    cmp("PERR_OVERLAP", int'(PERR_OVERLAP));
    cmp("PERR_UNALIGNED", int'(PERR_UNALIGNED));
    cmp("PERR_META_TOO_SMALL", int'(PERR_META_TOO_SMALL));
    cmp("PERR_RING_TOO_SMALL", int'(PERR_RING_TOO_SMALL));
    cmp("PERR_PERIOD_RANGE", int'(PERR_PERIOD_RANGE));
    cmp("PERR_RATIO_RANGE", int'(PERR_RATIO_RANGE));
    cmp("PERR_DEPTH_RANGE", int'(PERR_DEPTH_RANGE));
    cmp("PERR_START_QUIESCING", int'(PERR_START_QUIESCING));
    cmp("PERR_CHANGE_ENABLED", int'(PERR_CHANGE_ENABLED));
    cmp("PERR_MRAM_TOO_SMALL", int'(PERR_MRAM_TOO_SMALL));
    cmp("PERR_NO_REGION", int'(PERR_NO_REGION));
    cmp("PERR_BUSY", int'(PERR_BUSY));
    cmp("PERR_NOT_ENABLED", int'(PERR_NOT_ENABLED));
    cmp("PERR_NOT_BUILT", int'(PERR_NOT_BUILT));
    cmp("PERR_MRAM_LAYOUT", int'(PERR_MRAM_LAYOUT));
    cmp("EV_NONE", int'(EV_NONE));
    cmp("EV_ERR_INTAKE", int'(EV_ERR_INTAKE));
    cmp("EV_UNDO_AXI_ERR", int'(EV_UNDO_AXI_ERR));
    cmp("EV_RING_OVERFLOW", int'(EV_RING_OVERFLOW));
    cmp("EV_CKPT_DROPPED", int'(EV_CKPT_DROPPED));
    cmp("EV_QUIESCE_TIMEOUT", int'(EV_QUIESCE_TIMEOUT));
    cmp("EV_RECORD_BAD", int'(EV_RECORD_BAD));
    cmp("EV_ROLLBACK_DONE", int'(EV_ROLLBACK_DONE));
    cmp("EV_ROLLBACK_REFUSED", int'(EV_ROLLBACK_REFUSED));
    cmp("EV_ROLLBACK_ESCALATE", int'(EV_ROLLBACK_ESCALATE));
    cmp("EV_GUARD_BLOCK", int'(EV_GUARD_BLOCK));
    cmp("EV_ECC_UNCORR", int'(EV_ECC_UNCORR));
    cmp("EV_TRIE_LOST", int'(EV_TRIE_LOST));
    cmp("EV_FREEZE", int'(EV_FREEZE));
    cmp("EV_PROG_ERR", int'(EV_PROG_ERR));
    cmp("EV_ROLLBACK_ABANDON", int'(EV_ROLLBACK_ABANDON));
    cmp("EV_REDO_ABORT", int'(EV_REDO_ABORT));
    cmp("EV_REDO_COMMIT", int'(EV_REDO_COMMIT));
    cmp("EV_RESTORE_DONE", int'(EV_RESTORE_DONE));
    cmp("EV_RESTORE_FAILED", int'(EV_RESTORE_FAILED));
    cmp("EV_RING_LINE_BAD", int'(EV_RING_LINE_BAD));
    cmp("EV_POINT_LOST", int'(EV_POINT_LOST));
    cmp("EV_BASE_APPLIED", int'(EV_BASE_APPLIED));
    cmp("EV_RESTORE_OTHER", int'(EV_RESTORE_OTHER));
    cmp("ACT_LOG", int'(ACT_LOG));
    cmp("ACT_IRQ", int'(ACT_IRQ));
    cmp("ACT_UNDO", int'(ACT_UNDO));
    cmp("ACT_REDO", int'(ACT_REDO));
    cmp("ACT_FREEZE", int'(ACT_FREEZE));
    cmp("CLASS_LOCKSTEP", int'(CLASS_LOCKSTEP));
    cmp("CLASS_ECC", int'(CLASS_ECC));
    cmp("CLASS_WATCHDOG", int'(CLASS_WATCHDOG));
    cmp("CLASS_POWER", int'(CLASS_POWER));

    if (checked != fj_hdr_count()) begin
      errors++;
      $display("ERROR: %0d names compared, header table holds %0d", checked, fj_hdr_count());
    end
    // A lookup of a name that does not exist must fail
    begin
      int unused;
      if (fj_hdr_lookup("REG_NOT_THERE", unused) != 0) begin
        errors++;
        $display("ERROR: lookup of an unknown name succeeded");
      end
    end

    $display("tb_regmap: %0d names compared", checked);
    if (errors == 0) $display("PASS: tb_regmap");
    else $display("FAIL: tb_regmap, %0d errors", errors);
    if (errors != 0) $fatal(1);
    $finish;
  end

endmodule
