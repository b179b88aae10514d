// =============================================================================
// fj_icpt_pkg.sv : interceptor burst and region helpers
// =============================================================================

package fj_icpt_pkg;

  import fj_cpr_pkg::*;

  localparam int unsigned WR_IDX_W = $clog2(WR_ENTRIES);
  localparam int unsigned HINT_IDX_W = $clog2(HINT_ENTRIES);
  localparam int unsigned CLAIM_IDX_W = $clog2(CLAIM_ENTRIES);
  localparam int unsigned RD_IDX_W = $clog2(RD_ENTRIES);
  localparam int unsigned BEAT_W = $clog2(LINE_BEATS);

  typedef logic [BEAT_W-1:0] beat_idx_t;

  // ---------------------------------------------------------------------------
  // Burst legality
  // ---------------------------------------------------------------------------
  // Only 16-byte beats are performed. INCR must stay inside one line, and
  // WRAP must be 2 or 4 beats from an address aligned to the beat size.
  function automatic logic burst_legal(logic [5:0] addr_low, logic [7:0] len, logic [2:0] size,
                                       logic [1:0] burst);
    logic [2:0] end_beat;
    logic       legal;
    end_beat = {1'b0, addr_low[5:4]} + {1'b0, len[1:0]};
    legal    = 1'b0;
    if (size == AXI_SIZE_16) begin
      if (burst == AXI_INCR) legal = (len[7:2] == '0) && (end_beat <= 3'd3);
      else if (burst == AXI_WRAP) legal = (len == 8'd1 || len == 8'd3) && (addr_low[3:0] == '0);
    end
    return legal;
  endfunction

  // ---------------------------------------------------------------------------
  // Beat positions inside the line
  // ---------------------------------------------------------------------------
  // For WRAP the mask is len[1:0] (1 for two beats, 3 for four beats)
  function automatic beat_idx_t beat_pos(beat_idx_t start, beat_idx_t step, beat_idx_t mask,
                                         logic wrap);
    beat_idx_t sum;
    sum = start + step;
    return wrap ? ((start & ~mask) | (sum & mask)) : sum;
  endfunction

  function automatic beat_idx_t burst_base(beat_idx_t start, beat_idx_t mask, logic wrap);
    return wrap ? (start & ~mask) : start;
  endfunction

  // ---------------------------------------------------------------------------
  // Protected regions
  // ---------------------------------------------------------------------------
  function automatic logic line_protected(line_t line, region_t [NUM_REGIONS-1:0] regions);
    page_t            page;
    logic  [PAGE_W:0] offset;
    logic             hit;
    page = line_page(line);
    hit  = 1'b0;
    for (int r = 0; r < NUM_REGIONS; r++) begin
      offset = {1'b0, page} - {1'b0, regions[r].base};
      if (regions[r].pages != '0 && !offset[PAGE_W] && offset[PAGE_W-1:0] < regions[r].pages) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

endpackage
