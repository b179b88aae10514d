// =============================================================================
// fj_trie_walk_pipe.sv : lookup, read and decide stages of the walk
// =============================================================================

module fj_trie_walk_pipe
  import fj_cpr_pkg::*;
  import fj_trie_pkg::*;
#(
    parameter bit REDO_EN = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_start,

    input logic      i_pick,
    input ctx_t      i_pick_idx,
    input role_e     i_pick_role,
    input line_t     i_pick_line,
    input walk_pos_t i_pick_pos,

    input logic  i_lost,
    input logic  i_enable,
    input logic  i_prev_walk,
    input slot_t i_cur_slot,
    input slot_t i_prev_slot,
    input logic  i_log_space,

    output logic        o_req_valid,
    output logic        o_req_int,
    output slot_t       o_req_slot,
    output node_t       o_req_key,
    output node_t       o_req_node,
    output logic  [5:0] o_req_sector,
    output logic        o_req_install,
    output logic        o_req_new,
    output logic        o_req_l2,
    output node_t       o_req_l2_node,
    output logic  [5:0] o_req_l2_sector,
    output logic        o_req_burst,

    input cache_rsp_e              i_rsp_status,
    input logic       [       5:0] i_rsp_frame,
    input node_t                   i_rsp_node,
    input logic       [FILL_W-1:0] i_rsp_tag,
    input logic       [      95:0] i_rsp_data,
    input logic                    i_rsp_double,
    input logic                    i_rsp_l2,
    input logic                    i_wake_valid,
    input logic       [FILL_W-1:0] i_wake_tag,

    input stamp_t       i_x_stamp,
    input logic         i_x_has_sib,
    input logic         i_x_dec,
    input logic         i_x_dec_log,
    input logic   [1:0] i_x_mask,
    input logic         i_x_wait,
    input logic         i_x_refuse,
    input logic         i_land_full,

    input  node_t [BUILD_SLOTS-1:0] i_int_next,
    input  node_t [BUILD_SLOTS-1:0] i_leaf_next,
    input  logic                    i_sc_hit,
    input  node_t                   i_sc_node,
    output logic  [    SHORT_W-1:0] o_pair_prefix,
    input  logic                    i_pair_hit,
    input  node_t                   i_pair_node,
    input  logic                    i_alloc_valid,
    input  mptr_t                   i_alloc_ptr,
    input  logic                    i_alloc_exhausted,
    output logic                    o_alloc_take,

    output logic  o_empty,
    output logic  o_x_valid,
    output ctx_t  o_x_idx,
    output line_t o_x_line,
    output slot_t o_x_slot,
    output logic  o_x_prev,

    output logic                    o_next,
    output node_t                   o_next_node,
    output logic                    o_park,
    output ctx_state_e              o_park_state,
    output walk_pos_t               o_park_pos,
    output line_t                   o_park_line,
    output logic       [FILL_W-1:0] o_park_tag,
    output logic       [       5:0] o_park_frame,
    output logic                    o_pinned,
    output logic                    o_free,
    output logic                    o_alloc_int,
    output logic                    o_alloc_leaf,
    output logic                    o_sc_set,
    output logic                    o_rel,
    output logic                    o_fill,
    output logic                    o_hit,
    output logic                    o_log,
    output logic                    o_claim,
    output claim_rsp_e              o_claim_code,
    output mptr_t                   o_claim_ptr,
    output logic                    o_fwd_done,
    output logic                    o_fwd,
    output mptr_t                   o_fwd_ptr,
    output logic                    o_fwd_exhausted,
    output logic                    o_dec,
    output logic                    o_dec_log,
    output logic                    o_leaf_dec,
    output logic                    o_scan,
    output scan_ans_t               o_scan_ans,

    output logic         o_wr_valid,
    output logic         o_wr_int,
    output logic  [ 5:0] o_wr_frame,
    output logic  [ 5:0] o_wr_sector,
    output node_t        o_wr_node,
    output logic  [95:0] o_wr_payload,

    output logic [LEAF_FRAMES-1:0] o_pin_leaf,
    output logic [ INT_FRAMES-1:0] o_pin_int
);

  // ---------------------------------------------------------------------------
  // Stage registers
  // ---------------------------------------------------------------------------
  logic                    s1_valid_r;
  ctx_t                    s1_idx_r;
  role_e                   s1_role_r;
  line_t                   s1_line_r;
  walk_pos_t               s1_pos_r;
  logic                    s2_valid_r;
  ctx_t                    s2_idx_r;
  role_e                   s2_role_r;
  line_t                   s2_line_r;
  walk_pos_t               s2_pos_r;
  logic                    s2_off_r;
  logic                    s2_retry_r;
  logic                    s2_pair_r;
  node_t                   s2_pair_node_r;
  logic                    x_valid_r;
  ctx_t                    x_idx_r;
  role_e                   x_role_r;
  line_t                   x_line_r;
  walk_pos_t               x_pos_r;
  logic                    x_off_r;
  logic                    x_retry_r;
  logic                    x_stale_r;
  cache_rsp_e              x_status_r;
  logic       [       5:0] x_frame_r;
  node_t                   x_node_r;
  logic       [FILL_W-1:0] x_tag_r;
  logic       [      95:0] x_data_r;
  logic                    x_double_r;
  logic                    x_woke_r;
  logic                    x_l2_r;
  node_t                   x_l2_node_r;
  walk_pos_t               x_pos;

  logic                    x_next;
  walk_pos_t               x_next_pos;
  line_t                   x_next_line;
  logic                    x_advance;
  logic                    x_prev;
  slot_t                   x_slot;
  logic                    x_woke;

  // ---------------------------------------------------------------------------
  // Lookup
  // ---------------------------------------------------------------------------
  logic                    s1_prev;
  logic                    s1_int;
  logic                    s1_off;
  logic       [       5:0] s1_index_sector;

  assign s1_prev = (s1_role_r == ROLE_FWD) || (s1_role_r == ROLE_CLAIM) || (s1_role_r == ROLE_SCAN);
  assign s1_int  = (s1_pos_r.level == LV_ROOT) || (s1_pos_r.level == LV_L1) ||
      (s1_pos_r.level == LV_L2);
  assign s1_off = i_lost || !i_enable ||
      (((s1_role_r == ROLE_CLAIM) || (s1_role_r == ROLE_SCAN)) && !i_prev_walk);

  always_comb begin
    unique case (s1_pos_r.level)
      LV_ROOT: s1_index_sector = s1_line_r[29:24];
      LV_L1:   s1_index_sector = s1_line_r[21:16];
      default: s1_index_sector = s1_line_r[13:8];
    endcase
  end

  // The node RAMs take no read and write of one word in a cycle, so a lookup
  // of the sector being written now is not sent and the step is retried. No
  // lookup is sent either while the fill landing queue is nearly full, so
  // that the steps in flight stop writing and the queue drains.
  logic s1_collide;
  logic s1_pair;
  logic s1_pair_collide;

  assign s1_pair_collide = s1_pair && o_wr_valid && o_wr_int && (x_slot == o_req_slot) &&
      (o_wr_sector == o_req_l2_sector) && (x_pos.node == i_pair_node);
  assign s1_collide = i_land_full || s1_pair_collide || (o_wr_valid && (o_wr_int == s1_int) &&
      (x_slot == o_req_slot) && (o_wr_sector == o_req_sector) &&
      (s1_int ? (x_pos.node == s1_pos_r.node) : (line_page(
      x_line_r
  ) == line_page(
      s1_line_r
  ))));

  assign o_req_valid = s1_valid_r && !s1_off && !s1_collide;
  assign o_req_int = s1_int;
  assign o_req_slot = s1_prev ? i_prev_slot : i_cur_slot;
  assign o_req_key = s1_int ? s1_pos_r.node : line_page(s1_line_r);
  assign o_req_node = s1_pos_r.node;
  assign o_req_sector = s1_int ? s1_index_sector : {1'b0, s1_line_r[5:1]};
  assign o_req_install = (s1_pos_r.level != LV_TAG);
  assign o_req_new = s1_pos_r.new_node;
  // A fold or a scan that misses its leaf reads the rest of it too, because
  // both come sector after sector, and a one-sector fill each would cost a
  // DRAM round trip per sector
  assign o_req_burst = (s1_role_r == ROLE_CLAIM) || (s1_role_r == ROLE_FOLD) ||
      (s1_role_r == ROLE_SCAN);

  // A leaf tag lookup carries the level-2 node of the shortcut, and the cache
  // answers from that node when the leaf is not resident
  assign s1_pair = (s1_pos_r.level == LV_TAG) && i_pair_hit;
  assign o_pair_prefix = s1_line_r[29:14];
  assign o_req_l2 = s1_pair;
  assign o_req_l2_node = i_pair_node;
  assign o_req_l2_sector = s1_line_r[13:8];

  // ---------------------------------------------------------------------------
  // Read
  // ---------------------------------------------------------------------------
  // A step reads its sector in the lookup cycle, so a write by the deciding
  // step in that cycle or the next one is not seen and the step is retried.
  logic       s2_l2;
  logic       s2_int;
  logic [5:0] s2_sector;
  logic       s2_stale;
  logic       wr_last_r;
  logic       wr_last_int_r;
  logic [5:0] wr_last_frame_r;
  logic [5:0] wr_last_sector_r;

  assign s2_l2 = s2_pair_r && !s2_off_r && !s2_retry_r && i_rsp_l2;
  assign s2_int    = s2_l2 || (s2_pos_r.level == LV_ROOT) || (s2_pos_r.level == LV_L1) ||
      (s2_pos_r.level == LV_L2);
  assign s2_sector = s2_int ? (s2_pos_r.level == LV_ROOT ? 6'(s2_line_r[29:24]) :
      s2_pos_r.level == LV_L1 ? 6'(s2_line_r[21:16]) : 6'(s2_line_r[13:8])) :
      {1'b0, s2_line_r[5:1]};
  assign s2_stale  = (wr_last_r && wr_last_int_r == s2_int && wr_last_frame_r == i_rsp_frame &&
      wr_last_sector_r == s2_sector) || (o_wr_valid && o_wr_int == s2_int &&
      o_wr_frame == i_rsp_frame && o_wr_sector == s2_sector);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      x_valid_r  <= 1'b0;
      wr_last_r  <= 1'b0;
    end else begin
      s1_valid_r <= x_next || i_pick;
      s2_valid_r <= s1_valid_r;
      x_valid_r  <= s2_valid_r;
      wr_last_r  <= o_wr_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (x_next) begin
      s1_idx_r  <= x_idx_r;
      s1_role_r <= x_role_r;
      s1_line_r <= x_next_line;
      s1_pos_r  <= x_next_pos;
    end else begin
      s1_idx_r  <= i_pick_idx;
      s1_role_r <= i_pick_role;
      s1_line_r <= i_pick_line;
      s1_pos_r  <= i_pick_pos;
    end
    s2_idx_r         <= s1_idx_r;
    s2_role_r        <= s1_role_r;
    s2_line_r        <= s1_line_r;
    s2_pos_r         <= s1_pos_r;
    s2_off_r         <= s1_off;
    s2_retry_r       <= s1_collide;
    s2_pair_r        <= s1_pair;
    s2_pair_node_r   <= i_pair_node;
    x_idx_r          <= s2_idx_r;
    x_role_r         <= s2_role_r;
    x_line_r         <= s2_line_r;
    x_pos_r          <= s2_pos_r;
    x_off_r          <= s2_off_r;
    x_retry_r        <= s2_retry_r;
    x_stale_r        <= s2_stale;
    x_status_r       <= i_rsp_status;
    x_frame_r        <= i_rsp_frame;
    x_node_r         <= i_rsp_node;
    x_tag_r          <= i_rsp_tag;
    x_data_r         <= i_rsp_data;
    x_double_r       <= i_rsp_double;
    x_woke_r         <= i_wake_valid && (i_wake_tag == i_rsp_tag);
    x_l2_r           <= s2_l2;
    x_l2_node_r      <= s2_pair_node_r;
    wr_last_int_r    <= o_wr_int;
    wr_last_frame_r  <= o_wr_frame;
    wr_last_sector_r <= o_wr_sector;
  end

  // ---------------------------------------------------------------------------
  // Decide
  // ---------------------------------------------------------------------------
  assign x_prev = (x_role_r == ROLE_FWD) || (x_role_r == ROLE_CLAIM) || (x_role_r == ROLE_SCAN);
  assign x_slot = x_prev ? i_prev_slot : i_cur_slot;
  assign x_woke = x_woke_r || (i_wake_valid && (i_wake_tag == x_tag_r));

  // A pair answered from the level-2 node goes on as a step at that node
  always_comb begin
    x_pos = x_pos_r;
    if (x_l2_r) begin
      x_pos.level    = LV_L2;
      x_pos.node     = x_l2_node_r;
      x_pos.new_node = 1'b0;
    end
  end

  // Pick the child index here rather than in the port map, because Icarus
  // does not update a ternary of two indexed packed arrays in a port
  // expression after its operands change.
  node_t x_new_child;

  always_comb begin
    x_new_child = i_int_next[x_slot];
    if (x_pos.level == LV_L2) x_new_child = i_leaf_next[x_slot];
  end

  fj_trie_walk_step #(
      .REDO_EN(REDO_EN)
  ) u_step (
      .i_valid          (x_valid_r),
      .i_role           (x_role_r),
      .i_line           (x_line_r),
      .i_pos            (x_pos),
      .i_stale          (x_stale_r),
      .i_retry          (x_retry_r),
      .i_stamp          (i_x_stamp),
      .i_has_sib        (i_x_has_sib),
      .i_dec            (i_x_dec),
      .i_dec_log        (i_x_dec_log),
      .i_mask           (i_x_mask),
      .i_wait           (i_x_wait),
      .i_refuse         (i_x_refuse),
      .i_status         (x_status_r),
      .i_frame          (x_frame_r),
      .i_rsp_node       (x_node_r),
      .i_data           (x_data_r),
      .i_double         (x_double_r),
      .i_woke           (x_woke),
      .i_lost           (i_lost || x_off_r),
      .i_enable         (i_enable),
      .i_log_space      (i_log_space),
      .i_prev_walk      (i_prev_walk),
      .i_new_child      (x_new_child),
      .i_sc_hit         (i_sc_hit),
      .i_sc_node        (i_sc_node),
      .i_alloc_valid    (i_alloc_valid),
      .i_alloc_ptr      (i_alloc_ptr),
      .i_alloc_exhausted(i_alloc_exhausted),
      .o_alloc_take     (o_alloc_take),
      .o_next           (x_next),
      .o_next_pos       (x_next_pos),
      .o_next_line      (x_next_line),
      .o_advance        (x_advance),
      .o_park           (o_park),
      .o_park_state     (o_park_state),
      .o_pinned         (o_pinned),
      .o_free           (o_free),
      .o_wr_valid       (o_wr_valid),
      .o_wr_int         (o_wr_int),
      .o_wr_frame       (o_wr_frame),
      .o_wr_sector      (o_wr_sector),
      .o_wr_node        (o_wr_node),
      .o_wr_payload     (o_wr_payload),
      .o_alloc_int      (o_alloc_int),
      .o_alloc_leaf     (o_alloc_leaf),
      .o_sc_set         (o_sc_set),
      .o_rel            (o_rel),
      .o_fill           (o_fill),
      .o_hit            (o_hit),
      .o_log            (o_log),
      .o_claim          (o_claim),
      .o_claim_code     (o_claim_code),
      .o_claim_ptr      (o_claim_ptr),
      .o_fwd_done       (o_fwd_done),
      .o_fwd            (o_fwd),
      .o_fwd_ptr        (o_fwd_ptr),
      .o_fwd_exhausted  (o_fwd_exhausted),
      .o_dec            (o_dec),
      .o_dec_log        (o_dec_log),
      .o_leaf_dec       (o_leaf_dec),
      .o_scan           (o_scan),
      .o_scan_ans       (o_scan_ans)
  );

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign o_empty      = !s1_valid_r && !s2_valid_r && !x_valid_r;
  assign o_x_valid    = x_valid_r;
  assign o_x_idx      = x_idx_r;
  assign o_x_line     = x_line_r;
  assign o_x_slot     = x_slot;
  assign o_x_prev     = x_prev;
  assign o_next       = x_next;
  assign o_next_node  = x_next_pos.node;
  assign o_park_pos   = x_advance ? x_next_pos : x_pos;
  assign o_park_line  = x_next_line;
  assign o_park_tag   = x_tag_r;
  assign o_park_frame = x_frame_r;

  // Frames used by the read and decide stages
  always_comb begin
    o_pin_leaf = '0;
    o_pin_int  = '0;
    if (s2_valid_r && s2_int) o_pin_int[i_rsp_frame] = 1'b1;
    if (s2_valid_r && !s2_int) o_pin_leaf[i_rsp_frame[4:0]] = 1'b1;
    if (x_valid_r && o_wr_int) o_pin_int[x_frame_r] = 1'b1;
    if (x_valid_r && !o_wr_int) o_pin_leaf[x_frame_r[4:0]] = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FJ_ASSERT
  a_one_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !x_valid_r || ((o_free || o_park || x_next || o_fwd_done) &&
      $onehot0(
      {o_free, o_park, x_next, o_fwd_done}
  ) && !(o_rel && o_log)))
  else $error("fj_trie_walk_pipe: a step left without exactly one outcome");

  a_run_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_pick && (s1_valid_r && s1_idx_r == i_pick_idx || s2_valid_r && s2_idx_r == i_pick_idx ||
      x_valid_r && x_idx_r == i_pick_idx)))
  else $error("fj_trie_walk_pipe: context picked while in the pipeline");

  a_alloc_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_alloc_take && !i_alloc_valid))
  else $error("fj_trie_walk_pipe: allocator popped while empty");
`endif

endmodule
