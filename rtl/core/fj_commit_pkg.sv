// =============================================================================
// fj_commit_pkg.sv : redo commit controller types
// =============================================================================

package fj_commit_pkg;
  import fj_cpr_pkg::*;

  localparam int unsigned CHAIN_APPLY = CHAIN_MAX_NOCONS + 1;

  // Purpose of a superblock write
  typedef enum logic [2:0] {
    SB_START,
    SB_COMMIT,
    SB_MARK,
    SB_FINAL,
    SB_DROP,
    SB_NONE
  } sb_use_e;

  // Engine copy of the chain and base image
  typedef struct packed {
    chain_ent_t [CHAIN_MAX-1:0] chain;
    logic [2:0]                 len;
    logic                       base_valid;
    logic                       base_area;
    gen_t                       base_gen;
    logic                       mark;
  } chain_state_t;

endpackage
