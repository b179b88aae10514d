// =============================================================================
// fj_trie_fill.sv : node cache fill table and fill data check
// =============================================================================

module fj_trie_fill
  import fj_cpr_pkg::*;
  import fj_trie_pkg::*;
#(
    localparam int unsigned LF_W = $clog2(LEAF_FRAMES),
    localparam int unsigned IF_W = $clog2(INT_FRAMES)
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic              i_match_int,
    input  logic [       5:0] i_match_frame,
    input  logic [       5:0] i_match_sector,
    output logic              o_free,
    output logic [FILL_W-1:0] o_free_idx,
    output logic              o_match,
    output logic [FILL_W-1:0] o_match_idx,

    input  logic        i_alloc,
    input  logic        i_alloc_int,
    input  logic  [5:0] i_alloc_frame,
    input  logic  [5:0] i_alloc_sector,
    input  logic  [5:0] i_alloc_last,
    input  node_t       i_alloc_node,
    input  pa_t         i_alloc_addr,
    output logic        o_alloc_ready,

    output logic   o_ar_valid,
    input  logic   i_ar_ready,
    output mem_a_t o_ar,
    input  logic   i_r_valid,
    input  mem_r_t i_r,

    input  logic               i_wr_busy,
    input  logic               i_drop,
    output logic               o_land,
    output logic  [FILL_W-1:0] o_land_idx,
    output logic               o_land_last,
    output logic               o_land_int,
    output logic               o_land_ok,
    output logic  [       5:0] o_land_frame,
    output logic  [       5:0] o_land_sector,
    output beat_t              o_land_data,
    output logic               o_land_full,

    output logic [LEAF_FRAMES-1:0] o_pin_leaf,
    output logic [ INT_FRAMES-1:0] o_pin_int,
    output logic                   o_busy,
    output logic                   o_err,
    output pa_t                    o_err_addr
);

  // ---------------------------------------------------------------------------
  // Fill table
  // ---------------------------------------------------------------------------
  // An entry covers the sectors from its first to its last. A single-sector
  // fill has both equal, and a leaf burst runs to the end of the leaf.
  logic  [FILL_SLOTS-1:0] fill_valid_r;
  logic  [FILL_SLOTS-1:0] fill_int_r;
  logic  [           5:0] fill_frame_r [FILL_SLOTS];
  logic  [           5:0] fill_first_r [FILL_SLOTS];
  logic  [           5:0] fill_last_r  [FILL_SLOTS];
  logic  [           5:0] fill_rx_r    [FILL_SLOTS];
  logic  [           5:0] fill_land_r  [FILL_SLOTS];
  node_t                  fill_node_r  [FILL_SLOTS];
  pa_t                    fill_addr_r  [FILL_SLOTS];

  logic  [FILL_SLOTS-1:0] free_vec;
  logic  [    FILL_W-1:0] free_idx;
  logic  [FILL_SLOTS-1:0] match_vec;

  assign free_vec = ~fill_valid_r;

  // A sector is waited for from its request until it has landed
  always_comb begin
    free_idx    = '0;
    o_match_idx = '0;
    for (int f = FILL_SLOTS - 1; f >= 0; f--) begin
      match_vec[f] = fill_valid_r[f] && (fill_int_r[f] == i_match_int) &&
          (fill_frame_r[f] == i_match_frame) && (i_match_sector >= fill_land_r[f]) &&
          (i_match_sector <= fill_last_r[f]);
      if (free_vec[f]) free_idx = FILL_W'(f);
      if (match_vec[f]) o_match_idx = FILL_W'(f);
    end
  end

  assign o_free     = |free_vec;
  assign o_free_idx = free_idx;
  assign o_match    = |match_vec;

  // Frames with a fill open
  always_comb begin
    o_pin_leaf = '0;
    o_pin_int  = '0;
    for (int unsigned f = 0; f < FILL_SLOTS; f++) begin
      if (fill_valid_r[f] && fill_int_r[f]) o_pin_int[fill_frame_r[f][IF_W-1:0]] = 1'b1;
      if (fill_valid_r[f] && !fill_int_r[f]) o_pin_leaf[fill_frame_r[f][LF_W-1:0]] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Fill requests
  // ---------------------------------------------------------------------------
  mem_a_t fill_ar;

  assign fill_ar.addr = i_alloc_addr;
  assign fill_ar.len  = 8'(i_alloc_last - i_alloc_sector);
  assign fill_ar.id   = {IID_FILL, (IID_W - 2)'(free_idx)};

  /* verilator lint_off PINCONNECTEMPTY */
  fj_fifo #(
      .WIDTH($bits(mem_a_t)),
      .DEPTH(FILL_SLOTS)
  ) u_ar_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_alloc),
      .o_ready(o_alloc_ready),
      .i_data (fill_ar),
      .o_valid(o_ar_valid),
      .i_ready(i_ar_ready),
      .o_data (o_ar),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // Fill data check
  // ---------------------------------------------------------------------------
  // R is registered before the CRC to keep the check off the bus path. Beats
  // of one burst arrive in order, so the sector of a beat is counted.
  logic                  r_valid_r;
  // The last flag is implied by the sector count
  /* verilator lint_off UNUSEDSIGNAL */
  mem_r_t                r_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [FILL_W-1:0] r_tag;
  sec_pos_t              r_pos;
  logic                  r_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_valid_r <= 1'b0;
      r_r       <= '0;
    end else begin
      r_valid_r <= i_r_valid;
      if (i_r_valid) r_r <= i_r;
    end
  end

  assign r_tag = r_r.id[FILL_W-1:0];
  assign r_pos.pool = fill_int_r[r_tag] ? POOL_INT : POOL_LEAF;
  assign r_pos.node = fill_node_r[r_tag];
  assign r_pos.sector = fill_rx_r[r_tag];
  assign r_ok = (r_r.resp == AXI_OKAY) && (r_r.data[127:96] == sector_crc(r_r.data[95:0], r_pos));

  // ---------------------------------------------------------------------------
  // Landing queue
  // ---------------------------------------------------------------------------
  // Checked beats wait here for a cycle in which the walker does not write.
  // R has no back-pressure, so the walker stops sending lookups while the
  // queue is above LAND_STOP, and the steps already in flight fit in the rest.
  typedef struct packed {
    logic [FILL_W-1:0] tag;
    logic [5:0]        sector;
    logic              ok;
    beat_t             data;
  } land_t;

  land_t                  land_in;
  land_t                  land_head;
  logic                   land_valid;
  logic                   land_en;
  // Checked by an assertion only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                   land_room;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [LAND_CNT_W-1:0] land_count;

  assign land_in.tag    = r_tag;
  assign land_in.sector = fill_rx_r[r_tag];
  assign land_in.ok     = r_ok;
  assign land_in.data   = r_r.data;

  fj_fifo #(
      .WIDTH($bits(land_t)),
      .DEPTH(LAND_DEPTH)
  ) u_land_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(r_valid_r),
      .o_ready(land_room),
      .i_data (land_in),
      .o_valid(land_valid),
      .i_ready(land_en),
      .o_data (land_head),
      .o_count(land_count)
  );

  // The walker has the write ports first
  assign land_en = land_valid && !i_wr_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_land_full <= 1'b0;
    else o_land_full <= (land_count >= LAND_CNT_W'(LAND_STOP));
  end

  // ---------------------------------------------------------------------------
  // Table update
  // ---------------------------------------------------------------------------
  logic land_last;

  assign land_last = (land_head.sector == fill_last_r[land_head.tag]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_valid_r <= '0;
      fill_int_r   <= '0;
      for (int unsigned f = 0; f < FILL_SLOTS; f++) begin
        fill_frame_r[f] <= '0;
        fill_first_r[f] <= '0;
        fill_last_r[f]  <= '0;
        fill_rx_r[f]    <= '0;
        fill_land_r[f]  <= '0;
        fill_node_r[f]  <= '0;
        fill_addr_r[f]  <= '0;
      end
    end else begin
      if (land_en) begin
        fill_land_r[land_head.tag] <= land_head.sector + 1'b1;
        if (land_last) fill_valid_r[land_head.tag] <= 1'b0;
      end
      if (i_alloc) begin
        fill_valid_r[free_idx] <= 1'b1;
        fill_int_r[free_idx]   <= i_alloc_int;
        fill_frame_r[free_idx] <= i_alloc_frame;
        fill_first_r[free_idx] <= i_alloc_sector;
        fill_last_r[free_idx]  <= i_alloc_last;
        fill_rx_r[free_idx]    <= i_alloc_sector;
        fill_land_r[free_idx]  <= i_alloc_sector;
        fill_node_r[free_idx]  <= i_alloc_node;
        fill_addr_r[free_idx]  <= i_alloc_addr;
      end
      if (r_valid_r) fill_rx_r[r_tag] <= fill_rx_r[r_tag] + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Fills left by a start or a recovery
  // ---------------------------------------------------------------------------
  // A fill of the trie that was dropped still lands, but its errors no longer
  // concern the trie in use
  logic [FILL_SLOTS-1:0] stale_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stale_r <= '0;
    end else begin
      if (i_drop) stale_r <= fill_valid_r;
      if (i_alloc) stale_r[free_idx] <= i_drop;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign o_land        = land_en;
  assign o_land_idx    = land_head.tag;
  assign o_land_last   = land_last;
  assign o_land_int    = fill_int_r[land_head.tag];
  assign o_land_ok     = land_head.ok;
  assign o_land_frame  = fill_frame_r[land_head.tag];
  assign o_land_sector = land_head.sector;
  assign o_land_data   = land_head.data;
  assign o_busy        = |fill_valid_r;
  assign o_err         = r_valid_r && !r_ok && !stale_r[r_tag] && !i_drop;
  assign o_err_addr    = fill_addr_r[r_tag] + PA_W'({fill_rx_r[r_tag] - fill_first_r[r_tag], 4'h0});

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FJ_ASSERT
  logic   ar_hold_r;
  mem_a_t ar_prev_r;

  always_ff @(posedge i_clk) begin
    ar_hold_r <= i_rst_n && o_ar_valid && !i_ar_ready;
    ar_prev_r <= o_ar;
  end

  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !ar_hold_r || (o_ar_valid && o_ar == ar_prev_r))
  else $error("fj_trie_fill: AR changed while stalled");

  a_r_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(r_valid_r && (!fill_valid_r[r_tag] || fill_rx_r[r_tag] > fill_last_r[r_tag])))
  else $error("fj_trie_fill: read data for no fill");

  a_r_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(r_valid_r && (r_r.last != (fill_rx_r[r_tag] == fill_last_r[r_tag]))))
  else $error("fj_trie_fill: burst length differs from its fill");

  a_land_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(r_valid_r && !land_room))
  else $error("fj_trie_fill: landing queue overflow");

  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_alloc && !o_free))
  else $error("fj_trie_fill: fill opened with no free slot");

  a_alloc_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_alloc && i_alloc_last < i_alloc_sector))
  else $error("fj_trie_fill: fill range reversed");
`endif

endmodule
