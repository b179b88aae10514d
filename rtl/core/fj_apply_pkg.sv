// =============================================================================
// fj_apply_pkg.sv : base apply engine types
// =============================================================================

package fj_apply_pkg;
  import fj_cpr_pkg::*;

  localparam int unsigned LEAF_BUFS = 4;
  localparam int unsigned LEAF_BUF_W = $clog2(LEAF_BUFS);
  localparam int unsigned COPY_SLOTS = 16;
  localparam int unsigned SLOT_W = $clog2(COPY_SLOTS);

  // Node reads set IID bit 5, line reads use {slot, tag beat}
  localparam int unsigned IID_NODE = 5;

  typedef logic [SLOT_W-1:0] slot_idx_t;
  typedef logic [IID_NODE-1:0] line_iid_t;

  // Page descriptor from the trie walker, in protected-line order
  typedef enum logic [1:0] {
    PAGE_ABSENT = 2'd0,
    PAGE_LEAF   = 2'd1,
    PAGE_BAD    = 2'd2,
    PAGE_END    = 2'd3
  } page_kind_e;

  typedef struct packed {
    page_kind_e            kind;
    logic [LEAF_BUF_W-1:0] leaf;
    page_t                 page;
  } page_desc_t;

  // Leaf sector as kept by the walker, pointer and valid bit of both lines
  typedef struct packed {
    mptr_t odd_ptr;
    logic  odd_valid;
    mptr_t even_ptr;
    logic  even_valid;
  } leaf_pair_t;

endpackage
