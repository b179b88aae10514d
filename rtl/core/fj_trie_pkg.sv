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

  localparam int unsigned FILL_SLOTS = 8;
  localparam int unsigned FILL_W = $clog2(FILL_SLOTS);
  localparam int unsigned WB_SLOTS = 8;
  localparam int unsigned WB_W = $clog2(WB_SLOTS);
  localparam int unsigned WB_MAX_LEN = 16;

  // ---------------------------------------------------------------------------
  // DRAM IDs
  // ---------------------------------------------------------------------------
  localparam logic [1:0] IID_FILL = 2'd0;
  localparam logic [1:0] IID_WB = 2'd1;
  localparam logic [1:0] IID_FMT = 2'd2;

endpackage
