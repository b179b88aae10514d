// =============================================================================
// fj_regs_pkg.sv : register offsets, fields and programming errors
// =============================================================================

package fj_regs_pkg;

  // ---------------------------------------------------------------------------
  // Register map (byte offsets)
  // ---------------------------------------------------------------------------
  localparam logic [11:0] REG_ID              = 12'h000;
  localparam logic [11:0] REG_BUILD           = 12'h004;
  localparam logic [11:0] REG_CTRL            = 12'h008;
  localparam logic [11:0] REG_CMD             = 12'h00C;
  localparam logic [11:0] REG_STATUS          = 12'h010;
  localparam logic [11:0] REG_PROG_ERR        = 12'h014;
  localparam logic [11:0] REG_GIN             = 12'h018;
  localparam logic [11:0] REG_GEN             = 12'h01C;
  localparam logic [11:0] REG_IRQ_STATUS      = 12'h020;
  localparam logic [11:0] REG_IRQ_ENABLE      = 12'h024;
  localparam logic [11:0] REG_UNDO_PERIOD     = 12'h028;
  localparam logic [11:0] REG_REDO_RATIO      = 12'h02C;
  localparam logic [11:0] REG_QUIESCE_TIMEOUT = 12'h030;
  localparam logic [11:0] REG_SCRUB_PERIOD    = 12'h034;
  localparam logic [11:0] REG_CONSOL_RATIO    = 12'h03C;
  localparam logic [11:0] REG_POLICY0         = 12'h040;
  localparam logic [11:0] REG_ERR_MASK        = 12'h050;
  localparam logic [11:0] REG_ERRLOG_STATUS   = 12'h060;
  localparam logic [11:0] REG_ERRLOG_INDEX    = 12'h064;
  localparam logic [11:0] REG_ERRLOG_DATA0    = 12'h068;
  localparam logic [11:0] REG_ERRLOG_CLEAR    = 12'h078;
  localparam logic [11:0] REG_REGION0         = 12'h080;
  localparam logic [11:0] REG_RING_BASE_LO    = 12'h0C0;
  localparam logic [11:0] REG_RING_BASE_HI    = 12'h0C4;
  localparam logic [11:0] REG_RING_PAGES      = 12'h0C8;
  localparam logic [11:0] REG_META_BASE_LO    = 12'h0D0;
  localparam logic [11:0] REG_META_BASE_HI    = 12'h0D4;
  localparam logic [11:0] REG_META_SLOT_PAGES = 12'h0D8;
  localparam logic [11:0] REG_META_INT_NODES  = 12'h0DC;
  localparam logic [11:0] REG_MRAM_BASE_IMAGE = 12'h0E0;
  localparam logic [11:0] REG_MRAM_ARENA_BASE = 12'h0E4;
  localparam logic [11:0] REG_MRAM_ARENA_PAGES = 12'h0E8;
  localparam logic [11:0] REG_MRAM_RING_BASE  = 12'h0EC;
  localparam logic [11:0] REG_MRAM_RING_PAGES = 12'h0F0;
  localparam logic [11:0] REG_MRAM_POOL_BASE  = 12'h0F4;
  localparam logic [11:0] REG_MRAM_POOL_LINES = 12'h0F8;
  localparam logic [11:0] REG_MRAM_TAG_BASE   = 12'h0FC;
  localparam logic [11:0] REG_CNT0            = 12'h100;
  localparam logic [11:0] REG_REDO_STATUS     = 12'h140;
  localparam logic [11:0] REG_SB_SEQ_LO       = 12'h144;
  localparam logic [11:0] REG_SB_SEQ_HI       = 12'h148;
  localparam logic [11:0] REG_REDO_GEN        = 12'h14C;
  localparam logic [11:0] REG_FREE_PLACES     = 12'h150;
  localparam logic [11:0] REG_RESTORE_STATUS  = 12'h160;
  localparam logic [11:0] REG_RESTORE_SEQ_LO  = 12'h164;
  localparam logic [11:0] REG_RESTORE_SEQ_HI  = 12'h168;

  // Region block: BASE_LO, BASE_HI, PAGES at 16-byte steps
  localparam int unsigned REGION_STRIDE = 16;

  localparam logic [31:0] ID_VALUE = 32'h464A_4350;
  localparam logic [7:0]  VERSION  = 8'h01;

  // CTRL
  localparam int unsigned CTRL_ENABLE = 0;

  // CMD
  localparam int unsigned CMD_CHECKPOINT = 0;
  localparam int unsigned CMD_ROLLBACK   = 1;
  localparam int unsigned CMD_RESTORE    = 2;
  localparam int unsigned CMD_UNFREEZE   = 3;
  localparam int unsigned CMD_DEPTH_LSB  = 8;
  localparam int unsigned CMD_POS_LSB    = 12;

  // CONSOL_RATIO
  localparam int unsigned CR_MINUTE_LSB = 0;
  localparam int unsigned CR_HOUR_LSB   = 8;

  // STATUS
  localparam int unsigned ST_ENABLED       = 0;
  localparam int unsigned ST_STARTING      = 1;
  localparam int unsigned ST_QUIESCING     = 2;
  localparam int unsigned ST_ROLLBACK      = 3;
  localparam int unsigned ST_FROZEN        = 4;
  localparam int unsigned ST_TRACKING_LOST = 5;
  localparam int unsigned ST_ABORTED       = 6;
  localparam int unsigned ST_RESTORE       = 7;
  localparam int unsigned ST_RETAINED_LSB  = 8;
  localparam int unsigned ST_STAMP_LSB     = 16;

  // Programming error codes (PROG_ERR)
  typedef enum logic [7:0] {
    PERR_NONE            = 8'd0,
    PERR_OVERLAP         = 8'd1,
    PERR_UNALIGNED       = 8'd2,
    PERR_META_TOO_SMALL  = 8'd3,
    PERR_RING_TOO_SMALL  = 8'd4,
    PERR_PERIOD_RANGE    = 8'd5,
    PERR_RATIO_RANGE     = 8'd6,
    PERR_DEPTH_RANGE     = 8'd7,
    PERR_START_QUIESCING = 8'd8,
    PERR_CHANGE_ENABLED  = 8'd9,
    PERR_MRAM_TOO_SMALL  = 8'd10,
    PERR_NO_REGION       = 8'd11,
    PERR_BUSY            = 8'd12,
    PERR_NOT_ENABLED     = 8'd13,
    PERR_NOT_BUILT       = 8'd14,
    PERR_MRAM_LAYOUT     = 8'd15
  } perr_e;

endpackage
