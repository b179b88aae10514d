// =============================================================================
// fj_copier_pkg.sv : redo copier job and status types
// =============================================================================

package fj_copier_pkg;
  import fj_cpr_pkg::*;

  // ---------------------------------------------------------------------------
  // Job port
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    JOB_COPY      = 2'd0,
    JOB_FOLD      = 2'd1,
    JOB_FOLD_FREE = 2'd2,
    JOB_CAPTURE   = 2'd3
  } copy_mode_e;

  typedef struct packed {
    copy_mode_e mode;
    slot_t      slot;
    node_t      int_count;
    node_t      leaf_count;
  } copy_job_t;

  typedef enum logic [2:0] {
    COPY_OK        = 3'd0,
    COPY_NODE_BAD  = 3'd1,
    COPY_MRAM_ERR  = 3'd2,
    COPY_EXHAUSTED = 3'd3,
    COPY_ABORTED   = 3'd4
  } copy_stat_e;

  // ---------------------------------------------------------------------------
  // Walk sizes and IDs
  // ---------------------------------------------------------------------------
  localparam int unsigned BUF_SLOTS = 2 * CLAIM_ENTRIES;
  localparam int unsigned BUF_SLOT_W = $clog2(BUF_SLOTS);
  localparam int unsigned TICKETS = 32;
  localparam int unsigned TICKET_W = $clog2(TICKETS);

  // DRAM IID[5:4] of the copier on the shared recovery source
  localparam logic [1:0] DRAM_IID_HI = 2'b10;

  typedef logic [1:0] level_t;
  typedef logic [BUF_SLOT_W-1:0] buf_slot_t;
  typedef logic [TICKET_W-1:0] ticket_t;

  // Node waiting for its sector reads
  typedef struct packed {
    node_t node;
    page_t prefix;
  } walk_node_t;

  // Leaf sector with at least one valid entry or pointer
  typedef struct packed {
    page_t            page;
    logic [4:0]       sector;
    logic [1:0]       valid;
    logic [1:0][23:0] ptr;
  } leaf_item_t;

  // Line whose data and tag CRC are ready for MRAM
  typedef struct packed {
    buf_slot_t slot;
    mptr_t     ptr;
    line_t     line;
    crc_t      crc;
  } line_done_t;

endpackage
