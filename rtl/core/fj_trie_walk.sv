// =============================================================================
// fj_trie_walk.sv : walk contexts and pipelined walk engine
// =============================================================================

module fj_trie_walk
  import fj_cpr_pkg::*;
  import fj_trie_pkg::*;
#(
    parameter bit REDO_EN = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    input  cfg_t i_cfg,
    input  logic i_enable,
    input  logic i_start,
    output logic o_start_done,
    output logic o_slot_ready,

    input  logic     i_op_valid,
    output logic     o_op_ready,
    input  dec_req_t i_op,

    output logic      o_rel_valid,
    output ent_t      o_rel_ent,
    output logic      o_fill_valid,
    output flt_fill_t o_fill,
    output logic      o_log_valid,
    input  logic      i_log_ready,
    output log_req_t  o_log,
    input  logic      i_abort,

    output logic  o_fwd_valid,
    output ent_t  o_fwd_ent,
    output logic  o_fwd,
    output mptr_t o_fwd_ptr,
    output logic  o_fwd_exhausted,

    input  logic       i_pclaim_valid,
    output logic       o_pclaim_ready,
    input  line_t      i_pclaim_line,
    input  claim_tag_t i_pclaim_tag,
    output logic       o_pclaim_rsp_valid,
    output claim_rsp_t o_pclaim_rsp,
    input  logic       i_fwd_done,

    input  logic      i_fold_valid,
    output logic      o_fold_ready,
    input  fold_req_t i_fold,

    input  logic  i_alloc_valid,
    input  mptr_t i_alloc_ptr,
    input  logic  i_alloc_exhausted,
    output logic  o_alloc_take,

    output slot_t o_cur_slot,
    output slot_t o_prev_slot,
    output logic  o_prev_valid,
    output gen_t  o_prev_gen,
    output node_t o_prev_int_count,
    output node_t o_prev_leaf_count,
    output logic  o_prev_synced,
    output logic  o_prev_flushed,
    input  logic  i_prev_drop,

    output logic o_trie_lost,
    output pa_t  o_lost_addr,
    output logic o_idle,
    output logic o_cnt_trie_hit,

    output pa_t o_leaf_base[BUILD_SLOTS],
    output pa_t o_int_base [BUILD_SLOTS],

    output logic        o_req_valid,
    output logic        o_req_int,
    output slot_t       o_req_slot,
    output node_t       o_req_key,
    output node_t       o_req_node,
    output logic  [5:0] o_req_sector,
    output logic        o_req_install,
    output logic        o_req_new,

    output logic [LEAF_FRAMES-1:0] o_pin_leaf,
    output logic [ INT_FRAMES-1:0] o_pin_int,

    input cache_rsp_e              i_rsp_status,
    input logic       [       5:0] i_rsp_frame,
    input node_t                   i_rsp_node,
    input logic       [FILL_W-1:0] i_rsp_tag,
    input logic       [      95:0] i_rsp_data,
    input logic                    i_rsp_double,

    output logic         o_wr_valid,
    output logic         o_wr_int,
    output logic  [ 5:0] o_wr_frame,
    output logic  [ 5:0] o_wr_sector,
    output node_t        o_wr_node,
    output logic  [95:0] o_wr_payload,

    input logic              i_wake_valid,
    input logic [FILL_W-1:0] i_wake_tag,

    output logic [BUILD_SLOTS-1:0] o_flush_mask,
    input  logic                   i_flush_busy,
    output logic                   o_inv_all,
    output logic [BUILD_SLOTS-1:0] o_inv_mask,
    output logic                   o_lost_state,
    input  logic                   i_cache_lost,
    input  pa_t                    i_cache_lost_addr,
    input  logic                   i_fill_busy,
    input  logic                   i_wb_idle,
    input  logic                   i_cache_init_done,

    output logic         o_fmt_go,
    output pa_t          o_fmt_base,
    output logic  [23:0] o_fmt_pages,
    output node_t        o_fmt_int_nodes,
    input  logic         i_fmt_busy,
    input  logic         i_fmt_done,
    input  logic         i_fmt_err,
    input  pa_t          i_fmt_err_addr
);

  typedef logic [CTX_W-1:0] ctx_t;

  // ---------------------------------------------------------------------------
  // Slot roles
  // ---------------------------------------------------------------------------
  logic                        running;
  logic                        gen_known;
  gen_t                        cur_gen;
  logic                        spare_ready;
  logic                        fwd_open;
  logic                        lost;
  slot_t                       cur_slot;
  slot_t                       prev_slot;
  logic                        prev_walk;
  pa_t       [BUILD_SLOTS-1:0] leaf_base;
  pa_t       [BUILD_SLOTS-1:0] int_base;
  node_t     [BUILD_SLOTS-1:0] int_next;
  node_t     [BUILD_SLOTS-1:0] leaf_next;
  logic                        sc_hit;
  node_t                       sc_node;
  logic                        take_op;
  logic                        mark_go;
  // The kind of a held mark is known
  /* verilator lint_off UNUSEDSIGNAL */
  dec_req_t                    mark_r;
  /* verilator lint_on UNUSEDSIGNAL */
  slot_t                       x_slot;
  logic                        x_alloc_int;
  logic                        x_alloc_leaf;
  logic                        x_sc_set;
  walk_pos_t                   x_next_pos;
  line_t                       x_line_r;
  logic                        x_prev_write;

  fj_trie_walk_slots #(
      .REDO_EN(REDO_EN)
  ) u_slots (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cfg            (i_cfg),
      .i_start          (i_start),
      .o_start_done     (o_start_done),
      .o_slot_ready     (o_slot_ready),
      .o_running        (running),
      .i_take_op        (take_op),
      .i_op_gen         (i_op.epoch.gen),
      .i_mark_go        (mark_go),
      .i_mark_gen       (mark_r.epoch.gen),
      .o_gen_known      (gen_known),
      .o_cur_gen        (cur_gen),
      .o_spare_ready    (spare_ready),
      .i_fwd_done       (i_fwd_done),
      .i_prev_drop      (i_prev_drop),
      .o_fwd_open       (fwd_open),
      .i_alloc_slot     (x_slot),
      .i_alloc_int      (x_alloc_int),
      .i_alloc_leaf     (x_alloc_leaf),
      .o_int_next       (int_next),
      .o_leaf_next      (leaf_next),
      .i_sc_set         (x_sc_set),
      .i_sc_set_slot    (x_slot),
      .i_sc_set_prefix  (x_line_r[29:14]),
      .i_sc_set_node    (x_next_pos.node),
      .i_sc_slot        (x_slot),
      .i_sc_prefix      (x_line_r[29:14]),
      .o_sc_hit         (sc_hit),
      .o_sc_node        (sc_node),
      .i_prev_write     (x_prev_write),
      .o_cur_slot       (cur_slot),
      .o_prev_slot      (prev_slot),
      .o_prev_valid     (prev_walk),
      .o_prev_gen       (o_prev_gen),
      .o_prev_int_count (o_prev_int_count),
      .o_prev_leaf_count(o_prev_leaf_count),
      .o_prev_synced    (o_prev_synced),
      .o_prev_flushed   (o_prev_flushed),
      .o_trie_lost      (o_trie_lost),
      .o_lost_addr      (o_lost_addr),
      .o_lost           (lost),
      .i_cache_lost     (i_cache_lost),
      .i_cache_lost_addr(i_cache_lost_addr),
      .o_leaf_base      (leaf_base),
      .o_int_base       (int_base),
      .o_flush_mask     (o_flush_mask),
      .i_flush_busy     (i_flush_busy),
      .o_inv_all        (o_inv_all),
      .o_inv_mask       (o_inv_mask),
      .o_fmt_go         (o_fmt_go),
      .o_fmt_base       (o_fmt_base),
      .o_fmt_pages      (o_fmt_pages),
      .o_fmt_int_nodes  (o_fmt_int_nodes),
      .i_fmt_busy       (i_fmt_busy),
      .i_fmt_done       (i_fmt_done),
      .i_fmt_err        (i_fmt_err),
      .i_fmt_err_addr   (i_fmt_err_addr)
  );

  always_comb begin
    for (int unsigned s = 0; s < BUILD_SLOTS; s++) begin
      o_leaf_base[s] = leaf_base[s];
      o_int_base[s]  = int_base[s];
    end
  end

  assign o_cur_slot   = cur_slot;
  assign o_prev_slot  = prev_slot;
  assign o_prev_valid = prev_walk;
  assign o_lost_state = lost;

  // ---------------------------------------------------------------------------
  // Context table
  // ---------------------------------------------------------------------------
  ctx_state_e               c_state_r    [CTX];
  role_e                    c_role_r     [CTX];
  dec_kind_e                c_kind_r     [CTX];
  ent_t                     c_ent_r      [CTX];
  line_t                    c_line_r     [CTX];
  epoch_t                   c_epoch_r    [CTX];
  claim_tag_t               c_tag_r      [CTX];
  logic        [       1:0] c_mask_r     [CTX];
  walk_pos_t                c_pos_r      [CTX];
  logic        [FILL_W-1:0] c_fill_r     [CTX];
  logic        [   CTX-1:0] c_pinned_r;
  logic        [   CTX-1:0] c_pin_int_r;
  logic        [       5:0] c_pin_frame_r[CTX];
  ctx_t                     c_chain_r    [CTX];
  logic        [   CTX-1:0] c_succ_r;
  ctx_t                     c_sib_r      [CTX];
  logic        [   CTX-1:0] c_has_sib_r;
  logic        [   CTX-1:0] c_dec_r;
  logic        [   CTX-1:0] c_dec_log_r;
  logic        [   CTX-1:0] c_logout_r;
  logic        [   CTX-1:0] c_fwd_r;
  mptr_t                    c_fwd_ptr_r  [CTX];
  logic        [   CTX-1:0] c_fwd_exh_r;

  logic        [   CTX-1:0] free_vec;
  logic        [   CTX-1:0] prev_vec;
  logic        [   CTX-1:0] free_now;
  logic                     table_empty;
  int unsigned              op_count;
  int unsigned              claim_count;
  int unsigned              fold_count;

  always_comb begin
    op_count    = 0;
    claim_count = 0;
    fold_count  = 0;
    for (int unsigned i = 0; i < CTX; i++) begin
      free_vec[i] = (c_state_r[i] == C_FREE);
      prev_vec[i] = (c_role_r[i] == ROLE_FWD) || (c_role_r[i] == ROLE_CLAIM);
      if (!free_vec[i] && (c_role_r[i] == ROLE_OP || c_role_r[i] == ROLE_FWD)) op_count++;
      if (!free_vec[i] && c_role_r[i] == ROLE_CLAIM) claim_count++;
      if (!free_vec[i] && c_role_r[i] == ROLE_FOLD) fold_count++;
    end
  end

  assign table_empty = (free_vec == '1);

  // ---------------------------------------------------------------------------
  // Input acceptance
  // ---------------------------------------------------------------------------
  // One source per cycle. Operations and claims take turns. Folds come after
  // both, so that a full capture does not slow the writes, and a fold that
  // has waited FOLD_AGE cycles goes ahead of them once.
  ctx_t                   free_lo;
  ctx_t                   free_hi;
  logic                   accept_ok;
  logic                   op_room;
  logic                   claim_room;
  logic                   fold_room;
  logic                   op_first_r;
  logic                   op_want;
  logic                   claim_want;
  logic                   fold_want;
  logic  [FOLD_AGE_W-1:0] fold_in_age_r;
  logic                   fold_in_due;
  logic                   take_mark;
  logic                   take_claim;
  logic                   take_fold;
  logic                   take_fwd;
  logic                   mark_pending_r;
  line_t                  side_line;

  always_comb begin
    free_lo = '0;
    free_hi = '0;
    for (int i = CTX - 1; i >= 0; i--) if (free_vec[i]) free_lo = ctx_t'(i);
    for (int i = 0; i < CTX; i++) if (free_vec[i]) free_hi = ctx_t'(i);
  end

  assign accept_ok = running && !mark_pending_r && i_cache_init_done;
  assign op_room = (i_op.kind == DEC_MARK) || (op_count + 2 <= CTX_OPS);
  assign claim_room = REDO_EN && (claim_count < CTX_CLAIMS);
  assign fold_room = REDO_EN && (fold_count < CTX_FOLDS);
  assign op_want = i_op_valid && op_room;
  assign claim_want = i_pclaim_valid && claim_room;
  assign fold_want = i_fold_valid && fold_room;
  assign fold_in_due = fold_want && (fold_in_age_r == FOLD_AGE_W'(FOLD_AGE));

  assign o_op_ready = accept_ok && op_room && !(claim_want && !op_first_r) && !fold_in_due;
  assign o_pclaim_ready = accept_ok && claim_room && !(op_want && op_first_r) && !fold_in_due;
  assign o_fold_ready = accept_ok && fold_room && (fold_in_due || (!op_want && !claim_want));

  // Cycles a fold has waited at the input with a context free for it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) fold_in_age_r <= '0;
    else if (take_fold || !fold_want || !accept_ok) fold_in_age_r <= '0;
    else if (!fold_in_due) fold_in_age_r <= fold_in_age_r + 1'b1;
  end

  assign take_op = i_op_valid && o_op_ready && (i_op.kind != DEC_MARK);
  assign take_mark = i_op_valid && o_op_ready && (i_op.kind == DEC_MARK);
  assign take_claim = i_pclaim_valid && o_pclaim_ready;
  assign take_fold = i_fold_valid && o_fold_ready;
  assign take_fwd = REDO_EN && take_op && fwd_open && prev_walk;
  assign side_line = take_claim ? i_pclaim_line : {i_fold.page, i_fold.sector, 1'b0};

  // Operations and folds on a page walk the current trie in arrival order,
  // and forward lookups and claims do so in the previous trie
  logic      [CTX-1:0] tail_cur;
  logic      [CTX-1:0] tail_prev;
  ctx_t                tail_cur_idx;
  ctx_t                tail_prev_idx;
  page_t               new_page;
  logic                new_chained;
  walk_pos_t           pos_start;

  assign new_page    = line_page(take_op ? i_op.line : side_line);
  assign new_chained = take_claim ? (tail_prev != '0) : (tail_cur != '0);

  function automatic walk_pos_t leaf_tag_pos();
    walk_pos_t pos;
    pos       = '0;
    pos.level = LV_TAG;
    return pos;
  endfunction

  assign pos_start = leaf_tag_pos();

  always_comb begin
    tail_cur_idx  = '0;
    tail_prev_idx = '0;
    for (int i = CTX - 1; i >= 0; i--) begin
      tail_cur[i] = !free_vec[i] && !c_succ_r[i] && !free_now[i] && !prev_vec[i] &&
          (line_page(c_line_r[i]) == new_page);
      tail_prev[i] = !free_vec[i] && !c_succ_r[i] && !free_now[i] && prev_vec[i] &&
          (line_page(c_line_r[i]) == new_page);
      if (tail_cur[i]) tail_cur_idx = ctx_t'(i);
      if (tail_prev[i]) tail_prev_idx = ctx_t'(i);
    end
  end

  // ---------------------------------------------------------------------------
  // Engine selection
  // ---------------------------------------------------------------------------
  logic [CTX-1:0] ready_vec;
  ctx_t           pick_idx;
  logic           pick;
  logic           x_next;
  logic           log_space;

  // A step that found no free frame or fill slot waits for a landed fill or
  // for the next retry tick, so that it does not take every lookup slot
  // while the cleaner frees frames.
  logic [    2:0] retry_tick_r;
  logic           retry_go;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) retry_tick_r <= '0;
    else retry_tick_r <= retry_tick_r + 1'b1;
  end

  assign retry_go = (retry_tick_r == '0) || i_wake_valid;

  always_comb begin
    for (int unsigned i = 0; i < CTX; i++) begin
      ready_vec[i] = (c_state_r[i] == C_READY) || (c_state_r[i] == C_BUSY && retry_go) ||
          (c_state_r[i] == C_LOGQ && log_space) ||
          (c_state_r[i] == C_ALLOC && (i_alloc_valid || i_alloc_exhausted)) ||
          (c_state_r[i] == C_CHAIN && free_now[c_chain_r[i]]);
    end
  end

  // A context that goes on to its next node keeps the lookup slot
  assign pick = (ready_vec != '0) && !x_next;

  // Folds are picked after every other ready context. A fold that holds up
  // a chained successor, or whose wait has reached FOLD_AGE, is picked as an
  // operation.
  logic [       CTX-1:0] fold_kind;
  logic [       CTX-1:0] fold_low;
  logic [       CTX-1:0] ready_high;
  logic [       CTX-1:0] pick_req;
  logic [FOLD_AGE_W-1:0] fold_pick_age_r;
  logic                  fold_pick_due;
  logic                  fold_ready;
  logic                  fold_picked;

  always_comb begin
    for (int unsigned i = 0; i < CTX; i++) begin
      fold_kind[i] = (c_role_r[i] == ROLE_FOLD) && !c_succ_r[i];
    end
  end

  assign fold_pick_due = (fold_pick_age_r == FOLD_AGE_W'(FOLD_AGE));
  assign fold_low = fold_kind & {CTX{!fold_pick_due}};
  assign ready_high = ready_vec & ~fold_low;
  assign pick_req = (ready_high != '0) ? ready_high : ready_vec;
  assign fold_ready = (ready_vec & fold_kind) != '0;
  assign fold_picked = pick && (c_role_r[pick_idx] == ROLE_FOLD);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) fold_pick_age_r <= '0;
    else if (fold_picked || !fold_ready) fold_pick_age_r <= '0;
    else if (!fold_pick_due) fold_pick_age_r <= fold_pick_age_r + 1'b1;
  end

  // Only the index of the grant is used
  /* verilator lint_off PINCONNECTEMPTY */
  fj_rr_arb #(
      .N(CTX)
  ) u_pick (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (pick_req),
      .i_take     (pick),
      .o_grant    (),
      .o_grant_idx(pick_idx)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // Pipeline: lookup, read, decide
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
  logic                    x_valid_r;
  ctx_t                    x_idx_r;
  role_e                   x_role_r;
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

  logic                    s1_prev;
  logic                    s1_int;
  logic                    s1_off;
  logic       [       5:0] s1_index_sector;
  logic                    s2_int;
  logic       [       5:0] s2_sector;
  logic                    s2_stale;
  logic                    wr_last_r;
  logic                    wr_last_int_r;
  logic       [       5:0] wr_last_frame_r;
  logic       [       5:0] wr_last_sector_r;

  assign s1_prev = (s1_role_r == ROLE_FWD) || (s1_role_r == ROLE_CLAIM);
  assign s1_int  = (s1_pos_r.level == LV_ROOT) || (s1_pos_r.level == LV_L1) ||
      (s1_pos_r.level == LV_L2);
  assign s1_off = lost || !i_enable || ((s1_role_r == ROLE_CLAIM) && !prev_walk);

  always_comb begin
    unique case (s1_pos_r.level)
      LV_ROOT: s1_index_sector = s1_line_r[29:24];
      LV_L1:   s1_index_sector = s1_line_r[21:16];
      default: s1_index_sector = s1_line_r[13:8];
    endcase
  end

  // The node RAMs take no read and write of one word in a cycle, so a lookup
  // of the sector being written now is not sent and the step is retried.
  logic s1_collide;

  assign s1_collide = o_wr_valid && (o_wr_int == s1_int) && (x_slot == o_req_slot) &&
      (o_wr_sector == o_req_sector) &&
      (s1_int ? (x_pos_r.node == s1_pos_r.node) : (line_page(
      x_line_r
  ) == line_page(
      s1_line_r
  )));

  assign o_req_valid = s1_valid_r && !s1_off && !s1_collide;
  assign o_req_int = s1_int;
  assign o_req_slot = s1_prev ? prev_slot : cur_slot;
  assign o_req_key = s1_int ? s1_pos_r.node : line_page(s1_line_r);
  assign o_req_node = s1_pos_r.node;
  assign o_req_sector = s1_int ? s1_index_sector : {1'b0, s1_line_r[5:1]};
  assign o_req_install = (s1_pos_r.level != LV_TAG);
  assign o_req_new = s1_pos_r.new_node;

  // A step reads its sector in the lookup cycle, so a write by the deciding
  // step in that cycle or the next one is not seen and the step is retried.
  assign s2_int    = (s2_pos_r.level == LV_ROOT) || (s2_pos_r.level == LV_L1) ||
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
      s1_valid_r <= x_next || pick;
      s2_valid_r <= s1_valid_r;
      x_valid_r  <= s2_valid_r;
      wr_last_r  <= o_wr_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (x_next) begin
      s1_idx_r  <= x_idx_r;
      s1_role_r <= x_role_r;
      s1_line_r <= x_line_r;
      s1_pos_r  <= x_next_pos;
    end else begin
      s1_idx_r  <= pick_idx;
      s1_role_r <= c_role_r[pick_idx];
      s1_line_r <= c_line_r[pick_idx];
      s1_pos_r  <= c_pos_r[pick_idx];
    end
    s2_idx_r         <= s1_idx_r;
    s2_role_r        <= s1_role_r;
    s2_line_r        <= s1_line_r;
    s2_pos_r         <= s1_pos_r;
    s2_off_r         <= s1_off;
    s2_retry_r       <= s1_collide;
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
    wr_last_int_r    <= o_wr_int;
    wr_last_frame_r  <= o_wr_frame;
    wr_last_sector_r <= o_wr_sector;
  end

  // ---------------------------------------------------------------------------
  // Decision
  // ---------------------------------------------------------------------------
  logic       x_park;
  ctx_state_e x_park_state;
  logic       x_pinned;
  logic       x_free;
  logic       x_rel;
  logic       x_fill;
  logic       x_hit;
  logic       x_log;
  logic       x_claim;
  claim_rsp_e x_claim_code;
  mptr_t      x_claim_ptr;
  logic       x_fwd_done;
  logic       x_fwd;
  mptr_t      x_fwd_ptr;
  logic       x_fwd_exhausted;
  logic       x_dec;
  logic       x_dec_log;
  logic       x_prev;
  logic       x_woke;

  // A step needs the stamp and the filter tag of its epoch
  /* verilator lint_off UNUSEDSIGNAL */
  epoch_t     x_epoch;
  /* verilator lint_on UNUSEDSIGNAL */

  assign x_epoch      = c_epoch_r[x_idx_r];
  assign x_prev       = (x_role_r == ROLE_FWD) || (x_role_r == ROLE_CLAIM);
  assign x_slot       = x_prev ? prev_slot : cur_slot;
  assign x_woke       = x_woke_r || (i_wake_valid && (i_wake_tag == x_tag_r));
  assign x_prev_write = o_wr_valid && x_prev;

  // Pick the child index here rather than in the port map, because Icarus
  // does not update a ternary of two indexed packed arrays in a port
  // expression after its operands change.
  node_t x_new_child;

  always_comb begin
    x_new_child = int_next[x_slot];
    if (x_pos_r.level == LV_L2) x_new_child = leaf_next[x_slot];
  end

  fj_trie_walk_step #(
      .REDO_EN(REDO_EN)
  ) u_step (
      .i_valid          (x_valid_r),
      .i_role           (x_role_r),
      .i_line           (x_line_r),
      .i_pos            (x_pos_r),
      .i_stale          (x_stale_r),
      .i_retry          (x_retry_r),
      .i_stamp          (x_epoch.stamp),
      .i_has_sib        (c_has_sib_r[x_idx_r]),
      .i_dec            (c_dec_r[x_idx_r]),
      .i_dec_log        (c_dec_log_r[x_idx_r]),
      .i_mask           (c_mask_r[x_idx_r]),
      .i_status         (x_status_r),
      .i_frame          (x_frame_r),
      .i_rsp_node       (x_node_r),
      .i_data           (x_data_r),
      .i_double         (x_double_r),
      .i_woke           (x_woke),
      .i_lost           (lost || x_off_r),
      .i_enable         (i_enable),
      .i_abort          (i_abort),
      .i_log_space      (log_space),
      .i_prev_walk      (prev_walk),
      .i_new_child      (x_new_child),
      .i_sc_hit         (sc_hit),
      .i_sc_node        (sc_node),
      .i_alloc_valid    (i_alloc_valid),
      .i_alloc_ptr      (i_alloc_ptr),
      .i_alloc_exhausted(i_alloc_exhausted),
      .o_alloc_take     (o_alloc_take),
      .o_next           (x_next),
      .o_next_pos       (x_next_pos),
      .o_park           (x_park),
      .o_park_state     (x_park_state),
      .o_pinned         (x_pinned),
      .o_free           (x_free),
      .o_wr_valid       (o_wr_valid),
      .o_wr_int         (o_wr_int),
      .o_wr_frame       (o_wr_frame),
      .o_wr_sector      (o_wr_sector),
      .o_wr_node        (o_wr_node),
      .o_wr_payload     (o_wr_payload),
      .o_alloc_int      (x_alloc_int),
      .o_alloc_leaf     (x_alloc_leaf),
      .o_sc_set         (x_sc_set),
      .o_rel            (x_rel),
      .o_fill           (x_fill),
      .o_hit            (x_hit),
      .o_log            (x_log),
      .o_claim          (x_claim),
      .o_claim_code     (x_claim_code),
      .o_claim_ptr      (x_claim_ptr),
      .o_fwd_done       (x_fwd_done),
      .o_fwd            (x_fwd),
      .o_fwd_ptr        (x_fwd_ptr),
      .o_fwd_exhausted  (x_fwd_exhausted),
      .o_dec            (x_dec),
      .o_dec_log        (x_dec_log)
  );

  // ---------------------------------------------------------------------------
  // Forward answers
  // ---------------------------------------------------------------------------
  // A forward answer waits for the decision of its operation and for the
  // handshake of its log request, so the undo-log writer never sees it first.
  logic [CTX-1:0] done_drop;
  logic [CTX-1:0] done_send;
  logic [CTX-1:0] hold_drop;
  logic [CTX-1:0] hold_wake;
  ctx_t           send_idx;
  logic           send;

  always_comb begin
    send_idx = '0;
    for (int i = CTX - 1; i >= 0; i--) begin
      done_drop[i] = (c_state_r[i] == C_DONE) && c_dec_r[i] && !c_dec_log_r[i];
      done_send[i] = (c_state_r[i] == C_DONE) && c_dec_r[i] && c_dec_log_r[i] && c_logout_r[i];
      hold_drop[i] = (c_state_r[i] == C_HOLD) && c_dec_r[i] && !c_dec_log_r[i];
      hold_wake[i] = (c_state_r[i] == C_HOLD) && c_dec_r[i] && c_dec_log_r[i];
      if (done_send[i]) send_idx = ctx_t'(i);
    end
  end

  assign send = (done_send != '0);

  always_comb begin
    free_now = done_drop | hold_drop;
    if (send) free_now[send_idx] = 1'b1;
    if (x_valid_r && x_free) free_now[x_idx_r] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_fwd_valid     <= 1'b0;
      o_fwd_ent       <= '0;
      o_fwd           <= 1'b0;
      o_fwd_ptr       <= '0;
      o_fwd_exhausted <= 1'b0;
    end else begin
      o_fwd_valid     <= REDO_EN && send;
      o_fwd_ent       <= c_ent_r[send_idx];
      o_fwd           <= c_fwd_r[send_idx];
      o_fwd_ptr       <= c_fwd_ptr_r[send_idx];
      o_fwd_exhausted <= REDO_EN && send && c_fwd_exh_r[send_idx];
    end
  end

  // ---------------------------------------------------------------------------
  // Mark and log queue
  // ---------------------------------------------------------------------------
  logic mark_new_gen;
  logic pipe_empty;

  assign pipe_empty = !s1_valid_r && !s2_valid_r && !x_valid_r;
  assign mark_new_gen = gen_known && (mark_r.epoch.gen != cur_gen);

  // The recovery swap drops every frame, so no fill may still be landing
  assign mark_go = mark_pending_r && table_empty && pipe_empty && log_space &&
      (!mark_new_gen || (spare_ready && !(lost && i_fill_busy)));

  typedef struct packed {
    log_req_t req;
    logic     sib;
    ctx_t     sib_idx;
  } log_ent_q_t;

  log_ent_q_t       log_in;
  log_ent_q_t       log_out;
  logic             log_in_valid;
  logic       [2:0] log_count;

  always_comb begin
    log_in_valid = x_log || mark_go;
    log_in.sib = 1'b0;
    log_in.sib_idx = c_sib_r[x_idx_r];
    log_in.req.fwd_ptr = '0;
    if (mark_go) begin
      log_in.req.kind  = DEC_MARK;
      log_in.req.ent   = mark_r.ent;
      log_in.req.line  = mark_r.line;
      log_in.req.epoch = mark_r.epoch;
      log_in.req.fwd   = 1'b0;
    end else begin
      log_in.req.kind  = c_kind_r[x_idx_r];
      log_in.req.ent   = c_ent_r[x_idx_r];
      log_in.req.line  = x_line_r;
      log_in.req.epoch = c_epoch_r[x_idx_r];
      log_in.req.fwd   = c_has_sib_r[x_idx_r];
      log_in.sib       = c_has_sib_r[x_idx_r];
    end
  end

  fj_fifo #(
      .WIDTH($bits(log_ent_q_t)),
      .DEPTH(4)
  ) u_log_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(log_in_valid),
      .o_ready(log_space),
      .i_data (log_in),
      .o_valid(o_log_valid),
      .i_ready(i_log_ready),
      .o_data (log_out),
      .o_count(log_count)
  );

  assign o_log = log_out.req;

  // ---------------------------------------------------------------------------
  // Table update
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      for (int unsigned i = 0; i < CTX; i++) c_state_r[i] <= C_FREE;
      c_succ_r       <= '0;
      c_pinned_r     <= '0;
      mark_pending_r <= 1'b0;
      op_first_r     <= 1'b0;
    end else begin
      // Fill landed
      for (int unsigned i = 0; i < CTX; i++) begin
        if (i_wake_valid && c_state_r[i] == C_FILL && c_fill_r[i] == i_wake_tag) begin
          c_state_r[i] <= C_READY;
        end
      end

      // Decision of an operation reaches its forward lookup
      for (int unsigned i = 0; i < CTX; i++) begin
        if (hold_wake[i]) c_state_r[i] <= C_READY;
        if (free_now[i]) c_state_r[i] <= C_FREE;
        if (c_state_r[i] == C_CHAIN && free_now[c_chain_r[i]]) c_state_r[i] <= C_READY;
      end
      if (x_valid_r && x_dec) begin
        c_dec_r[c_sib_r[x_idx_r]]     <= 1'b1;
        c_dec_log_r[c_sib_r[x_idx_r]] <= x_dec_log;
      end
      if (o_log_valid && i_log_ready && log_out.sib) c_logout_r[log_out.sib_idx] <= 1'b1;

      // Step result
      if (x_valid_r && x_park) begin
        c_state_r[x_idx_r]     <= x_park_state;
        c_pos_r[x_idx_r]       <= x_pos_r;
        c_fill_r[x_idx_r]      <= x_tag_r;
        c_pinned_r[x_idx_r]    <= x_pinned;
        c_pin_int_r[x_idx_r]   <= o_wr_int;
        c_pin_frame_r[x_idx_r] <= x_frame_r;
      end
      if (x_valid_r && x_fwd_done) begin
        c_state_r[x_idx_r]   <= C_DONE;
        c_fwd_r[x_idx_r]     <= x_fwd;
        c_fwd_ptr_r[x_idx_r] <= x_fwd_ptr;
        c_fwd_exh_r[x_idx_r] <= x_fwd_exhausted;
      end

      // Accept
      if (take_op || take_claim || take_fold) begin
        op_first_r <= !take_op;
        c_state_r[free_lo] <= ctx_state_e'(new_chained ? C_CHAIN : C_READY);
        c_chain_r[free_lo] <= take_claim ? tail_prev_idx : tail_cur_idx;
        c_succ_r[free_lo] <= 1'b0;
        c_role_r[free_lo] <= role_e'(take_op ? ROLE_OP : (take_claim ? ROLE_CLAIM : ROLE_FOLD));
        c_kind_r[free_lo] <= dec_kind_e'(take_op ? i_op.kind : DEC_WRITE);
        c_ent_r[free_lo] <= i_op.ent;
        c_line_r[free_lo] <= take_op ? i_op.line : side_line;
        c_epoch_r[free_lo] <= i_op.epoch;
        c_tag_r[free_lo] <= i_pclaim_tag;
        c_mask_r[free_lo] <= i_fold.mask;
        c_pos_r[free_lo] <= pos_start;
        c_has_sib_r[free_lo] <= take_fwd;
        c_sib_r[free_lo] <= free_hi;
        if (new_chained) c_succ_r[take_claim?tail_prev_idx : tail_cur_idx] <= 1'b1;
      end
      if (take_fwd) begin
        c_state_r[free_hi]   <= ctx_state_e'((tail_prev != '0) ? C_CHAIN : C_READY);
        c_chain_r[free_hi]   <= tail_prev_idx;
        c_succ_r[free_hi]    <= 1'b0;
        c_role_r[free_hi]    <= ROLE_FWD;
        c_kind_r[free_hi]    <= i_op.kind;
        c_ent_r[free_hi]     <= i_op.ent;
        c_line_r[free_hi]    <= i_op.line;
        c_epoch_r[free_hi]   <= i_op.epoch;
        c_pos_r[free_hi]     <= pos_start;
        c_has_sib_r[free_hi] <= 1'b0;
        c_dec_r[free_hi]     <= 1'b0;
        c_dec_log_r[free_hi] <= 1'b0;
        c_logout_r[free_hi]  <= 1'b0;
        if (tail_prev != '0) c_succ_r[tail_prev_idx] <= 1'b1;
      end
      if (take_mark) begin
        mark_pending_r <= 1'b1;
        mark_r         <= i_op;
      end
      if (mark_go) mark_pending_r <= 1'b0;

      // Select: the pin of a parked step holds until the step is retried
      if (pick) begin
        c_state_r[pick_idx]  <= C_RUN;
        c_pinned_r[pick_idx] <= 1'b0;
      end
    end
  end

  // Frames held by parked steps and by steps in the read and decide stages
  always_comb begin
    o_pin_leaf = '0;
    o_pin_int  = '0;
    for (int unsigned i = 0; i < CTX; i++) begin
      if (c_pinned_r[i] && c_pin_int_r[i]) o_pin_int[c_pin_frame_r[i]] = 1'b1;
      if (c_pinned_r[i] && !c_pin_int_r[i]) o_pin_leaf[c_pin_frame_r[i][4:0]] = 1'b1;
    end
    if (s2_valid_r && s2_int) o_pin_int[i_rsp_frame] = 1'b1;
    if (s2_valid_r && !s2_int) o_pin_leaf[i_rsp_frame[4:0]] = 1'b1;
    if (x_valid_r && o_wr_int) o_pin_int[x_frame_r] = 1'b1;
    if (x_valid_r && !o_wr_int) o_pin_leaf[x_frame_r[4:0]] = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Answers
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rel_valid        <= 1'b0;
      o_rel_ent          <= '0;
      o_fill_valid       <= 1'b0;
      o_fill             <= '0;
      o_pclaim_rsp_valid <= 1'b0;
      o_pclaim_rsp       <= '0;
      o_cnt_trie_hit     <= 1'b0;
    end else begin
      o_rel_valid        <= x_valid_r && x_rel;
      o_rel_ent          <= c_ent_r[x_idx_r];
      o_fill_valid       <= x_valid_r && x_fill;
      o_fill.line        <= x_line_r;
      o_fill.tag         <= x_epoch.gin[7:0];
      o_pclaim_rsp_valid <= REDO_EN && x_valid_r && x_claim;
      o_pclaim_rsp.rsp   <= x_claim_code;
      o_pclaim_rsp.ptr   <= x_claim_ptr;
      o_pclaim_rsp.tag   <= c_tag_r[x_idx_r];
      o_cnt_trie_hit     <= x_valid_r && x_hit;
    end
  end

  assign o_idle = table_empty && pipe_empty && !mark_pending_r && (log_count == '0) &&
      !i_fill_busy && i_wb_idle && !i_flush_busy;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FJ_ASSERT
  logic op_hold_r;
  dec_req_t op_prev_r;

  always_ff @(posedge i_clk) begin
    op_hold_r <= i_rst_n && i_op_valid && !o_op_ready;
    op_prev_r <= i_op;
  end

  a_op_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !op_hold_r || (i_op_valid && i_op == op_prev_r))
  else $error("fj_trie_walk: operation changed while stalled");

  logic log_hold_r;
  log_req_t log_prev_r;

  always_ff @(posedge i_clk) begin
    log_hold_r <= i_rst_n && o_log_valid && !i_log_ready;
    log_prev_r <= o_log;
  end

  a_log_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !log_hold_r || (o_log_valid && o_log == log_prev_r))
  else $error("fj_trie_walk: log request changed while stalled");

  a_one_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !x_valid_r || ((x_free || x_park || x_next || x_fwd_done) &&
      $onehot0(
      {x_free, x_park, x_next, x_fwd_done}
  ) && !(x_rel && x_log)))
  else $error("fj_trie_walk: a step left without exactly one outcome");

  a_mark_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(mark_go && !table_empty))
  else $error("fj_trie_walk: mark passed a non-empty walker");

  a_op_generation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(take_op && gen_known && i_op.epoch.gen != cur_gen))
  else $error("fj_trie_walk: operation of another generation before its mark");

  a_alloc_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_alloc_take && !i_alloc_valid))
  else $error("fj_trie_walk: allocator popped while empty");

  a_run_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(pick && (s1_valid_r && s1_idx_r == pick_idx || s2_valid_r && s2_idx_r == pick_idx ||
      x_valid_r && x_idx_r == pick_idx)))
  else $error("fj_trie_walk: context picked while in the pipeline");

  a_prev_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_prev_drop && ((~free_vec & prev_vec) != '0)))
  else $error("fj_trie_walk: previous slot dropped under a walk");

  a_accept_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !((take_op || take_claim || take_fold) && free_vec == '0) && !(take_fwd && free_lo == free_hi))
  else $error("fj_trie_walk: context accepted with no free entry");

  a_fwd_exhausted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(o_fwd_exhausted && (!o_fwd_valid || o_fwd)))
  else $error("fj_trie_walk: exhaustion flagged on a made forward");
`endif

endmodule
