// =============================================================================
// fj_commit_pkg.sv : redo commit controller types
// =============================================================================

package fj_commit_pkg;
  import fj_cpr_pkg::*;
  import fj_copier_pkg::*;

  localparam int unsigned CHAIN_APPLY = CHAIN_MAX_NOCONS + 1;

  // Purpose of a superblock write
  typedef enum logic [2:0] {
    SB_START,
    SB_COMMIT,
    SB_MARK,
    SB_FINAL,
    SB_DROP,
    SB_STEP,
    SB_RELEASE,
    SB_NONE
  } sb_use_e;

  // Consolidation step that applies to the engine chain
  typedef enum logic [2:0] {
    STEP_NONE,
    STEP_SECOND_MERGE,
    STEP_SECOND_MOVE,
    STEP_MINUTE_MERGE,
    STEP_MINUTE_MOVE,
    STEP_MINUTE_ROLL,
    STEP_HOUR_APPLY,
    STEP_HOUR_ROLL
  } step_e;

  // Engine copy of the chain and base image
  typedef struct packed {
    chain_ent_t [CHAIN_MAX-1:0] chain;
    logic [2:0]                 len;
    logic                       base_valid;
    logic                       base_area;
    gen_t                       base_gen;
    logic                       mark;
    logic [7:0]                 seconds;
    logic [7:0]                 minutes;
  } chain_state_t;

  // Controller states
  typedef enum logic [4:0] {
    C_OFF,
    C_SCAN,
    C_FORMAT,
    C_IDLE,
    C_JOB_ISSUE,
    C_JOB,
    C_SETTLE,
    C_SYNC,
    C_NODES,
    C_FLUSH,
    C_SB_WAIT,
    C_APPLY,
    C_ABORT_SETTLE,
    C_ABORT,
    C_HALT,
    C_MERGE,
    C_RELEASE
  } ctl_e;

  // Controller registers seen by the status decode
  typedef struct packed {
    ctl_e       state;
    sb_use_e    sb_use;
    copy_mode_e job_mode;
    logic       halted;
    logic       sb_stop;
    logic       ck_active;
    logic       ck_sb;
    logic       fwd_done;
    logic       cap_pend;
    logic       fold_pend;
    logic       rb_pend;
    logic       apply_pend;
    logic       exh_loop;
    logic       cons_pend;
    logic       drop_pend;
  } ctl_view_t;

endpackage
