// =============================================================================
// fj_commit_exh.sv : exhaustion recovery counts and next step
// =============================================================================

module fj_commit_exh
  import fj_cpr_pkg::*;
  import fj_commit_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input cfg_t i_cfg,
    input logic i_enable,
    input logic i_clear,

    // Allocator head
    input logic i_take,
    input logic i_head_reset,
    input logic i_head_load,
    input logic i_head_commit,

    // Free list positions
    input fpos_t i_limit,
    input fpos_t i_tail,

    // Recovery after an exhaustion abort
    input  logic             i_loop,
    input  logic    [2:0]    i_chain_len,
    output logic             o_more,
    output sb_use_e          o_use
);

  // ---------------------------------------------------------------------------
  // Ring geometry
  // ---------------------------------------------------------------------------
  logic [31:0] ring_lines;
  logic [31:0] ring_places;
  logic [31:0] prot_lines_r;

  assign ring_lines  = {8'd0, i_cfg.mram_ring_pages, 6'd0};
  assign ring_places = (ring_lines << 4) - ring_lines;

  function automatic logic [31:0] place_index(logic [26:0] line, logic [3:0] slot);
    return (32'(line) << 4) - 32'(line) + 32'(slot);
  endfunction

  // Places from one position to a later one, less than a lap apart
  function automatic logic [31:0] places(fpos_t from, fpos_t to, logic [31:0] ring);
    logic [31:0] from_index;
    logic [31:0] to_index;
    from_index = place_index(from.line, from.slot);
    to_index   = place_index(to.line, to.slot);
    if (from.lap == to.lap) return to_index - from_index;
    return to_index + ring - from_index;
  endfunction

  always_ff @(posedge i_clk) begin
    prot_lines_r <= {
      (26'(i_cfg.region[0].pages) + 26'(i_cfg.region[1].pages) +
                      26'(i_cfg.region[2].pages) + 26'(i_cfg.region[3].pages)),
      6'd0
    };
  end

  // ---------------------------------------------------------------------------
  // Pointers taken since the committed head was set
  // ---------------------------------------------------------------------------
  logic [31:0] taken_r;
  logic [31:0] used_r;
  logic [31:0] used_nxt;
  fpos_t       limit0_r;
  fpos_t       limit0_nxt;
  logic [31:0] usable_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_enable || i_clear) begin
      taken_r <= '0;
    end else if (i_head_reset || i_head_load) begin
      taken_r <= '0;
    end else if (i_head_commit) begin
      taken_r <= 32'(i_take);
    end else if (i_take) begin
      taken_r <= taken_r + 1'b1;
    end
  end

  // The allocator met the limit before the abort, so the pointers taken up to
  // the head reset are the usable places before that limit
  always_comb begin
    used_nxt   = used_r;
    limit0_nxt = limit0_r;
    if (i_head_reset) begin
      used_nxt   = taken_r + 32'(i_take);
      limit0_nxt = i_limit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_enable || i_clear) begin
      used_r   <= '0;
      limit0_r <= '0;
      usable_r <= '0;
    end else begin
      used_r   <= used_nxt;
      limit0_r <= limit0_nxt;
      usable_r <= used_nxt + places(limit0_nxt, i_tail, ring_places);
    end
  end

  // ---------------------------------------------------------------------------
  // Next step
  // ---------------------------------------------------------------------------
  logic apply;
  logic publish;

  assign apply   = i_loop && (i_chain_len != '0) && (usable_r < prot_lines_r);
  assign publish = i_loop && (i_tail != i_limit);

  assign o_more = apply || publish;
  assign o_use  = sb_use_e'(apply ? SB_MARK : SB_RELEASE);

  // Fields that this unit does not need
  logic unused_cfg;

  assign unused_cfg = ^{i_cfg};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FJ_ASSERT
  a_limit_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_enable)
      i_loop |-> ((places(limit0_r, i_tail, ring_places) < ring_places) &&
                  (places(i_limit, i_tail, ring_places) < ring_places)))
  else $error("fj_commit: recovery limit beyond the tail");
`endif

endmodule
