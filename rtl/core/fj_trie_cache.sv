// =============================================================================
// fj_trie_cache.sv : sectored node cache and sector fills
// =============================================================================

module fj_trie_cache
  import fj_cpr_pkg::*;
  import fj_trie_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input pa_t i_leaf_base[BUILD_SLOTS],
    input pa_t i_int_base [BUILD_SLOTS],

    input logic        i_req_valid,
    input logic        i_req_int,
    input slot_t       i_req_slot,
    input node_t       i_req_key,
    input node_t       i_req_node,
    input logic  [5:0] i_req_sector,
    input logic        i_req_install,
    input logic        i_req_new,
    input logic        i_req_l2,
    input node_t       i_req_l2_node,
    input logic  [5:0] i_req_l2_sector,
    input logic        i_req_burst,

    input logic [LEAF_FRAMES-1:0] i_pin_leaf,
    input logic [ INT_FRAMES-1:0] i_pin_int,

    output cache_rsp_e              o_rsp_status,
    output logic       [       5:0] o_rsp_frame,
    output node_t                   o_rsp_node,
    output logic       [FILL_W-1:0] o_rsp_tag,
    output logic       [      95:0] o_rsp_data,
    output logic                    o_rsp_double,
    output logic                    o_rsp_l2,
    output logic                    o_leaf_room,
    output logic                    o_int_room,
    input  logic                    i_wp_walks,

    input logic         i_wr_valid,
    input logic         i_wr_int,
    input logic  [ 5:0] i_wr_frame,
    input logic  [ 5:0] i_wr_sector,
    input node_t        i_wr_node,
    input logic  [95:0] i_wr_payload,

    output logic              o_wake_valid,
    output logic [FILL_W-1:0] o_wake_tag,
    output logic [       5:0] o_wake_sector,
    output logic              o_wake_last,
    output logic              o_land_full,

    input  logic [BUILD_SLOTS-1:0] i_flush_mask,
    output logic                   o_flush_busy,
    input  logic                   i_inv_all,
    input  logic [BUILD_SLOTS-1:0] i_inv_mask,

    input  logic i_lost,
    output logic o_lost,
    output pa_t  o_lost_addr,
    output logic o_fill_busy,
    output logic o_wb_idle,

    output logic   o_ar_valid,
    input  logic   i_ar_ready,
    output mem_a_t o_ar,
    input  logic   i_r_valid,
    input  mem_r_t i_r,
    output logic   o_aw_valid,
    input  logic   i_aw_ready,
    output mem_a_t o_aw,
    output logic   o_aw_bg,
    output logic   o_w_valid,
    input  logic   i_w_ready,
    output mem_w_t o_w,
    input  logic   i_b_valid,
    input  mem_b_t i_b,

    output logic o_init_done,
    input  logic i_scrub_tick,
    output logic o_ecc_corr,
    output logic o_ecc_uncorr
);

  localparam int unsigned LF_W = $clog2(LEAF_FRAMES);
  localparam int unsigned IF_W = $clog2(INT_FRAMES);
  localparam int unsigned LS_W = $clog2(LEAF_SECTORS);
  localparam int unsigned IS_W = $clog2(INT_SECTORS);

  // Byte offset of a node inside its pool
  function automatic pa_t node_offset(logic is_int, node_t node);
    return is_int ? PA_W'({node, 10'h0}) : PA_W'({node, 9'h0});
  endfunction

  // ---------------------------------------------------------------------------
  // Request side
  // ---------------------------------------------------------------------------
  logic                          use_l2;
  logic                          req_int;
  logic       [             5:0] req_sector;
  logic                          req_install;
  logic       [             5:0] req_last;
  node_t                         int_key;
  node_t                         int_node;
  logic       [             5:0] int_sector;
  logic                          lk_hit;
  logic       [             5:0] lk_frame;
  logic                          lk_sec_valid;
  logic                          lk_sec_zero;
  node_t                         lk_node;
  logic                          vic_ok;
  logic       [             5:0] vic_frame;
  logic                          can_fill;
  pa_t                           req_addr;
  node_t                         req_node;
  cache_rsp_e                    status;
  logic       [             5:0] status_frame;
  logic       [      FILL_W-1:0] status_tag;
  logic                          status_zero;
  logic                          req_rd;
  logic                          cl_busy;
  logic                          cl_rd;
  logic                          wb_conflict;
  logic                          req_short;
  logic                          req_blocked;
  logic                          wb_b_err;
  logic         [  WB_SLOTS-1:0] wb_open;
  pa_t                           wb_b_err_addr;
  logic                          wb_rd_err;
  pa_t                           wb_rd_err_addr;

  // ---------------------------------------------------------------------------
  // Pool wiring
  // ---------------------------------------------------------------------------
  logic                          leaf_hit;
  logic                          int_hit;
  logic       [        LF_W-1:0] leaf_lk_frame;
  logic       [        IF_W-1:0] int_lk_frame;
  logic                          leaf_sec_valid;
  logic                          int_sec_valid;
  logic                          leaf_sec_zero;
  logic                          int_sec_zero;
  node_t                         leaf_lk_node;
  node_t                         int_lk_node;
  logic                          leaf_vic_ok;
  logic                          int_vic_ok;
  logic       [        LF_W-1:0] leaf_vic_frame;
  logic       [        IF_W-1:0] int_vic_frame;
  logic       [        LF_W-1:0] leaf_vic_ptr;
  logic       [        IF_W-1:0] int_vic_ptr;
  logic                          leaf_ins;
  logic                          int_ins;
  logic                          leaf_rd;
  logic                          leaf_rd_any;
  logic                          int_rd_any;
  logic                          int_rd;
  logic       [        LF_W-1:0] leaf_rd_frame;
  logic       [        LS_W-1:0] leaf_rd_sector;
  logic       [             5:0] int_rd_frame;
  logic       [             5:0] int_rd_sector;
  beat_t                         leaf_rdata;
  beat_t                         int_rdata;
  logic                          leaf_single;
  logic                          int_single;
  logic                          leaf_double;
  logic                          int_double;
  logic                          leaf_wr;
  logic                          int_wr;
  logic       [             5:0] wr_frame;
  logic       [             5:0] wr_sector;
  beat_t                         wr_data;
  logic                          wr_dirty;
  logic       [LEAF_SECTORS-1:0] leaf_cl_dirty;
  logic       [ INT_SECTORS-1:0] int_cl_dirty;
  slot_t                         leaf_cl_slot;
  slot_t                         int_cl_slot;
  node_t                         leaf_cl_node;
  node_t                         int_cl_node;
  logic                          leaf_cl_clear;
  logic                          int_cl_clear;
  logic       [ LEAF_FRAMES-1:0] leaf_frame_dirty;
  logic       [  INT_FRAMES-1:0] int_frame_dirty;
  logic       [             1:0] leaf_frame_slot   [LEAF_FRAMES];
  logic       [             1:0] int_frame_slot    [ INT_FRAMES];
  logic                          leaf_land_res;
  logic       [             5:0] land_frame;
  logic       [             5:0] land_sector;
  logic                          int_land_res;
  logic                          leaf_init_done;
  logic                          int_init_done;
  logic                          leaf_scrub_corr;
  logic                          int_scrub_corr;
  logic                          leaf_scrub_uncorr;
  logic                          int_scrub_uncorr;
  logic       [ LEAF_FRAMES-1:0] leaf_pin;
  logic       [  INT_FRAMES-1:0] int_pin;

  logic                          cl_int;
  logic       [             5:0] cl_frame;
  logic       [             5:0] cl_sector;

  fj_trie_pool #(
      .FRAMES     (LEAF_FRAMES),
      .SECTORS    (LEAF_SECTORS),
      .KEY_IS_NODE(1'b0)
  ) u_leaf (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_lk_slot     (i_req_slot),
      .i_lk_key      (i_req_key),
      .i_lk_sector   (i_req_sector[LS_W-1:0]),
      .o_lk_hit      (leaf_hit),
      .o_lk_frame    (leaf_lk_frame),
      .o_lk_sec_valid(leaf_sec_valid),
      .o_lk_sec_zero (leaf_sec_zero),
      .o_lk_node     (leaf_lk_node),
      .i_pin         (leaf_pin),
      .o_vic_ok      (leaf_vic_ok),
      .o_vic_frame   (leaf_vic_frame),
      .o_vic_ptr     (leaf_vic_ptr),
      .i_ins         (leaf_ins),
      .i_ins_frame   (leaf_vic_frame),
      .i_ins_slot    (i_req_slot),
      .i_ins_key     (i_req_key),
      .i_ins_node    (i_req_node),
      .i_ins_new     (i_req_new),
      .i_rd_en       (leaf_rd_any),
      .i_rd_frame    (leaf_rd_frame),
      .i_rd_sector   (leaf_rd_sector),
      .o_rdata       (leaf_rdata),
      .o_rd_single   (leaf_single),
      .o_rd_double   (leaf_double),
      .i_wr_en       (leaf_wr),
      .i_wr_frame    (wr_frame[LF_W-1:0]),
      .i_wr_sector   (wr_sector[LS_W-1:0]),
      .i_wr_data     (wr_data),
      .i_wr_dirty    (wr_dirty),
      .i_land_frame  (land_frame[LF_W-1:0]),
      .i_land_sector (land_sector[LS_W-1:0]),
      .o_land_res    (leaf_land_res),
      .i_cl_frame    (cl_frame[LF_W-1:0]),
      .o_cl_dirty    (leaf_cl_dirty),
      .o_cl_slot     (leaf_cl_slot),
      .o_cl_node     (leaf_cl_node),
      .i_cl_clear    (leaf_cl_clear),
      .i_cl_sector   (cl_sector[LS_W-1:0]),
      .o_frame_dirty (leaf_frame_dirty),
      .o_frame_slot  (leaf_frame_slot),
      .i_inv_all     (i_inv_all),
      .i_inv_mask    (i_inv_mask),
      .o_init_done   (leaf_init_done),
      .i_scrub_tick  (i_scrub_tick),
      .o_scrub_corr  (leaf_scrub_corr),
      .o_scrub_uncorr(leaf_scrub_uncorr)
  );

  fj_trie_pool #(
      .FRAMES     (INT_FRAMES),
      .SECTORS    (INT_SECTORS),
      .KEY_IS_NODE(1'b1)
  ) u_int (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_lk_slot     (i_req_slot),
      .i_lk_key      (int_key),
      .i_lk_sector   (int_sector[IS_W-1:0]),
      .o_lk_hit      (int_hit),
      .o_lk_frame    (int_lk_frame),
      .o_lk_sec_valid(int_sec_valid),
      .o_lk_sec_zero (int_sec_zero),
      .o_lk_node     (int_lk_node),
      .i_pin         (int_pin),
      .o_vic_ok      (int_vic_ok),
      .o_vic_frame   (int_vic_frame),
      .o_vic_ptr     (int_vic_ptr),
      .i_ins         (int_ins),
      .i_ins_frame   (int_vic_frame),
      .i_ins_slot    (i_req_slot),
      .i_ins_key     (int_key),
      .i_ins_node    (int_node),
      .i_ins_new     (i_req_new),
      .i_rd_en       (int_rd_any),
      .i_rd_frame    (int_rd_frame[IF_W-1:0]),
      .i_rd_sector   (int_rd_sector[IS_W-1:0]),
      .o_rdata       (int_rdata),
      .o_rd_single   (int_single),
      .o_rd_double   (int_double),
      .i_wr_en       (int_wr),
      .i_wr_frame    (wr_frame[IF_W-1:0]),
      .i_wr_sector   (wr_sector[IS_W-1:0]),
      .i_wr_data     (wr_data),
      .i_wr_dirty    (wr_dirty),
      .i_land_frame  (land_frame[IF_W-1:0]),
      .i_land_sector (land_sector[IS_W-1:0]),
      .o_land_res    (int_land_res),
      .i_cl_frame    (cl_frame[IF_W-1:0]),
      .o_cl_dirty    (int_cl_dirty),
      .o_cl_slot     (int_cl_slot),
      .o_cl_node     (int_cl_node),
      .i_cl_clear    (int_cl_clear),
      .i_cl_sector   (cl_sector[IS_W-1:0]),
      .o_frame_dirty (int_frame_dirty),
      .o_frame_slot  (int_frame_slot),
      .i_inv_all     (i_inv_all),
      .i_inv_mask    (i_inv_mask),
      .o_init_done   (int_init_done),
      .i_scrub_tick  (i_scrub_tick),
      .o_scrub_corr  (int_scrub_corr),
      .o_scrub_uncorr(int_scrub_uncorr)
  );

  assign o_init_done = leaf_init_done && int_init_done;

  // ---------------------------------------------------------------------------
  // Lane select
  // ---------------------------------------------------------------------------
  // A leaf tag lookup may carry a level-2 node. The interior pool looks that
  // node up beside the tag, and the request goes on as the level-2 lookup when
  // the leaf is not resident.
  assign int_key     = i_req_l2 ? i_req_l2_node : i_req_key;
  assign int_node    = i_req_l2 ? i_req_l2_node : i_req_node;
  assign int_sector  = i_req_l2 ? i_req_l2_sector : i_req_sector;
  assign use_l2      = i_req_l2 && !leaf_hit;
  assign req_int     = i_req_int || use_l2;
  assign req_sector  = use_l2 ? i_req_l2_sector : i_req_sector;
  assign req_install = i_req_install || use_l2;

  // A claim that misses its leaf sector reads the rest of the leaf
  assign req_last    = (i_req_burst && !req_int) ? 6'(LEAF_SECTORS - 1) : req_sector;

  // ---------------------------------------------------------------------------
  // Fill table
  // ---------------------------------------------------------------------------
  logic                    fill_free;
  logic  [     FILL_W-1:0] fill_free_idx;
  logic                    fill_match;
  logic  [     FILL_W-1:0] fill_match_idx;
  logic                    fill_alloc;
  logic                    fill_ready;
  logic                    land_en;
  logic  [     FILL_W-1:0] land_idx;
  logic                    land_last;
  logic                    land_res;
  logic                    land_int;
  logic                    land_ok;
  beat_t                   land_data;
  logic  [LEAF_FRAMES-1:0] fill_pin_leaf;
  logic  [ INT_FRAMES-1:0] fill_pin_int;
  logic                    fill_err;
  pa_t                     fill_err_addr;

  fj_trie_fill u_fill (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_match_int   (req_int),
      .i_match_frame (lk_frame),
      .i_match_sector(req_sector),
      .o_free        (fill_free),
      .o_free_idx    (fill_free_idx),
      .o_match       (fill_match),
      .o_match_idx   (fill_match_idx),
      .i_alloc       (fill_alloc),
      .i_alloc_int   (req_int),
      .i_alloc_frame (status_frame),
      .i_alloc_sector(req_sector),
      .i_alloc_last  (req_last),
      .i_alloc_node  (req_node),
      .i_alloc_addr  (req_addr),
      .o_alloc_ready (fill_ready),
      .o_ar_valid    (o_ar_valid),
      .i_ar_ready    (i_ar_ready),
      .o_ar          (o_ar),
      .i_r_valid     (i_r_valid),
      .i_r           (i_r),
      .i_wr_busy     (i_wr_valid),
      .i_drop        (i_inv_all),
      .o_land        (land_en),
      .o_land_idx    (land_idx),
      .o_land_last   (land_last),
      .o_land_int    (land_int),
      .o_land_ok     (land_ok),
      .o_land_frame  (land_frame),
      .o_land_sector (land_sector),
      .o_land_data   (land_data),
      .o_land_full   (o_land_full),
      .o_pin_leaf    (fill_pin_leaf),
      .o_pin_int     (fill_pin_int),
      .o_busy        (o_fill_busy),
      .o_err         (fill_err),
      .o_err_addr    (fill_err_addr)
  );

  // Every beat wakes the steps waiting for its sector, merged or not
  assign o_wake_valid  = land_en;
  assign o_wake_tag    = land_idx;
  assign o_wake_sector = land_sector;
  assign o_wake_last   = land_last;
  assign land_res      = land_int ? int_land_res : leaf_land_res;

  always_comb begin
    leaf_pin = i_pin_leaf | fill_pin_leaf;
    int_pin  = i_pin_int | fill_pin_int;
    if (cl_busy && cl_int) int_pin[cl_frame[IF_W-1:0]] = 1'b1;
    if (cl_busy && !cl_int) leaf_pin[cl_frame[LF_W-1:0]] = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Request decision
  // ---------------------------------------------------------------------------

  assign lk_hit = req_int ? int_hit : leaf_hit;
  assign lk_frame = req_int ? 6'(int_lk_frame) : 6'(leaf_lk_frame);
  assign lk_sec_valid = req_int ? int_sec_valid : leaf_sec_valid;
  assign lk_sec_zero = req_int ? int_sec_zero : leaf_sec_zero;
  assign lk_node = req_int ? int_lk_node : leaf_lk_node;
  assign vic_ok = req_int ? int_vic_ok : leaf_vic_ok;
  assign vic_frame = req_int ? 6'(int_vic_frame) : 6'(leaf_vic_frame);

  // A leaf found by its page names its own node
  assign req_node = lk_hit ? lk_node : (use_l2 ? i_req_l2_node : i_req_node);
  assign req_addr = (req_int ? i_int_base[i_req_slot] : i_leaf_base[i_req_slot]) + node_offset(
      req_int, req_node
  ) + PA_W'({req_sector, 4'h0});

  assign can_fill = fill_free && !wb_conflict && fill_ready;

  // A step turned away for want of a frame or fill slot may try again
  assign o_leaf_room = leaf_vic_ok && fill_free && fill_ready;
  assign o_int_room = int_vic_ok && fill_free && fill_ready;

  // Steps turned away that wait on the write-back engine
  assign req_short = i_req_valid && !lk_hit && i_req_install && !vic_ok;
  assign req_blocked = i_req_valid && wb_conflict &&
      (lk_hit ? (!lk_sec_valid && !fill_match) : (i_req_install && vic_ok && !i_req_new));

  always_comb begin
    status       = RSP_BUSY;
    status_frame = lk_frame;
    status_tag   = fill_free_idx;
    status_zero  = lk_sec_zero;
    req_rd       = 1'b0;
    fill_alloc   = 1'b0;
    leaf_ins     = 1'b0;
    int_ins      = 1'b0;
    if (lk_hit && lk_sec_valid) begin
      status = RSP_HIT;
      req_rd = 1'b1;
    end else if (lk_hit) begin
      if (fill_match) begin
        // A sector landing in this cycle would wake nobody, so retry instead
        if (!(land_en && land_idx == fill_match_idx && land_sector == req_sector)) begin
          status     = RSP_WAIT;
          status_tag = fill_match_idx;
        end
      end else if (can_fill) begin
        status     = RSP_WAIT;
        fill_alloc = 1'b1;
      end
    end else if (!req_install) begin
      status = RSP_MISS;
    end else if (vic_ok && (i_req_new || can_fill)) begin
      status       = cache_rsp_e'(i_req_new ? RSP_HIT : RSP_WAIT);
      status_frame = vic_frame;
      status_zero  = 1'b1;
      fill_alloc   = !i_req_new;
      leaf_ins     = !req_int;
      int_ins      = req_int;
    end
    if (!i_req_valid) begin
      req_rd     = 1'b0;
      fill_alloc = 1'b0;
      leaf_ins   = 1'b0;
      int_ins    = 1'b0;
    end
  end

  // Answer register
  logic rsp_zero_r;
  logic rsp_int_r;
  logic rsp_rd_r;
  pa_t  rsp_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rsp_status <= RSP_BUSY;
      o_rsp_frame  <= '0;
      o_rsp_node   <= '0;
      o_rsp_tag    <= '0;
      o_rsp_l2     <= 1'b0;
      rsp_zero_r   <= 1'b0;
      rsp_int_r    <= 1'b0;
      rsp_rd_r     <= 1'b0;
      rsp_addr_r   <= '0;
    end else if (i_req_valid) begin
      o_rsp_status <= status;
      o_rsp_frame  <= status_frame;
      o_rsp_node   <= req_node;
      o_rsp_tag    <= status_tag;
      o_rsp_l2     <= use_l2;
      rsp_zero_r   <= status_zero;
      rsp_int_r    <= req_int;
      rsp_rd_r     <= req_rd;
      rsp_addr_r   <= req_addr;
    end else begin
      rsp_rd_r <= 1'b0;
    end
  end

  assign o_rsp_data   = rsp_zero_r ? '0 : (rsp_int_r ? int_rdata[95:0] : leaf_rdata[95:0]);
  assign o_rsp_double = rsp_rd_r && !rsp_zero_r && (rsp_int_r ? int_double : leaf_double);

  // ---------------------------------------------------------------------------
  // Write ports
  // ---------------------------------------------------------------------------
  sec_pos_t wr_pos;

  assign wr_pos.pool   = i_wr_int ? POOL_INT : POOL_LEAF;
  assign wr_pos.node   = i_wr_node;
  assign wr_pos.sector = i_wr_sector;

  always_comb begin
    if (i_wr_valid) begin
      wr_frame  = i_wr_frame;
      wr_sector = i_wr_sector;
      wr_data   = {sector_crc(i_wr_payload, wr_pos), i_wr_payload};
      wr_dirty  = 1'b1;
      leaf_wr   = !i_wr_int;
      int_wr    = i_wr_int;
    end else begin
      wr_frame  = land_frame;
      wr_sector = land_sector;
      wr_data   = land_data;
      wr_dirty  = 1'b0;
      leaf_wr   = land_en && land_ok && !i_lost && !land_res && !land_int;
      int_wr    = land_en && land_ok && !i_lost && !land_res && land_int;
    end
  end

  // ---------------------------------------------------------------------------
  // Write-back engine
  // ---------------------------------------------------------------------------
  fj_trie_wb u_wb (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_leaf_base       (i_leaf_base),
      .i_int_base        (i_int_base),
      .i_leaf_frame_dirty(leaf_frame_dirty),
      .i_leaf_frame_slot (leaf_frame_slot),
      .i_int_frame_dirty (int_frame_dirty),
      .i_int_frame_slot  (int_frame_slot),
      .i_leaf_vic_ptr    (leaf_vic_ptr),
      .i_int_vic_ptr     (int_vic_ptr),
      .i_flush_mask      (i_flush_mask),
      .i_wp_walks        (i_wp_walks),
      .i_req_short       (req_short),
      .i_req_short_int   (req_int),
      .i_req_blocked     (req_blocked),
      .i_leaf_room       (leaf_vic_ok),
      .i_int_room        (int_vic_ok),
      .o_cl_busy         (cl_busy),
      .o_cl_int          (cl_int),
      .o_cl_frame        (cl_frame),
      .i_leaf_cl_dirty   (leaf_cl_dirty),
      .i_int_cl_dirty    (int_cl_dirty),
      .i_leaf_cl_slot    (leaf_cl_slot),
      .i_int_cl_slot     (int_cl_slot),
      .i_leaf_cl_node    (leaf_cl_node),
      .i_int_cl_node     (int_cl_node),
      .i_leaf_port_busy  (leaf_rd),
      .i_int_port_busy   (int_rd),
      .o_cl_rd           (cl_rd),
      .o_cl_sector       (cl_sector),
      .i_leaf_rdata      (leaf_rdata),
      .i_int_rdata       (int_rdata),
      .i_leaf_double     (leaf_double),
      .i_int_double      (int_double),
      .i_wr_valid        (i_wr_valid),
      .i_wr_int          (i_wr_int),
      .i_wr_frame        (i_wr_frame),
      .i_wr_sector       (i_wr_sector),
      .i_chk_int         (req_int),
      .i_chk_slot        (i_req_slot),
      .i_chk_node        (req_node),
      .i_chk_sector      (req_sector),
      .i_chk_last        (req_last),
      .o_conflict        (wb_conflict),
      .o_aw_valid        (o_aw_valid),
      .i_aw_ready        (i_aw_ready),
      .o_aw              (o_aw),
      .o_aw_bg           (o_aw_bg),
      .o_w_valid         (o_w_valid),
      .i_w_ready         (i_w_ready),
      .o_w               (o_w),
      .i_b_valid         (i_b_valid),
      .i_b               (i_b),
      .o_idle            (o_wb_idle),
      .o_open            (wb_open),
      .o_flush_busy      (o_flush_busy),
      .o_b_err           (wb_b_err),
      .o_b_err_addr      (wb_b_err_addr),
      .o_rd_err          (wb_rd_err),
      .o_rd_err_addr     (wb_rd_err_addr)
  );

  // ---------------------------------------------------------------------------
  // Read ports
  // ---------------------------------------------------------------------------
  assign leaf_rd = req_rd && !req_int;
  assign int_rd = req_rd && req_int;
  assign leaf_rd_frame = leaf_rd ? lk_frame[LF_W-1:0] : cl_frame[LF_W-1:0];
  assign leaf_rd_sector = leaf_rd ? i_req_sector[LS_W-1:0] : cl_sector[LS_W-1:0];
  assign int_rd_frame = int_rd ? lk_frame : cl_frame;
  assign int_rd_sector = int_rd ? req_sector : cl_sector;

  assign leaf_rd_any = leaf_rd || (cl_rd && !cl_int);
  assign int_rd_any = int_rd || (cl_rd && cl_int);


  // ---------------------------------------------------------------------------
  // Errors and ECC events
  // ---------------------------------------------------------------------------
  logic leaf_user_rd_r;
  logic int_user_rd_r;
  logic wb_err;

  // A write-back still open at a start or a recovery belongs to the trie
  // that was dropped, so its error response loses nothing
  logic [WB_SLOTS-1:0] wb_stale_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) wb_stale_r <= '0;
    else if (i_inv_all) wb_stale_r <= wb_open;
    else wb_stale_r <= wb_stale_r & wb_open;
  end

  assign wb_err = wb_b_err && !wb_stale_r[i_b.id[WB_W-1:0]] && !i_inv_all;
  assign leaf_cl_clear = cl_rd && !cl_int;
  assign int_cl_clear  = cl_rd && cl_int;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      leaf_user_rd_r <= 1'b0;
      int_user_rd_r  <= 1'b0;
      o_ecc_corr     <= 1'b0;
      o_ecc_uncorr   <= 1'b0;
      o_lost         <= 1'b0;
      o_lost_addr    <= '0;
    end else begin
      leaf_user_rd_r <= leaf_rd_any;
      int_user_rd_r <= int_rd_any;
      o_ecc_corr <= leaf_scrub_corr || int_scrub_corr || (leaf_user_rd_r && leaf_single) ||
          (int_user_rd_r && int_single);
      o_ecc_uncorr <= leaf_scrub_uncorr || int_scrub_uncorr ||
          (leaf_user_rd_r && leaf_double) || (int_user_rd_r && int_double);
      o_lost <= 1'b0;
      if (fill_err) begin
        o_lost      <= 1'b1;
        o_lost_addr <= fill_err_addr;
      end else if (wb_err) begin
        o_lost      <= 1'b1;
        o_lost_addr <= wb_b_err_addr;
      end else if (o_rsp_double) begin
        o_lost      <= 1'b1;
        o_lost_addr <= rsp_addr_r;
      end else if (wb_rd_err) begin
        o_lost      <= 1'b1;
        o_lost_addr <= wb_rd_err_addr;
      end else if (leaf_scrub_uncorr || int_scrub_uncorr) begin
        o_lost      <= 1'b1;
        o_lost_addr <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FJ_ASSERT
  a_no_fill_over_wb :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(fill_alloc && wb_conflict))
  else $error("fj_trie_cache: fill of a sector with a write-back in flight");
`endif

endmodule
