// =============================================================================
// fj_trie_pkg.sv : trie walker internal codes
// =============================================================================

package fj_trie_pkg;

  // ---------------------------------------------------------------------------
  // Node cache answer
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    RSP_HIT  = 2'd0,
    RSP_MISS = 2'd1,
    RSP_WAIT = 2'd2,
    RSP_BUSY = 2'd3
  } cache_rsp_e;

  localparam int unsigned FILL_SLOTS = 16;
  localparam int unsigned FILL_W = $clog2(FILL_SLOTS);
  localparam int unsigned WB_SLOTS = 16;
  localparam int unsigned WB_W = $clog2(WB_SLOTS);
  localparam int unsigned WB_MAX_LEN = 4;
  localparam int unsigned LAND_DEPTH = 8;
  localparam int unsigned LAND_CNT_W = $clog2(LAND_DEPTH + 1);
  localparam int unsigned LAND_STOP = 3;

  // ---------------------------------------------------------------------------
  // DRAM IDs
  // ---------------------------------------------------------------------------
  localparam logic [1:0] IID_FILL = 2'd0;
  localparam logic [1:0] IID_WB = 2'd1;
  localparam logic [1:0] IID_FMT = 2'd2;

  // ---------------------------------------------------------------------------
  // Walk contexts
  // ---------------------------------------------------------------------------
  localparam int unsigned CTX = 32;
  localparam int unsigned CTX_W = $clog2(CTX);
  localparam int unsigned CTX_OPS = 22;
  localparam int unsigned CTX_CLAIMS = 8;
  localparam int unsigned CTX_FOLDS = 2;
  localparam int unsigned FOLD_AGE = 32;
  localparam int unsigned FOLD_AGE_W = $clog2(FOLD_AGE + 1);
  localparam int unsigned SHORT_W = 16;

  typedef logic [CTX_W-1:0] ctx_t;

  typedef enum logic [2:0] {
    LV_TAG,
    LV_ROOT,
    LV_L1,
    LV_L2,
    LV_LEAF
  } level_e;

  // Operation on the current trie, its forward lookup in the previous trie,
  // a copier claim on the previous trie, a fold into the current trie, a
  // copier leaf scan of the previous trie
  typedef enum logic [2:0] {
    ROLE_OP,
    ROLE_FWD,
    ROLE_CLAIM,
    ROLE_FOLD,
    ROLE_SCAN
  } role_e;

  typedef enum logic [3:0] {
    C_FREE,
    C_READY,
    C_CHAIN,
    C_RUN,
    C_FILL,
    C_LOGQ,
    C_ALLOC,
    C_HOLD,
    C_DONE,
    C_BUSY
  } ctx_state_e;

  // Walk position carried through the pipeline and parked in the table
  typedef struct packed {
    level_e level;
    logic [23:0] node;
    logic new_node;
  } walk_pos_t;

endpackage
