// =============================================================================
// fj_tb_pkg.sv : testbench constants, CRC and random helpers
// =============================================================================

package fj_tb_pkg;

  // ---------------------------------------------------------------------------
  // Register offsets
  // ---------------------------------------------------------------------------
  localparam logic [11:0] R_ID = 12'h000;
  localparam logic [11:0] R_BUILD = 12'h004;
  localparam logic [11:0] R_CTRL = 12'h008;
  localparam logic [11:0] R_CMD = 12'h00C;
  localparam logic [11:0] R_STATUS = 12'h010;
  localparam logic [11:0] R_PROG_ERR = 12'h014;
  localparam logic [11:0] R_GIN = 12'h018;
  localparam logic [11:0] R_GEN = 12'h01C;
  localparam logic [11:0] R_IRQ_STATUS = 12'h020;
  localparam logic [11:0] R_IRQ_ENABLE = 12'h024;
  localparam logic [11:0] R_UNDO_PERIOD = 12'h028;
  localparam logic [11:0] R_REDO_RATIO = 12'h02C;
  localparam logic [11:0] R_QUIESCE_TIMEOUT = 12'h030;
  localparam logic [11:0] R_SCRUB_PERIOD = 12'h034;
  localparam logic [11:0] R_POLICY0 = 12'h040;
  localparam logic [11:0] R_ERR_MASK = 12'h050;
  localparam logic [11:0] R_ERRLOG_STATUS = 12'h060;
  localparam logic [11:0] R_ERRLOG_INDEX = 12'h064;
  localparam logic [11:0] R_ERRLOG_DATA0 = 12'h068;
  localparam logic [11:0] R_ERRLOG_CLEAR = 12'h078;
  localparam logic [11:0] R_REGION0_BASE_LO = 12'h080;
  localparam logic [11:0] R_RING_BASE_LO = 12'h0C0;
  localparam logic [11:0] R_RING_BASE_HI = 12'h0C4;
  localparam logic [11:0] R_RING_PAGES = 12'h0C8;
  localparam logic [11:0] R_META_BASE_LO = 12'h0D0;
  localparam logic [11:0] R_META_BASE_HI = 12'h0D4;
  localparam logic [11:0] R_META_SLOT_PAGES = 12'h0D8;
  localparam logic [11:0] R_META_INT_NODES = 12'h0DC;
  localparam logic [11:0] R_MRAM0 = 12'h0E0;
  localparam logic [11:0] R_CNT0 = 12'h100;
  localparam logic [11:0] R_REDO_STATUS = 12'h140;
  localparam logic [11:0] R_SB_SEQ_LO = 12'h144;
  localparam logic [11:0] R_SB_SEQ_HI = 12'h148;
  localparam logic [11:0] R_REDO_GEN = 12'h14C;
  localparam logic [11:0] R_FREE_PLACES = 12'h150;

  // ---------------------------------------------------------------------------
  // Status, interrupt and event codes
  // ---------------------------------------------------------------------------
  localparam int ST_ENABLED = 0;
  localparam int ST_STARTING = 1;
  localparam int ST_QUIESCING = 2;
  localparam int ST_ROLLBACK = 3;
  localparam int ST_FROZEN = 4;
  localparam int ST_TRACKING_LOST = 5;
  localparam int ST_ABORTED = 6;

  localparam int IRQ_ROLLBACK_DONE = 0;
  localparam int IRQ_ROLLBACK_FAILED = 1;
  localparam int IRQ_INTERVAL_ABORTED = 2;
  localparam int IRQ_CKPT_DROPPED = 3;
  localparam int IRQ_QUIESCE_TIMEOUT = 4;
  localparam int IRQ_ERR_EVENT = 5;
  localparam int IRQ_PROG_ERR = 6;
  localparam int IRQ_GUARD = 8;
  localparam int IRQ_TRACKING_LOST = 9;
  localparam int IRQ_FROZEN = 10;
  localparam int IRQ_START_DONE = 11;
  localparam int IRQ_REDO_COMMIT = 12;
  localparam int IRQ_REDO_ABORT = 13;
  localparam int IRQ_LOG_OVERFLOW = 16;
  localparam int IRQ_POINT_LOST = 17;
  localparam logic [31:0] IRQ_ALL = 32'h0003_FFFF;

  localparam int EV_ERR_INTAKE = 8'h01;
  localparam int EV_UNDO_AXI_ERR = 8'h02;
  localparam int EV_RING_OVERFLOW = 8'h03;
  localparam int EV_CKPT_DROPPED = 8'h04;
  localparam int EV_QUIESCE_TIMEOUT = 8'h05;
  localparam int EV_RECORD_BAD = 8'h06;
  localparam int EV_ROLLBACK_DONE = 8'h07;
  localparam int EV_ROLLBACK_REFUSED = 8'h08;
  localparam int EV_ROLLBACK_ESCALATE = 8'h09;
  localparam int EV_GUARD_BLOCK = 8'h0A;
  localparam int EV_TRIE_LOST = 8'h0C;
  localparam int EV_FREEZE = 8'h0D;
  localparam int EV_PROG_ERR = 8'h0E;
  localparam int EV_ROLLBACK_ABANDON = 8'h0F;
  localparam int EV_REDO_ABORT = 8'h10;
  localparam int EV_REDO_COMMIT = 8'h11;
  localparam int EV_RING_LINE_BAD = 8'h14;
  localparam int EV_POINT_LOST = 8'h15;
  localparam int EV_BASE_APPLIED = 8'h16;

  localparam int RA_MRAM = 1;
  localparam int RA_EXHAUST = 2;
  localparam int RA_CHECK = 3;
  localparam int RA_OVERRUN = 4;
  localparam int RA_ROLLBACK = 5;
  localparam int RA_LOST = 6;
  localparam int RA_SB_ERR = 7;

  // Counters
  localparam int CNT_FORWARDED = 11;
  localparam int CNT_COPIED = 12;
  localparam int CNT_COMMITS = 13;
  localparam int CNT_REDO_ABORTS = 14;
  localparam int CNT_RING_BAD = 15;

  localparam int PE_OVERLAP = 1;
  localparam int PE_UNALIGNED = 2;
  localparam int PE_META_TOO_SMALL = 3;
  localparam int PE_RING_TOO_SMALL = 4;
  localparam int PE_PERIOD_RANGE = 5;
  localparam int PE_RATIO_RANGE = 6;
  localparam int PE_DEPTH_RANGE = 7;
  localparam int PE_START_QUIESCING = 8;
  localparam int PE_CHANGE_ENABLED = 9;
  localparam int PE_MRAM_TOO_SMALL = 10;
  localparam int PE_NO_REGION = 11;
  localparam int PE_BUSY = 12;
  localparam int PE_NOT_ENABLED = 13;
  localparam int PE_NOT_BUILT = 14;
  localparam int PE_MRAM_LAYOUT = 15;

  localparam int ACT_LOG = 0;
  localparam int ACT_IRQ = 1;
  localparam int ACT_UNDO = 2;
  localparam int ACT_REDO = 3;
  localparam int ACT_FREEZE = 4;

  // ---------------------------------------------------------------------------
  // Testbench address map
  // ---------------------------------------------------------------------------
  // The DRAM model keeps a 4 MB window and aliases every address into it.
  localparam int DRAM_WIN_BEATS_W = 18;
  localparam logic [35:0] DATA_BASE = 36'h0_0000_0000;
  localparam int DATA_LINES = 16384;
  localparam int SNAP_LINES = 4096;
  localparam logic [35:0] RING_BASE = 36'h0_0010_0000;
  localparam logic [35:0] META_BASE = 36'h0_0020_0000;
  localparam int RECORDS_PER_PAGE = 51;
  localparam int RECORD_BYTES = 80;

  // MRAM areas of the default layout (byte addresses)
  localparam logic [29:0] MR_BASE_IMAGE = 30'h0010_0000;
  localparam logic [29:0] MR_ARENA_BASE = 30'h0100_0000;
  localparam logic [29:0] MR_RING_BASE = 30'h0200_0000;
  localparam logic [29:0] MR_POOL_BASE = 30'h0300_0000;
  localparam logic [29:0] MR_TAG_BASE = 30'h0380_0000;
  localparam int MR_SB_END = 32'h2000;
  localparam int MSRC_FWD = 0;
  localparam int MSRC_COPY = 1;
  localparam int MSRC_COMMIT = 2;
  localparam int MSRC_BASE = 3;

  // ---------------------------------------------------------------------------
  // CRC-32C, reflected, over bytes in order
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] crc32c_byte(input logic [31:0] crc, input logic [7:0] b);
    /*verilator no_inline_task*/
    logic [31:0] x;
    x = crc ^ {24'd0, b};
    for (int i = 0; i < 8; i++) x = x[0] ? ((x >> 1) ^ 32'h82F6_3B78) : (x >> 1);
    return x;
  endfunction

  // Record CRC over 80 bytes with bytes 12 to 15 taken as zero
  function automatic logic [31:0] record_crc(input logic [639:0] rec);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    for (int i = 0; i < 80; i++) begin
      if (i >= 12 && i < 16) crc = crc32c_byte(crc, 8'h00);
      else crc = crc32c_byte(crc, rec[8*i+:8]);
    end
    return ~crc;
  endfunction

  // Running CRC-32C over the 16 bytes of one beat, byte 0 first, no final inversion
  function automatic logic [31:0] crc32c_beat16(input logic [31:0] crc, input logic [127:0] beat);
    /*verilator no_inline_task*/
    logic [31:0] c;
    c = crc;
    for (int i = 0; i < 16; i++) c = crc32c_byte(c, beat[8*i+:8]);
    return c;
  endfunction

  // ---------------------------------------------------------------------------
  // Random numbers
  // ---------------------------------------------------------------------------
  // xorshift64, so both simulators produce the same stream from a seed
  function automatic logic [63:0] xs_next(input logic [63:0] state);
    logic [63:0] s;
    s = state ^ (state << 13);
    s = s ^ (s >> 7);
    s = s ^ (s << 17);
    return s;
  endfunction

  function automatic logic [63:0] seed_state(input int seed, input int salt);
    logic [63:0] s;
    s = {32'h9E37_79B9, 32'(seed)} ^ {32'(salt), 32'h7F4A_7C15};
    if (s == 64'd0) s = 64'h1;
    return s;
  endfunction

  // Initial DRAM contents, a function of the beat address
  function automatic logic [127:0] init_beat(input logic [35:0] addr);
    logic [31:0] a;
    a = addr[35:4];
    return {a ^ 32'hA5A5_0000, ~a, a * 32'h0001_0003, a};
  endfunction

endpackage
