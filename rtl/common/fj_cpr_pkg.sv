// =============================================================================
// fj_cpr_pkg.sv : shared types, formats and register map
// =============================================================================

package fj_cpr_pkg;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned PA_W            = 36;
  localparam int unsigned MA_W            = 30;
  localparam int unsigned DATA_W          = 128;
  localparam int unsigned STRB_W          = DATA_W / 8;
  localparam int unsigned LINE_BYTES      = 64;
  localparam int unsigned LINE_BEATS      = 4;
  localparam int unsigned LINE_W          = PA_W - 6;
  localparam int unsigned PAGE_W          = PA_W - 12;
  localparam int unsigned MLINE_W         = MA_W - 6;

  localparam int unsigned NUM_REGIONS     = 4;
  localparam int unsigned WR_ENTRIES      = 16;
  localparam int unsigned HINT_ENTRIES    = 4;
  localparam int unsigned CLAIM_ENTRIES   = 8;
  localparam int unsigned RD_ENTRIES      = 32;
  localparam int unsigned CAM_ENTRIES     = WR_ENTRIES + HINT_ENTRIES + CLAIM_ENTRIES + RD_ENTRIES;

  localparam int unsigned FLT_SETS        = 512;
  localparam int unsigned FLT_WAYS        = 4;
  localparam int unsigned FLT_SET_W       = $clog2(FLT_SETS);

  localparam int unsigned LEAF_FRAMES     = 32;
  localparam int unsigned INT_FRAMES      = 64;
  localparam int unsigned LEAF_SECTORS    = 32;
  localparam int unsigned INT_SECTORS     = 64;
  localparam int unsigned LEAF_ENTRIES    = 64;
  localparam int unsigned INT_ENTRIES     = 256;
  localparam int unsigned BUILD_SLOTS     = 3;

  localparam int unsigned RETAINED        = 8;
  localparam int unsigned RECORD_BEATS    = 5;
  localparam int unsigned RECORD_BYTES    = 80;
  localparam int unsigned RECORDS_PER_PAGE = 51;
  localparam int unsigned REPLAY_READS    = 8;

  localparam int unsigned ERR_LINES       = 16;
  localparam int unsigned ERR_CLASSES     = 4;
  localparam int unsigned ERRLOG_DEPTH    = 64;

  localparam int unsigned MIN_UNDO_PERIOD = 1024;
  localparam int unsigned MAX_REDO_RATIO  = 127;
  localparam int unsigned MIN_RING_PAGES  = 16;

  // Internal memory-client ID and source field of the memory masters
  localparam int unsigned IID_W           = 6;
  localparam int unsigned SRC_W           = 2;
  localparam int unsigned M_ID_W          = IID_W + SRC_W;

  // ---------------------------------------------------------------------------
  // Basic types
  // ---------------------------------------------------------------------------
  typedef logic [PA_W-1:0]   pa_t;
  typedef logic [MA_W-1:0]   ma_t;
  typedef logic [LINE_W-1:0] line_t;
  typedef logic [PAGE_W-1:0] page_t;
  typedef logic [DATA_W-1:0] beat_t;
  typedef logic [STRB_W-1:0] strb_t;
  typedef logic [31:0]       gin_t;
  typedef logic [6:0]        stamp_t;
  typedef logic [15:0]       gen_t;
  typedef logic [23:0]       node_t;
  typedef logic [23:0]       mptr_t;
  typedef logic [1:0]        slot_t;
  typedef logic [31:0]       seq_t;
  typedef logic [31:0]       crc_t;
  typedef logic [IID_W-1:0]  iid_t;

  // Interval tag a write takes at its AW handshake
  typedef struct packed {
    gin_t   gin;
    stamp_t stamp;
    gen_t   gen;
  } epoch_t;

  // ---------------------------------------------------------------------------
  // AXI constants
  // ---------------------------------------------------------------------------
  localparam logic [1:0] AXI_OKAY   = 2'b00;
  localparam logic [1:0] AXI_EXOKAY = 2'b01;
  localparam logic [1:0] AXI_SLVERR = 2'b10;
  localparam logic [1:0] AXI_DECERR = 2'b11;

  localparam logic [1:0] AXI_FIXED  = 2'b00;
  localparam logic [1:0] AXI_INCR   = 2'b01;
  localparam logic [1:0] AXI_WRAP   = 2'b10;

  localparam logic [2:0] AXI_SIZE_16 = 3'd4;

  // ---------------------------------------------------------------------------
  // Internal memory-client channels
  // ---------------------------------------------------------------------------
  // Engine clients always take R and B; every burst is INCR of 16-byte beats.
  typedef struct packed {
    pa_t        addr;
    logic [7:0] len;
    iid_t       id;
  } mem_a_t;

  typedef struct packed {
    beat_t data;
    strb_t strb;
    logic  last;
  } mem_w_t;

  typedef struct packed {
    iid_t       id;
    logic [1:0] resp;
  } mem_b_t;

  typedef struct packed {
    iid_t       id;
    beat_t      data;
    logic [1:0] resp;
    logic       last;
  } mem_r_t;

  // DRAM master sources
  localparam logic [SRC_W-1:0] DSRC_L2     = 2'd0;
  localparam logic [SRC_W-1:0] DSRC_UNDO   = 2'd1;
  localparam logic [SRC_W-1:0] DSRC_TRIE   = 2'd2;
  localparam logic [SRC_W-1:0] DSRC_RECOV  = 2'd3;

  // MRAM master sources
  localparam logic [SRC_W-1:0] MSRC_FWD    = 2'd0;
  localparam logic [SRC_W-1:0] MSRC_COPY   = 2'd1;
  localparam logic [SRC_W-1:0] MSRC_COMMIT = 2'd2;
  localparam logic [SRC_W-1:0] MSRC_BASE   = 2'd3;

  // ---------------------------------------------------------------------------
  // Write-path decision stream
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    DEC_WRITE = 2'd0,
    DEC_HINT  = 2'd1,
    DEC_MARK  = 2'd2
  } dec_kind_e;

  // Entry number: writes 0..15, hints 16..19
  typedef logic [4:0] ent_t;
  localparam ent_t ENT_HINT0 = 5'd16;

  typedef struct packed {
    dec_kind_e kind;
    ent_t      ent;
    line_t     line;
    epoch_t    epoch;
  } dec_req_t;

  typedef struct packed {
    dec_kind_e kind;
    ent_t      ent;
    line_t     line;
    epoch_t    epoch;
    logic      fwd;
    mptr_t     fwd_ptr;
  } log_req_t;

  typedef struct packed {
    line_t      line;
    logic [7:0] tag;
  } flt_fill_t;

  // Previous-trie claim (copier) and its answer, matched by tag
  localparam int unsigned CLAIM_TAG_W = $clog2(CLAIM_ENTRIES);
  typedef logic [CLAIM_TAG_W-1:0] claim_tag_t;

  typedef enum logic [1:0] {
    CLAIM_SKIP  = 2'd0,
    CLAIM_ALLOC = 2'd1,
    CLAIM_FAIL  = 2'd2,
    CLAIM_SCAN  = 2'd3
  } claim_rsp_e;

  typedef struct packed {
    claim_rsp_e rsp;
    mptr_t      ptr;
    claim_tag_t tag;
  } claim_rsp_t;

  // Leaf scan of the previous trie for the copier. The walker answers on the
  // claim answer port with CLAIM_SCAN, the scan's tag and a scan_ans_t in the
  // pointer field.
  localparam int unsigned SCAN_ENTRIES = 2;

  typedef struct packed {
    page_t      page;
    claim_tag_t tag;
  } scan_req_t;

  typedef struct packed {
    logic [14:0] rsvd;
    logic        fail;
    logic        last;
    logic [1:0]  mask;
    logic [4:0]  sector;
  } scan_ans_t;

  // Fold into the current trie: one leaf sector, a mask of its two lines
  typedef struct packed {
    page_t      page;
    logic [4:0] sector;
    logic [1:0] mask;
  } fold_req_t;

  // ---------------------------------------------------------------------------
  // Ring position and segment table
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [23:0] page;
    logic [5:0]  slot;
  } ring_pos_t;

  typedef struct packed {
    logic      valid;
    logic      aborted;
    ring_pos_t start;
    seq_t      seq;
    gin_t      gin;
  } seg_t;

  // ---------------------------------------------------------------------------
  // Undo record header (first beat of a five-beat record)
  // ---------------------------------------------------------------------------
  typedef struct packed {
    crc_t        crc;
    seq_t        seq;
    gin_t        gin;
    logic [1:0]  rsvd;
    line_t       line;
  } rec_hdr_t;

  // ---------------------------------------------------------------------------
  // Trie sectors: 96 bits of entries and a CRC-32C
  // ---------------------------------------------------------------------------
  localparam logic [1:0] LVL_LEAF = 2'd0;
  localparam logic [1:0] LVL_L2   = 2'd1;
  localparam logic [1:0] LVL_L1   = 2'd2;
  localparam logic [1:0] LVL_ROOT = 2'd3;

  typedef struct packed {
    logic [14:0] rsvd;
    mptr_t       ptr;
    stamp_t      stamp;
    logic        folded;
    logic        valid;
  } leaf_ent_t;

  typedef struct packed {
    crc_t      crc;
    leaf_ent_t odd;
    leaf_ent_t even;
  } leaf_sec_t;

  typedef struct packed {
    crc_t  crc;
    node_t e3;
    node_t e2;
    node_t e1;
    node_t e0;
  } int_sec_t;

  // Position word that stands in the CRC field while the CRC is computed.
  // It names the pool, not the level, so that a slot can be formatted
  // before its nodes are given levels.
  localparam logic [1:0] POOL_LEAF = 2'd0;
  localparam logic [1:0] POOL_INT  = 2'd1;

  typedef struct packed {
    logic [1:0] pool;
    node_t      node;
    logic [5:0] sector;
  } sec_pos_t;

  // Protected region as programmed and as recorded in a superblock
  typedef struct packed {
    page_t       base;
    logic [23:0] pages;
  } region_t;

  // ---------------------------------------------------------------------------
  // MRAM formats
  // ---------------------------------------------------------------------------
  localparam int unsigned ARENAS          = 8;
  localparam int unsigned CHAIN_MAX       = 6;
  localparam int unsigned CHAIN_MAX_NOCONS = 4;
  localparam int unsigned SB_BEATS        = 16;
  localparam int unsigned RING_PTRS       = 15;
  localparam int unsigned NODE_HDR_BYTES  = 16;
  localparam int unsigned MTAG_BYTES      = 16;
  localparam ma_t         SB_ADDR0        = 30'h0000_0000;
  localparam ma_t         SB_ADDR1        = 30'h0000_1000;
  localparam ma_t         SB_AREA_END     = 30'h0000_2000;
  localparam logic [31:0] SB_MAGIC        = 32'h464A_5342;
  localparam logic [7:0]  SB_VERSION      = 8'h01;

  typedef logic [2:0] arena_t;

  // Free-ring position: lap bit, ring line, pointer slot 0 to 14
  typedef struct packed {
    logic        lap;
    logic [26:0] line;
    logic [3:0]  slot;
  } fpos_t;

  // Free-ring line: fifteen pointer words and a CRC over the line, CRC zero
  typedef struct packed {
    crc_t               crc;
    logic [14:0][31:0]  word;
  } ring_line_t;

  // Line tag: CRC over the four data beats and this beat with the CRC zero
  typedef struct packed {
    crc_t        crc;
    logic [39:0] rsvd;
    mptr_t       ptr;
    logic [1:0]  rsvd0;
    line_t       line;
  } mtag_t;

  // Arena node header: CRC over the node bytes and this beat with the CRC zero
  typedef struct packed {
    crc_t        crc;
    logic [15:0] rsvd1;
    gen_t        gen;
    logic [7:0]  rsvd0;
    node_t       node;
    page_t       prefix;
    logic [5:0]  rsvd;
    logic [1:0]  level;
  } node_hdr_t;

  // Checkpoint levels in the chain
  localparam logic [1:0] CKLVL_SECOND = 2'd0;
  localparam logic [1:0] CKLVL_MINUTE = 2'd1;
  localparam logic [1:0] CKLVL_HOUR   = 2'd2;

  typedef struct packed {
    logic [31:0] rsvd1;
    node_t       leaves;
    node_t       ints;
    gen_t        last_gen;
    gen_t        first_gen;
    logic [8:0]  rsvd0;
    arena_t      arena;
    logic        full;
    logic [1:0]  level;
    logic        valid;
  } chain_ent_t;

  // Superblock beats 0, 1 and 4; beats 2 and 3 hold the regions
  typedef struct packed {
    logic [23:0] rsvd;
    logic [7:0]  version;
    logic [31:0] magic;
    logic [63:0] seq;
  } sb_head_t;

  typedef struct packed {
    logic [31:0] rsvd;
    fpos_t       limit;
    fpos_t       tail;
    fpos_t       head;
  } sb_free_t;

  typedef struct packed {
    logic [95:0] rsvd1;
    gen_t        base_gen;
    logic [6:0]  rsvd0;
    logic [2:0]  chain_len;
    logic [2:0]  apply_idx;
    logic        apply_mark;
    logic        base_area;
    logic        base_valid;
  } sb_state_t;

  // Whole superblock, beat 0 in the low bits
  typedef struct packed {
    crc_t                         crc;
    logic [4*DATA_W+95:0]         rsvd;
    chain_ent_t [CHAIN_MAX-1:0]   chain;
    sb_state_t                    state;
    logic [31:0]                  rsvd_r23;
    region_t [1:0]                region_hi;
    logic [31:0]                  rsvd_r01;
    region_t [1:0]                region_lo;
    sb_free_t                     free;
    sb_head_t                     head;
  } sb_t;

  // ---------------------------------------------------------------------------
  // Configuration from the register block
  // ---------------------------------------------------------------------------
  typedef struct packed {
    region_t [NUM_REGIONS-1:0] region;
    page_t                     ring_base;
    logic [23:0]               ring_pages;
    page_t                     meta_base;
    logic [23:0]               meta_slot_pages;
    logic [23:0]               meta_int_nodes;
    logic [31:0]               undo_period;
    logic [6:0]                redo_ratio;
    logic [7:0]                minute_ratio;
    logic [7:0]                hour_ratio;
    logic [31:0]               quiesce_timeout;
    logic [31:0]               scrub_period;
    ma_t                       mram_base_image;
    ma_t                       mram_arena_base;
    logic [17:0]               mram_arena_pages;
    ma_t                       mram_ring_base;
    logic [17:0]               mram_ring_pages;
    ma_t                       mram_pool_base;
    logic [23:0]               mram_pool_lines;
    ma_t                       mram_tag_base;
  } cfg_t;

  // ---------------------------------------------------------------------------
  // Error intake and policy
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    CLASS_LOCKSTEP = 2'd0,
    CLASS_ECC      = 2'd1,
    CLASS_WATCHDOG = 2'd2,
    CLASS_POWER    = 2'd3
  } err_class_e;

  typedef enum logic [2:0] {
    ACT_LOG    = 3'd0,
    ACT_IRQ    = 3'd1,
    ACT_UNDO   = 3'd2,
    ACT_REDO   = 3'd3,
    ACT_FREEZE = 3'd4
  } action_e;

  typedef struct packed {
    action_e    action;
    logic [3:0] depth;
  } policy_t;

  typedef enum logic {
    QMODE_CHECKPOINT = 1'b0,
    QMODE_ROLLBACK   = 1'b1
  } qmode_e;

  // ---------------------------------------------------------------------------
  // Interrupt, counter and status fields driven by the units
  // ---------------------------------------------------------------------------
  // IRQ_STATUS and IRQ_ENABLE
  localparam int unsigned IRQ_ROLLBACK_DONE    = 0;
  localparam int unsigned IRQ_ROLLBACK_FAILED  = 1;
  localparam int unsigned IRQ_INTERVAL_ABORTED = 2;
  localparam int unsigned IRQ_CKPT_DROPPED     = 3;
  localparam int unsigned IRQ_QUIESCE_TIMEOUT  = 4;
  localparam int unsigned IRQ_ERR_EVENT        = 5;
  localparam int unsigned IRQ_PROG_ERR         = 6;
  localparam int unsigned IRQ_ECC_UNCORR       = 7;
  localparam int unsigned IRQ_GUARD            = 8;
  localparam int unsigned IRQ_TRACKING_LOST    = 9;
  localparam int unsigned IRQ_FROZEN           = 10;
  localparam int unsigned IRQ_START_DONE       = 11;
  localparam int unsigned IRQ_REDO_COMMIT      = 12;
  localparam int unsigned IRQ_REDO_ABORT       = 13;
  localparam int unsigned IRQ_RESTORE_DONE     = 14;
  localparam int unsigned IRQ_RESTORE_FAILED   = 15;
  localparam int unsigned IRQ_LOG_OVERFLOW     = 16;
  localparam int unsigned IRQ_POINT_LOST       = 17;
  localparam int unsigned IRQ_W                = 18;

  // Counters, in register order from REG_CNT0
  localparam int unsigned NUM_COUNTERS   = 16;
  localparam int unsigned CNT_WRITES     = 0;
  localparam int unsigned CNT_FAST       = 1;
  localparam int unsigned CNT_RECORDS    = 2;
  localparam int unsigned CNT_TRIE_HITS  = 3;
  localparam int unsigned CNT_HINTS      = 4;
  localparam int unsigned CNT_ROLLBACKS  = 5;
  localparam int unsigned CNT_RESTORED   = 6;
  localparam int unsigned CNT_ECC_CORR   = 7;
  localparam int unsigned CNT_ECC_UNCORR = 8;
  localparam int unsigned CNT_DROPPED    = 9;
  localparam int unsigned CNT_ERR_EVENTS = 10;
  localparam int unsigned CNT_FORWARDED  = 11;
  localparam int unsigned CNT_COPIED     = 12;
  localparam int unsigned CNT_COMMITS    = 13;
  localparam int unsigned CNT_REDO_ABORTS = 14;
  localparam int unsigned CNT_RING_BAD   = 15;

  // REDO_STATUS
  localparam int unsigned RST_CHAIN_LSB  = 0;
  localparam int unsigned RST_BASE_VALID = 3;
  localparam int unsigned RST_BASE_AREA  = 4;
  localparam int unsigned RST_APPLY_MARK = 5;
  localparam int unsigned RST_WINDOW     = 6;
  localparam int unsigned RST_COPYING    = 7;
  localparam int unsigned RST_COMMITTING = 8;
  localparam int unsigned RST_APPLYING   = 9;
  localparam int unsigned RST_FOLDING    = 10;
  localparam int unsigned RST_CAPTURE    = 11;
  localparam int unsigned RST_SB_SLOT    = 12;

  // RESTORE_STATUS
  localparam int unsigned RS_STATE_LSB     = 0;
  localparam int unsigned RS_SLOT          = 2;
  localparam int unsigned RS_PREFIX_LSB    = 3;
  localparam int unsigned RS_CHAIN_LSB     = 6;
  localparam int unsigned RS_VALID_LSB     = 9;
  localparam int unsigned RS_OTHER         = 12;
  localparam int unsigned RS_OTHER_LEN_LSB = 13;
  localparam int unsigned RS_DETAIL_LSB    = 16;
  localparam int unsigned RS_POSITION_LSB  = 20;

  typedef enum logic [1:0] {
    RSTATE_NONE    = 2'd0,
    RSTATE_RUNNING = 2'd1,
    RSTATE_DONE    = 2'd2,
    RSTATE_FAILED  = 2'd3
  } rs_state_e;

  // Result of the last restore, held until the next one starts
  typedef struct packed {
    logic [63:0] other_seq;
    logic [63:0] seq;
    logic [3:0]  position;
    logic [2:0]  detail;
    logic [2:0]  other_len;
    logic        other;
    logic [2:0]  valid_len;
    logic [2:0]  chain_len;
    logic [2:0]  prefix;
    logic        slot;
    logic        ok;
    logic        ended;
  } rs_result_t;

  // RESTORE_STATUS as read by software
  function automatic logic [31:0] rs_status_word(logic running, rs_result_t res);
    logic [31:0] word;
    rs_state_e   state;
    state = RSTATE_NONE;
    if (running) state = RSTATE_RUNNING;
    else if (res.ended && res.ok) state = RSTATE_DONE;
    else if (res.ended) state = RSTATE_FAILED;
    word                      = '0;
    word[RS_STATE_LSB+:2]     = state;
    word[RS_SLOT]             = res.slot;
    word[RS_PREFIX_LSB+:3]    = res.prefix;
    word[RS_CHAIN_LSB+:3]     = res.chain_len;
    word[RS_VALID_LSB+:3]     = res.valid_len;
    word[RS_OTHER]            = res.other;
    word[RS_OTHER_LEN_LSB+:3] = res.other_len;
    word[RS_DETAIL_LSB+:3]    = res.detail;
    word[RS_POSITION_LSB+:4]  = res.position;
    return word;
  endfunction

  // Error log event codes
  typedef enum logic [7:0] {
    EV_NONE              = 8'h00,
    EV_ERR_INTAKE        = 8'h01,
    EV_UNDO_AXI_ERR      = 8'h02,
    EV_RING_OVERFLOW     = 8'h03,
    EV_CKPT_DROPPED      = 8'h04,
    EV_QUIESCE_TIMEOUT   = 8'h05,
    EV_RECORD_BAD        = 8'h06,
    EV_ROLLBACK_DONE     = 8'h07,
    EV_ROLLBACK_REFUSED  = 8'h08,
    EV_ROLLBACK_ESCALATE = 8'h09,
    EV_GUARD_BLOCK       = 8'h0A,
    EV_ECC_UNCORR        = 8'h0B,
    EV_TRIE_LOST         = 8'h0C,
    EV_FREEZE            = 8'h0D,
    EV_PROG_ERR          = 8'h0E,
    EV_ROLLBACK_ABANDON  = 8'h0F,
    EV_REDO_ABORT        = 8'h10,
    EV_REDO_COMMIT       = 8'h11,
    EV_RESTORE_DONE      = 8'h12,
    EV_RESTORE_FAILED    = 8'h13,
    EV_RING_LINE_BAD     = 8'h14,
    EV_POINT_LOST        = 8'h15,
    EV_BASE_APPLIED      = 8'h16,
    EV_RESTORE_OTHER     = 8'h17
  } event_e;

  // Redo abort causes (detail field of EV_REDO_ABORT)
  typedef enum logic [2:0] {
    RABORT_NONE    = 3'd0,
    RABORT_MRAM    = 3'd1,
    RABORT_EXHAUST = 3'd2,
    RABORT_CHECK   = 3'd3,
    RABORT_OVERRUN = 3'd4,
    RABORT_ROLLBACK = 3'd5,
    RABORT_LOST    = 3'd6,
    RABORT_SB_ERR  = 3'd7
  } rabort_e;

  // Record check failures (detail field of EV_RECORD_BAD)
  localparam int unsigned RBAD_CRC      = 0;
  localparam int unsigned RBAD_SEQ      = 1;
  localparam int unsigned RBAD_INTERVAL = 2;
  localparam int unsigned RBAD_ADDR     = 3;
  localparam int unsigned RBAD_AXI      = 4;

  // Error log entry as written by the units
  typedef struct packed {
    event_e      code;
    logic [3:0]  source;
    logic [1:0]  err_class;
    logic [15:0] detail;
    gin_t        gin;
    pa_t         addr;
  } log_ent_t;

  // ---------------------------------------------------------------------------
  // CRC-32C, reflected, polynomial 0x1EDC6F41
  // ---------------------------------------------------------------------------
  localparam crc_t CRC_POLY_REV = 32'h82F6_3B78;
  localparam crc_t CRC_INIT     = 32'hFFFF_FFFF;
  localparam crc_t CRC_XOROUT   = 32'hFFFF_FFFF;

  // Bit-serial reference of one 128-bit step, used only to build the tables
  function automatic crc_t crc32c_serial(crc_t crc_in, beat_t data);
    crc_t crc;
    crc = crc_in;
    for (int i = 0; i < DATA_W; i++) begin
      if (crc[0] ^ data[i]) begin
        crc = (crc >> 1) ^ CRC_POLY_REV;
      end else begin
        crc = crc >> 1;
      end
    end
    return crc;
  endfunction

  // Output bit j of a step is the parity of the masked CRC and data bits,
  // because the step is linear. The masks are built at elaboration, so each
  // bit maps to a balanced XOR tree instead of a 128-deep chain.
  function automatic logic [32*32-1:0] crc32c_crc_masks();
    logic [32*32-1:0] masks;
    crc_t             column;
    masks = '0;
    for (int k = 0; k < 32; k++) begin
      column = crc32c_serial(crc_t'(1) << k, '0);
      for (int j = 0; j < 32; j++) masks[j*32+k] = column[j];
    end
    return masks;
  endfunction

  function automatic logic [32*DATA_W-1:0] crc32c_data_masks();
    logic [32*DATA_W-1:0] masks;
    crc_t                 column;
    masks = '0;
    for (int k = 0; k < DATA_W; k++) begin
      column = crc32c_serial('0, beat_t'(1) << k);
      for (int j = 0; j < 32; j++) masks[j*DATA_W+k] = column[j];
    end
    return masks;
  endfunction

  localparam logic [32*32-1:0] CRC_MASK_CRC = crc32c_crc_masks();
  localparam logic [32*DATA_W-1:0] CRC_MASK_DATA = crc32c_data_masks();

  // Advance the running CRC over one 128-bit beat, byte 0 first
  function automatic crc_t crc32c_beat(crc_t crc_in, beat_t data);
    crc_t crc;
    for (int j = 0; j < 32; j++) begin
      crc[j] = ^(crc_in & CRC_MASK_CRC[j*32+:32]) ^ ^(data & CRC_MASK_DATA[j*DATA_W+:DATA_W]);
    end
    return crc;
  endfunction

  // Sector CRC: the 96-bit payload followed by the position word
  function automatic crc_t sector_crc(logic [95:0] payload, sec_pos_t pos);
    return crc32c_beat(CRC_INIT, {pos, payload}) ^ CRC_XOROUT;
  endfunction

  // ---------------------------------------------------------------------------
  // SECDED (extended Hamming) check-bit count
  // ---------------------------------------------------------------------------
  function automatic int unsigned ecc_bits(int unsigned data_bits);
    int unsigned r;
    r = 1;
    while ((1 << r) < data_bits + r + 1) r++;
    return r + 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Small helpers
  // ---------------------------------------------------------------------------
  function automatic line_t pa_line(pa_t pa);
    return pa[PA_W-1:6];
  endfunction

  function automatic page_t line_page(line_t line);
    return line[LINE_W-1:6];
  endfunction

endpackage
