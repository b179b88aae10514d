// =============================================================================
// fj_recov_pkg.sv : recovery sequencer types and ring helpers
// =============================================================================

package fj_recov_pkg;

  import fj_cpr_pkg::*;

  // ---------------------------------------------------------------------------
  // Replay outcome
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    RES_OK      = 2'd0,
    RES_BAD     = 2'd1,
    RES_STOPPED = 2'd2
  } replay_res_e;

  // Detail codes of EV_ROLLBACK_REFUSED
  localparam logic [15:0] REFUSE_DEPTH = 16'd1;
  localparam logic [15:0] REFUSE_BAD_REC = 16'd2;
  localparam logic [15:0] REFUSE_NOT_BUILT = 16'd4;

  localparam int unsigned DEPTH_W = 4;
  localparam int unsigned SEG_IDX_W = $clog2(RETAINED);
  localparam int unsigned LAST_SLOT = RECORDS_PER_PAGE - 1;

  // Event without the interval number, which is added when it leaves
  typedef struct packed {
    event_e      code;
    logic [3:0]  source;
    logic [1:0]  err_class;
    logic [15:0] detail;
    pa_t         addr;
  } ev_t;

  function automatic ev_t make_ev(event_e code, logic [15:0] detail);
    ev_t ev;
    ev        = '0;
    ev.code   = code;
    ev.detail = detail;
    return ev;
  endfunction

  // ---------------------------------------------------------------------------
  // Ring helpers
  // ---------------------------------------------------------------------------
  // Position of the record written just before pos
  function automatic ring_pos_t ring_prev(ring_pos_t pos, logic [23:0] ring_pages);
    ring_pos_t prev;
    if (pos.slot == '0) begin
      prev.page = (pos.page == '0) ? ring_pages - 24'd1 : pos.page - 24'd1;
      prev.slot = 6'(LAST_SLOT);
    end else begin
      prev.page = pos.page;
      prev.slot = pos.slot - 6'd1;
    end
    return prev;
  endfunction

  // Byte address of a record: slot * 80 is built from two shifts
  function automatic pa_t ring_addr(ring_pos_t pos, page_t ring_base);
    logic [11:0] offset;
    offset = {pos.slot, 6'b0} + {2'b0, pos.slot, 4'b0};
    return {ring_base + pos.page, offset};
  endfunction

endpackage
