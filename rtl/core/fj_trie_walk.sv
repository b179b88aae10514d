// =============================================================================
// fj_trie_walk.sv : trie walker, log queue and answers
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
    input  logic       i_scan_valid,
    output logic       o_scan_ready,
    input  scan_req_t  i_scan,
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
    output logic        o_req_l2,
    output node_t       o_req_l2_node,
    output logic  [5:0] o_req_l2_sector,
    output logic        o_req_burst,

    output logic [LEAF_FRAMES-1:0] o_pin_leaf,
    output logic [ INT_FRAMES-1:0] o_pin_int,

    input cache_rsp_e              i_rsp_status,
    input logic       [       5:0] i_rsp_frame,
    input node_t                   i_rsp_node,
    input logic       [FILL_W-1:0] i_rsp_tag,
    input logic       [      95:0] i_rsp_data,
    input logic                    i_rsp_double,
    input logic                    i_rsp_l2,
    input logic                    i_leaf_room,
    input logic                    i_int_room,
    output logic                   o_wp_walks,

    output logic         o_wr_valid,
    output logic         o_wr_int,
    output logic  [ 5:0] o_wr_frame,
    output logic  [ 5:0] o_wr_sector,
    output node_t        o_wr_node,
    output logic  [95:0] o_wr_payload,

    input logic              i_wake_valid,
    input logic [FILL_W-1:0] i_wake_tag,
    input logic [       5:0] i_wake_sector,
    input logic              i_wake_last,
    input logic              i_land_full,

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

  // ---------------------------------------------------------------------------
  // Slot roles
  // ---------------------------------------------------------------------------
  logic                       running;
  logic                       gen_known;
  gen_t                       cur_gen;
  logic                       spare_ready;
  logic                       fwd_open;
  logic                       lost;
  slot_t                      cur_slot;
  slot_t                      prev_slot;
  logic                       prev_walk;
  pa_t      [BUILD_SLOTS-1:0] leaf_base;
  pa_t      [BUILD_SLOTS-1:0] int_base;
  node_t    [BUILD_SLOTS-1:0] int_next;
  node_t    [BUILD_SLOTS-1:0] leaf_next;
  logic                       sc_hit;
  node_t                      sc_node;
  logic     [    SHORT_W-1:0] pair_prefix;
  logic                       pair_hit;
  node_t                      pair_node;
  logic                       take_op;
  logic                       mark_go;
  // The kind of a held mark is known
  /* verilator lint_off UNUSEDSIGNAL */
  dec_req_t                   mark_r;
  /* verilator lint_on UNUSEDSIGNAL */
  slot_t                      x_slot;
  logic                       x_alloc_int;
  logic                       x_alloc_leaf;
  logic                       x_sc_set;
  node_t                      x_next_node;
  line_t                      x_line_r;
  logic                       x_prev_write;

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
      .i_sc_set_node    (x_next_node),
      .i_sc_slot        (x_slot),
      .i_sc_prefix      (x_line_r[29:14]),
      .o_sc_hit         (sc_hit),
      .o_sc_node        (sc_node),
      .i_pair_slot      (o_req_slot),
      .i_pair_prefix    (pair_prefix),
      .o_pair_hit       (pair_hit),
      .o_pair_node      (pair_node),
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
  logic                         accept;
  logic                         table_empty;
  logic                         ops_open;
  logic                         take_mark;
  logic                         mark_pending_r;
  logic                         pick;
  ctx_t                         pick_idx;
  role_e                        pick_role;
  line_t                        pick_line;
  walk_pos_t                    pick_pos;
  logic       [LEAF_FRAMES-1:0] park_pin_leaf;
  logic       [ INT_FRAMES-1:0] park_pin_int;
  logic       [LEAF_FRAMES-1:0] pipe_pin_leaf;
  logic       [ INT_FRAMES-1:0] pipe_pin_int;
  logic                         log_space;
  logic                         log_sent;

  // Fields of the deciding step
  dec_kind_e                    x_kind;
  ent_t                         x_ent;
  epoch_t                       x_epoch;
  claim_tag_t                   x_tag;
  logic       [            1:0] x_mask;
  logic                         x_has_sib;
  logic                         x_dec_known;
  logic                         x_dec_logged;
  ctx_t                         x_sib;
  logic                         x_wait;
  logic                         x_refused;
  logic                         x_leaf_dec;
  logic                         x_scan;
  scan_ans_t                    x_scan_ans;

  // Step results
  logic                         pipe_empty;
  logic                         x_valid;
  ctx_t                         x_idx;
  logic                         x_prev;
  walk_pos_t                    x_park_pos;
  line_t                        x_park_line;
  logic       [     FILL_W-1:0] x_park_tag;
  logic       [            5:0] x_park_frame;
  logic                         x_park;
  ctx_state_e                   x_park_state;
  logic                         x_pinned;
  logic                         x_free;
  logic                         x_rel;
  logic                         x_fill;
  logic                         x_hit;
  logic                         x_log;
  logic                         x_claim;
  claim_rsp_e                   x_claim_code;
  mptr_t                        x_claim_ptr;
  logic                         x_fwd_done;
  logic                         x_fwd;
  mptr_t                        x_fwd_ptr;
  logic                         x_fwd_exhausted;
  logic                         x_dec;
  logic                         x_dec_log;
  logic                         x_next;

  typedef struct packed {
    log_req_t req;
    logic     sib;
    ctx_t     sib_idx;
  } log_ent_q_t;

  log_ent_q_t log_out;

  assign accept   = running && !mark_pending_r && i_cache_init_done;
  assign log_sent = o_log_valid && i_log_ready && log_out.sib;

  fj_trie_walk_ctx #(
      .REDO_EN(REDO_EN)
  ) u_ctx (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_start          (i_start),
      .i_accept         (accept),
      .i_op_valid       (i_op_valid),
      .o_op_ready       (o_op_ready),
      .i_op             (i_op),
      .i_pclaim_valid   (i_pclaim_valid),
      .o_pclaim_ready   (o_pclaim_ready),
      .i_pclaim_line    (i_pclaim_line),
      .i_pclaim_tag     (i_pclaim_tag),
      .i_scan_valid     (i_scan_valid),
      .o_scan_ready     (o_scan_ready),
      .i_scan           (i_scan),
      .i_fold_valid     (i_fold_valid),
      .o_fold_ready     (o_fold_ready),
      .i_fold           (i_fold),
      .i_fwd_open       (fwd_open),
      .i_prev_walk      (prev_walk),
      .i_abort          (i_abort),
      .i_prev_drop      (i_prev_drop),
      .o_take_op        (take_op),
      .o_take_mark      (take_mark),
      .o_table_empty    (table_empty),
      .o_ops_open       (ops_open),
      .i_wake_valid     (i_wake_valid),
      .i_wake_tag       (i_wake_tag),
      .i_wake_sector    (i_wake_sector),
      .i_wake_last      (i_wake_last),
      .i_log_space      (log_space),
      .i_leaf_room      (i_leaf_room),
      .i_int_room       (i_int_room),
      .i_alloc_valid    (i_alloc_valid),
      .i_alloc_exhausted(i_alloc_exhausted),
      .i_next           (x_next),
      .o_pick           (pick),
      .o_pick_idx       (pick_idx),
      .o_pick_role      (pick_role),
      .o_pick_line      (pick_line),
      .o_pick_pos       (pick_pos),
      .i_x_valid        (x_valid),
      .i_x_idx          (x_idx),
      .i_x_free         (x_free),
      .i_x_park         (x_park),
      .i_x_park_state   (x_park_state),
      .i_x_pos          (x_park_pos),
      .i_x_line         (x_park_line),
      .i_x_tag          (x_park_tag),
      .i_x_pinned       (x_pinned),
      .i_x_pin_int      (o_wr_int),
      .i_x_frame        (x_park_frame),
      .i_x_sector       (o_wr_sector),
      .i_x_leaf         (x_leaf_dec),
      .i_x_fwd_done     (x_fwd_done),
      .i_x_fwd          (x_fwd),
      .i_x_fwd_ptr      (x_fwd_ptr),
      .i_x_fwd_exhausted(x_fwd_exhausted),
      .i_x_dec          (x_dec),
      .i_x_dec_log      (x_dec_log),
      .o_x_kind         (x_kind),
      .o_x_ent          (x_ent),
      .o_x_epoch        (x_epoch),
      .o_x_tag          (x_tag),
      .o_x_mask         (x_mask),
      .o_x_has_sib      (x_has_sib),
      .o_x_dec          (x_dec_known),
      .o_x_dec_log      (x_dec_logged),
      .o_x_sib          (x_sib),
      .o_x_wait         (x_wait),
      .o_x_refused      (x_refused),
      .i_log_sent       (log_sent),
      .i_log_sib_idx    (log_out.sib_idx),
      .o_fwd_valid      (o_fwd_valid),
      .o_fwd_ent        (o_fwd_ent),
      .o_fwd            (o_fwd),
      .o_fwd_ptr        (o_fwd_ptr),
      .o_fwd_exhausted  (o_fwd_exhausted),
      .o_pin_leaf       (park_pin_leaf),
      .o_pin_int        (park_pin_int)
  );

  // ---------------------------------------------------------------------------
  // Walk pipeline
  // ---------------------------------------------------------------------------
  fj_trie_walk_pipe #(
      .REDO_EN(REDO_EN)
  ) u_pipe (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_start          (i_start),
      .i_pick           (pick),
      .i_pick_idx       (pick_idx),
      .i_pick_role      (pick_role),
      .i_pick_line      (pick_line),
      .i_pick_pos       (pick_pos),
      .i_lost           (lost),
      .i_enable         (i_enable),
      .i_prev_walk      (prev_walk),
      .i_cur_slot       (cur_slot),
      .i_prev_slot      (prev_slot),
      .i_log_space      (log_space),
      .o_req_valid      (o_req_valid),
      .o_req_int        (o_req_int),
      .o_req_slot       (o_req_slot),
      .o_req_key        (o_req_key),
      .o_req_node       (o_req_node),
      .o_req_sector     (o_req_sector),
      .o_req_install    (o_req_install),
      .o_req_new        (o_req_new),
      .o_req_l2         (o_req_l2),
      .o_req_l2_node    (o_req_l2_node),
      .o_req_l2_sector  (o_req_l2_sector),
      .o_req_burst      (o_req_burst),
      .i_rsp_status     (i_rsp_status),
      .i_rsp_frame      (i_rsp_frame),
      .i_rsp_node       (i_rsp_node),
      .i_rsp_tag        (i_rsp_tag),
      .i_rsp_data       (i_rsp_data),
      .i_rsp_double     (i_rsp_double),
      .i_rsp_l2         (i_rsp_l2),
      .i_wake_valid     (i_wake_valid),
      .i_wake_tag       (i_wake_tag),
      .i_x_stamp        (x_epoch.stamp),
      .i_x_has_sib      (x_has_sib),
      .i_x_dec          (x_dec_known),
      .i_x_dec_log      (x_dec_logged),
      .i_x_mask         (x_mask),
      .i_x_wait         (x_wait),
      .i_x_refuse       (x_refused || i_abort),
      .i_land_full      (i_land_full),
      .i_int_next       (int_next),
      .i_leaf_next      (leaf_next),
      .i_sc_hit         (sc_hit),
      .i_sc_node        (sc_node),
      .o_pair_prefix    (pair_prefix),
      .i_pair_hit       (pair_hit),
      .i_pair_node      (pair_node),
      .i_alloc_valid    (i_alloc_valid),
      .i_alloc_ptr      (i_alloc_ptr),
      .i_alloc_exhausted(i_alloc_exhausted),
      .o_alloc_take     (o_alloc_take),
      .o_empty          (pipe_empty),
      .o_x_valid        (x_valid),
      .o_x_idx          (x_idx),
      .o_x_line         (x_line_r),
      .o_x_slot         (x_slot),
      .o_x_prev         (x_prev),
      .o_next           (x_next),
      .o_next_node      (x_next_node),
      .o_park           (x_park),
      .o_park_state     (x_park_state),
      .o_park_pos       (x_park_pos),
      .o_park_line      (x_park_line),
      .o_park_tag       (x_park_tag),
      .o_park_frame     (x_park_frame),
      .o_pinned         (x_pinned),
      .o_free           (x_free),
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
      .o_dec_log        (x_dec_log),
      .o_leaf_dec       (x_leaf_dec),
      .o_scan           (x_scan),
      .o_scan_ans       (x_scan_ans),
      .o_wr_valid       (o_wr_valid),
      .o_wr_int         (o_wr_int),
      .o_wr_frame       (o_wr_frame),
      .o_wr_sector      (o_wr_sector),
      .o_wr_node        (o_wr_node),
      .o_wr_payload     (o_wr_payload),
      .o_pin_leaf       (pipe_pin_leaf),
      .o_pin_int        (pipe_pin_int)
  );

  assign x_prev_write = o_wr_valid && x_prev;
  assign o_pin_leaf   = park_pin_leaf | pipe_pin_leaf;
  assign o_pin_int    = park_pin_int | pipe_pin_int;

  // ---------------------------------------------------------------------------
  // Mark and log queue
  // ---------------------------------------------------------------------------
  logic mark_new_gen;

  assign mark_new_gen = gen_known && (mark_r.epoch.gen != cur_gen);

  // The recovery swap drops every frame, so no fill may still be landing
  assign mark_go = mark_pending_r && table_empty && pipe_empty && log_space &&
      (!mark_new_gen || (spare_ready && !(lost && i_fill_busy)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      mark_pending_r <= 1'b0;
    end else begin
      if (take_mark) begin
        mark_pending_r <= 1'b1;
        mark_r         <= i_op;
      end
      if (mark_go) mark_pending_r <= 1'b0;
    end
  end

  log_ent_q_t       log_in;
  logic             log_in_valid;
  logic       [2:0] log_count;

  always_comb begin
    log_in_valid = x_log || mark_go;
    log_in.sib = 1'b0;
    log_in.sib_idx = x_sib;
    log_in.req.fwd_ptr = '0;
    if (mark_go) begin
      log_in.req.kind  = DEC_MARK;
      log_in.req.ent   = mark_r.ent;
      log_in.req.line  = mark_r.line;
      log_in.req.epoch = mark_r.epoch;
      log_in.req.fwd   = 1'b0;
    end else begin
      log_in.req.kind  = x_kind;
      log_in.req.ent   = x_ent;
      log_in.req.line  = x_line_r;
      log_in.req.epoch = x_epoch;
      log_in.req.fwd   = x_has_sib;
      log_in.sib       = x_has_sib;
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
      o_rel_valid        <= x_valid && x_rel;
      o_rel_ent          <= x_ent;
      o_fill_valid       <= x_valid && x_fill;
      o_fill.line        <= x_line_r;
      o_fill.tag         <= x_epoch.gin[7:0];
      o_pclaim_rsp_valid <= REDO_EN && x_valid && (x_claim || x_scan);
      o_pclaim_rsp.rsp   <= x_claim_code;
      o_pclaim_rsp.ptr   <= x_claim_ptr;
      o_pclaim_rsp.tag   <= x_tag;
      if (x_scan) begin
        o_pclaim_rsp.rsp <= CLAIM_SCAN;
        o_pclaim_rsp.ptr <= mptr_t'(x_scan_ans);
      end
      o_cnt_trie_hit     <= x_valid && x_hit;
    end
  end

  assign o_idle = table_empty && pipe_empty && !mark_pending_r && (log_count == '0) &&
      !i_fill_busy && i_wb_idle && !i_flush_busy;

  // Walks that the write path waits for
  assign o_wp_walks = ops_open || mark_pending_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FJ_ASSERT
  logic log_hold_r;
  log_req_t log_prev_r;

  always_ff @(posedge i_clk) begin
    log_hold_r <= i_rst_n && o_log_valid && !i_log_ready;
    log_prev_r <= o_log;
  end

  a_log_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !log_hold_r || (o_log_valid && o_log == log_prev_r))
  else $error("fj_trie_walk: log request changed while stalled");

  a_mark_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(mark_go && !table_empty))
  else $error("fj_trie_walk: mark passed a non-empty walker");

  a_op_generation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(take_op && gen_known && i_op.epoch.gen != cur_gen))
  else $error("fj_trie_walk: operation of another generation before its mark");

  // The free list drops a pop in the cycle of its head reset
  a_abort_no_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_abort && o_alloc_take))
  else $error("fj_trie_walk: pointer taken in the cycle of a head reset");

  a_abort_no_fwd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !($past(
      i_abort
  ) && o_fwd_valid && o_fwd))
  else $error("fj_trie_walk: forward sent after a head reset");
`endif

endmodule
