// =============================================================================
// fj_consol_pkg.sv : consolidator types
// =============================================================================

package fj_consol_pkg;
  import fj_cpr_pkg::*;

  localparam int unsigned LEAF_BUFS = 4;
  localparam int unsigned LEAF_BUF_W = $clog2(LEAF_BUFS);
  localparam int unsigned CHECK_LINES = 16;
  localparam int unsigned OUT_BUFS = 2;
  localparam int unsigned INT_DEPTHS = 3;

  // MRAM IDs inside the committer's sub-client field
  localparam int unsigned CID_READ_A = 0;
  localparam int unsigned CID_READ_B = 1;
  localparam int unsigned CID_CHECK = 2;
  localparam int unsigned CID_WRITE = 3;

  // Line of an input trie, or of the merged stream
  typedef enum logic [1:0] {
    LK_VALID   = 2'd0,
    LK_MARK    = 2'd1,
    LK_UNKNOWN = 2'd2
  } line_kind_e;

  typedef struct packed {
    line_kind_e kind;
    line_t      line;
    mptr_t      ptr;
  } cline_t;

  // Merged line with the older pointer it replaces
  typedef struct packed {
    cline_t line;
    logic   ret_valid;
    mptr_t  ret_ptr;
  } mline_t;

  // Line of the result, pointer 0 for a lost mark
  typedef struct packed {
    line_t line;
    mptr_t ptr;
  } rline_t;

  // Valid bit and pointer of both lines of a leaf sector
  typedef struct packed {
    mptr_t odd_ptr;
    logic  odd_valid;
    mptr_t even_ptr;
    logic  even_valid;
  } pair_t;

  // Arena of a trie: body and header bases of both pools
  typedef struct packed {
    ma_t int_base;
    ma_t leaf_base;
    ma_t int_hdr;
    ma_t leaf_hdr;
  } arena_map_t;

endpackage
