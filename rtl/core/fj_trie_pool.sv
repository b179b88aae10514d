// =============================================================================
// fj_trie_pool.sv : node cache frames of one pool
// =============================================================================

module fj_trie_pool
  import fj_cpr_pkg::*;
#(
    parameter  int unsigned FRAMES      = 32,
    parameter  int unsigned SECTORS     = 32,
    parameter  bit          KEY_IS_NODE = 1'b0,
    localparam int unsigned FRAME_W     = $clog2(FRAMES),
    localparam int unsigned SECTOR_W    = $clog2(SECTORS),
    localparam int unsigned ADDR_W      = FRAME_W + SECTOR_W
) (
    input logic i_clk,
    input logic i_rst_n,

    input  slot_t                i_lk_slot,
    input  node_t                i_lk_key,
    input  logic  [SECTOR_W-1:0] i_lk_sector,
    output logic                 o_lk_hit,
    output logic  [ FRAME_W-1:0] o_lk_frame,
    output logic                 o_lk_sec_valid,
    output logic                 o_lk_sec_zero,
    output node_t                o_lk_node,

    input  logic [ FRAMES-1:0] i_pin,
    output logic               o_vic_ok,
    output logic [FRAME_W-1:0] o_vic_frame,
    output logic [FRAME_W-1:0] o_vic_ptr,

    input logic                i_ins,
    input logic  [FRAME_W-1:0] i_ins_frame,
    input slot_t               i_ins_slot,
    input node_t               i_ins_key,
    input node_t               i_ins_node,
    input logic                i_ins_new,

    input  logic                 i_rd_en,
    input  logic  [ FRAME_W-1:0] i_rd_frame,
    input  logic  [SECTOR_W-1:0] i_rd_sector,
    output beat_t                o_rdata,
    output logic                 o_rd_single,
    output logic                 o_rd_double,

    input logic                 i_wr_en,
    input logic  [ FRAME_W-1:0] i_wr_frame,
    input logic  [SECTOR_W-1:0] i_wr_sector,
    input beat_t                i_wr_data,
    input logic                 i_wr_dirty,

    input  logic [ FRAME_W-1:0] i_land_frame,
    input  logic [SECTOR_W-1:0] i_land_sector,
    output logic                o_land_res,

    input  logic  [ FRAME_W-1:0] i_cl_frame,
    output logic  [ SECTORS-1:0] o_cl_dirty,
    output slot_t                o_cl_slot,
    output node_t                o_cl_node,
    input  logic                 i_cl_clear,
    input  logic  [SECTOR_W-1:0] i_cl_sector,

    output logic [FRAMES-1:0] o_frame_dirty,
    output logic [       1:0] o_frame_slot [FRAMES],

    input logic i_inv_all,
    input logic [BUILD_SLOTS-1:0] i_inv_mask,

    output logic o_init_done,
    input  logic i_scrub_tick,
    output logic o_scrub_corr,
    output logic o_scrub_uncorr
);

  // ---------------------------------------------------------------------------
  // Frame tags and sector bits
  // ---------------------------------------------------------------------------
  logic  [ FRAMES-1:0]              tag_valid_r;
  slot_t [ FRAMES-1:0]              tag_slot_r;
  node_t [ FRAMES-1:0]              tag_key_r;
  node_t [ FRAMES-1:0]              tag_node_r;
  logic  [ FRAMES-1:0][SECTORS-1:0] sec_valid_r;
  logic  [ FRAMES-1:0][SECTORS-1:0] sec_zero_r;
  logic  [ FRAMES-1:0][SECTORS-1:0] sec_dirty_r;
  logic  [FRAME_W-1:0]              vic_ptr_r;

  logic  [ FRAMES-1:0]              dirty_any;
  logic  [ FRAMES-1:0]              hit_vec;

  always_comb begin
    for (int unsigned f = 0; f < FRAMES; f++) begin
      dirty_any[f] = |sec_dirty_r[f];
      hit_vec[f]   = tag_valid_r[f] && (tag_slot_r[f] == i_lk_slot) && (tag_key_r[f] == i_lk_key);
    end
  end

  assign o_frame_dirty = dirty_any;
  always_comb begin
    for (int unsigned f = 0; f < FRAMES; f++) o_frame_slot[f] = tag_slot_r[f];
  end

  // ---------------------------------------------------------------------------
  // Lookup
  // ---------------------------------------------------------------------------
  always_comb begin
    o_lk_frame = '0;
    for (int unsigned f = 0; f < FRAMES; f++) begin
      if (hit_vec[f]) o_lk_frame = o_lk_frame | FRAME_W'(f);
    end
  end

  // Sector bits and node are taken through the one-hot hit vector, so the
  // sector select runs beside the tag compare instead of after the encoder.
  // Frame 0 answers a miss, as the encoded frame does.
  logic  [FRAMES-1:0] lk_pick;
  logic  [FRAMES-1:0] lk_valid_col;
  logic  [FRAMES-1:0] lk_zero_col;
  node_t              lk_node_or;

  assign lk_pick = hit_vec | FRAMES'(!o_lk_hit);

  for (genvar f = 0; f < FRAMES; f++) begin : g_lk_col
    assign lk_valid_col[f] = sec_valid_r[f][i_lk_sector];
    assign lk_zero_col[f]  = sec_zero_r[f][i_lk_sector];
  end

  always_comb begin
    lk_node_or = '0;
    for (int unsigned f = 0; f < FRAMES; f++) begin
      if (lk_pick[f]) lk_node_or = lk_node_or | tag_node_r[f];
    end
  end

  assign o_lk_hit       = |hit_vec;
  assign o_lk_sec_valid = |(lk_pick & lk_valid_col);
  assign o_lk_sec_zero  = |(lk_pick & lk_zero_col);
  assign o_lk_node      = KEY_IS_NODE ? i_lk_key : lk_node_or;

  // ---------------------------------------------------------------------------
  // Victim choice
  // ---------------------------------------------------------------------------
  // Round robin from the pointer over frames that are neither pinned nor dirty
  logic [FRAMES-1:0] free_vec;
  logic [FRAMES-1:0] above_ptr;
  logic [FRAMES-1:0] pick_pool;
  logic [FRAMES-1:0] pick_onehot;

  assign free_vec    = ~i_pin & ~dirty_any;
  assign above_ptr   = ~((FRAMES'(1) << vic_ptr_r) - 1'b1);
  assign pick_pool   = ((free_vec & above_ptr) != '0) ? (free_vec & above_ptr) : free_vec;
  assign pick_onehot = pick_pool & (~pick_pool + 1'b1);

  always_comb begin
    o_vic_frame = '0;
    for (int unsigned f = 0; f < FRAMES; f++) begin
      if (pick_onehot[f]) o_vic_frame = o_vic_frame | FRAME_W'(f);
    end
  end

  assign o_vic_ok  = |free_vec;
  assign o_vic_ptr = vic_ptr_r;

  // ---------------------------------------------------------------------------
  // Landing fill
  // ---------------------------------------------------------------------------
  logic [FRAMES-1:0] land_valid_col;

  for (genvar f = 0; f < FRAMES; f++) begin : g_land_col
    assign land_valid_col[f] = sec_valid_r[f][i_land_sector];
  end

  assign o_land_res = land_valid_col[i_land_frame];

  // ---------------------------------------------------------------------------
  // Cleaner view
  // ---------------------------------------------------------------------------
  assign o_cl_dirty = sec_dirty_r[i_cl_frame];
  assign o_cl_slot  = tag_slot_r[i_cl_frame];
  assign o_cl_node  = KEY_IS_NODE ? tag_key_r[i_cl_frame] : tag_node_r[i_cl_frame];

  // ---------------------------------------------------------------------------
  // Frame and sector decode
  // ---------------------------------------------------------------------------
  logic [ FRAMES-1:0] ins_frame_en;
  logic [ FRAMES-1:0] wr_frame_en;
  logic [ FRAMES-1:0] cl_frame_en;
  logic [ FRAMES-1:0] inv_frame_en;
  logic [SECTORS-1:0] wr_sector_bit;
  logic [SECTORS-1:0] cl_sector_bit;

  assign wr_sector_bit = SECTORS'(1) << i_wr_sector;
  assign cl_sector_bit = SECTORS'(1) << i_cl_sector;

  always_comb begin
    for (int unsigned f = 0; f < FRAMES; f++) begin
      ins_frame_en[f] = i_ins && (i_ins_frame == FRAME_W'(f));
      wr_frame_en[f]  = i_wr_en && (i_wr_frame == FRAME_W'(f));
      cl_frame_en[f]  = i_cl_clear && (i_cl_frame == FRAME_W'(f));
      inv_frame_en[f] = i_inv_all || i_inv_mask[tag_slot_r[f]];
    end
  end

  // ---------------------------------------------------------------------------
  // Sector bits next state
  // ---------------------------------------------------------------------------
  // Install and invalidation are folded into per-frame set and clear terms,
  // so the request bits fan out once per frame instead of once per sector.
  // Invalidation overrides install, which overrides a write or a clean.
  logic [FRAMES-1:0] ins_set;
  logic [FRAMES-1:0] ins_clr;
  logic [FRAMES-1:0] dirty_drop;
  logic [FRAMES-1:0] wr_dirty_frame;

  assign ins_set        = ins_frame_en & {FRAMES{i_ins_new}};
  assign ins_clr        = ins_frame_en & {FRAMES{!i_ins_new}};
  assign dirty_drop     = ins_frame_en | inv_frame_en;
  assign wr_dirty_frame = wr_frame_en & {FRAMES{i_wr_dirty}};

  logic [FRAMES-1:0][SECTORS-1:0] sec_valid_nxt;
  logic [FRAMES-1:0][SECTORS-1:0] sec_zero_nxt;
  logic [FRAMES-1:0][SECTORS-1:0] sec_dirty_nxt;
  logic [FRAMES-1:0][SECTORS-1:0] sec_wr_mask;
  logic [FRAMES-1:0][SECTORS-1:0] sec_cl_mask;

  always_comb begin
    for (int unsigned f = 0; f < FRAMES; f++) begin
      sec_wr_mask[f] = {SECTORS{wr_frame_en[f]}} & wr_sector_bit;
      sec_cl_mask[f] = {SECTORS{cl_frame_en[f]}} & cl_sector_bit;

      sec_valid_nxt[f] = {SECTORS{ins_set[f]}} |
          ({SECTORS{!ins_clr[f]}} & (sec_valid_r[f] | sec_wr_mask[f]));
      sec_zero_nxt[f] = {SECTORS{ins_set[f]}} |
          ({SECTORS{!ins_clr[f]}} & sec_zero_r[f] & ~sec_wr_mask[f]);
      sec_dirty_nxt[f] = {SECTORS{!dirty_drop[f]}} &
          ((sec_dirty_r[f] & ~sec_cl_mask[f]) | ({SECTORS{wr_dirty_frame[f]}} & wr_sector_bit));
    end
  end

  // ---------------------------------------------------------------------------
  // Tag and sector state update
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_valid_r <= '0;
      sec_valid_r <= '0;
      sec_zero_r  <= '0;
      sec_dirty_r <= '0;
      vic_ptr_r   <= '0;
    end else begin
      // Invalidated frames are dropped without write-back
      tag_valid_r <= (tag_valid_r | ins_frame_en) & ~inv_frame_en;
      sec_valid_r <= sec_valid_nxt;
      sec_zero_r  <= sec_zero_nxt;
      sec_dirty_r <= sec_dirty_nxt;
      if (i_ins) vic_ptr_r <= i_ins_frame + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_slot_r <= '0;
    end else begin
      for (int unsigned f = 0; f < FRAMES; f++) begin
        if (ins_frame_en[f]) tag_slot_r[f] <= i_ins_slot;
      end
    end
  end

  // Keys and nodes are only looked at behind tag_valid_r or a dirty sector,
  // so they are left without reset.
  always_ff @(posedge i_clk) begin
    for (int unsigned f = 0; f < FRAMES; f++) begin
      if (ins_frame_en[f]) begin
        tag_key_r[f]  <= i_ins_key;
        tag_node_r[f] <= i_ins_node;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sector data
  // ---------------------------------------------------------------------------
  // Raw read data is not used here
  /* verilator lint_off PINCONNECTEMPTY */
  fj_ram_1r1w #(
      .DATA_W(DATA_W),
      .DEPTH (FRAMES * SECTORS)
  ) u_ram (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_wr_en       (i_wr_en),
      .i_wr_addr     (ADDR_W'({i_wr_frame, i_wr_sector})),
      .i_wdata       (i_wr_data),
      .i_rd_en       (i_rd_en),
      .i_rd_addr     (ADDR_W'({i_rd_frame, i_rd_sector})),
      .o_rdata       (o_rdata),
      .o_rdata_raw   (),
      .o_rd_single   (o_rd_single),
      .o_rd_double   (o_rd_double),
      .o_init_done   (o_init_done),
      .i_scrub_tick  (i_scrub_tick),
      .o_scrub_corr  (o_scrub_corr),
      .o_scrub_uncorr(o_scrub_uncorr)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FJ_ASSERT
  a_tag_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(hit_vec))
  else $error("fj_trie_pool: two frames hold one node");

  a_install_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_ins && (i_pin[i_ins_frame] || dirty_any[i_ins_frame])))
  else $error("fj_trie_pool: install over a pinned or dirty frame");

  a_install_miss :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_ins && (i_ins_slot == i_lk_slot) && (i_ins_key == i_lk_key) && o_lk_hit))
  else $error("fj_trie_pool: install of a node already present");

  a_write_valid_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_wr_en && i_wr_dirty && !tag_valid_r[i_wr_frame]))
  else $error("fj_trie_pool: dirty write to an empty frame");

  // A fill is merged: it never lands on a resident sector, dirty or not
  a_fill_merge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_wr_en && !i_wr_dirty && tag_valid_r[i_wr_frame] && sec_valid_r[i_wr_frame][i_wr_sector]))
  else $error("fj_trie_pool: fill landed on a resident sector");

  a_fill_dirty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_wr_en && !i_wr_dirty && sec_dirty_r[i_wr_frame][i_wr_sector]))
  else $error("fj_trie_pool: fill overwrote a dirty sector");
`endif

endmodule
