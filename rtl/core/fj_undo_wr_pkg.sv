// =============================================================================
// fj_undo_wr_pkg.sv : undo-log writer event causes
// =============================================================================

package fj_undo_wr_pkg;

  typedef enum logic [1:0] {
    UABORT_READ     = 2'd0,
    UABORT_WRITE    = 2'd1,
    UABORT_OVERFLOW = 2'd2,
    UABORT_DISCARD  = 2'd3
  } undo_abort_e;

endpackage
