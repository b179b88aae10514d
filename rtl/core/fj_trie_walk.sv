// =============================================================================
// fj_trie_walk.sv : trie operation table and walk engine
// =============================================================================

module fj_trie_walk
  import fj_cpr_pkg::*;
  import fj_trie_pkg::*;
#(
    parameter bit REDO_EN = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Only the metadata area fields are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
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

    input  logic       i_pclaim_valid,
    output logic       o_pclaim_ready,
    input  line_t      i_pclaim_line,
    output logic       o_pclaim_rsp_valid,
    output claim_rsp_t o_pclaim_rsp,
    input  logic       i_fwd_done,

    output logic  o_alloc_req,
    input  logic  i_alloc_valid,
    input  mptr_t i_alloc_ptr,
    input  logic  i_alloc_fail,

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

  localparam int unsigned OPS = 8;
  localparam int unsigned OP_W = $clog2(OPS);
  localparam int unsigned SHORT_W = 16;

  typedef enum logic [2:0] {
    LV_TAG,
    LV_ROOT,
    LV_L1,
    LV_L2,
    LV_LEAF
  } level_e;

  typedef enum logic [2:0] {
    T_FREE,
    T_READY,
    T_WAIT,
    T_CHAIN,
    T_RUN
  } op_state_e;

  typedef enum logic [2:0] {
    E_IDLE,
    E_REQ,
    E_RD,
    E_EXE,
    E_ALLOC
  } eng_state_e;

  // ---------------------------------------------------------------------------
  // Slot roles and configuration
  // ---------------------------------------------------------------------------
  pa_t                     slot_base_r     [BUILD_SLOTS];
  pa_t                     leaf_base_r     [BUILD_SLOTS];
  logic  [           23:0] slot_pages_r;
  node_t                   int_nodes_r;
  // Pool bound for the allocator assertion
  /* verilator lint_off UNUSEDSIGNAL */
  node_t                   leaf_limit_r;
  /* verilator lint_on UNUSEDSIGNAL */
  slot_t                   cur_slot_r;
  slot_t                   prev_slot_r;
  slot_t                   spare_slot_r;
  logic                    prev_used_r;
  logic                    spare_ready_r;
  logic                    fwd_open_r;
  logic                    running_r;
  logic                    starting_r;
  logic  [            1:0] start_step_r;
  logic                    fmt_pending_r;
  logic                    fmt_for_start_r;
  slot_t                   fmt_slot_r;
  gen_t                    cur_gen_r;
  logic                    gen_known_r;
  logic                    lost_r;
  logic  [BUILD_SLOTS-1:0] flush_mask_r;
  node_t                   int_next_r      [BUILD_SLOTS];
  node_t                   leaf_next_r     [BUILD_SLOTS];
  logic                    prev_valid;

  assign prev_valid = REDO_EN && prev_used_r;

  // ---------------------------------------------------------------------------
  // Operation table
  // ---------------------------------------------------------------------------
  op_state_e                t_state_r    [OPS];
  logic       [    OPS-1:0] t_claim_r;
  dec_kind_e                t_kind_r     [OPS];
  ent_t                     t_ent_r      [OPS];
  line_t                    t_line_r     [OPS];
  epoch_t                   t_epoch_r    [OPS];
  logic       [    OPS-1:0] t_prev_r;
  level_e                   t_level_r    [OPS];
  node_t                    t_node_r     [OPS];
  logic       [    OPS-1:0] t_new_r;
  logic       [ FILL_W-1:0] t_tag_r      [OPS];
  logic       [    OPS-1:0] t_pinned_r;
  logic       [    OPS-1:0] t_pin_int_r;
  logic       [        5:0] t_pin_frame_r[OPS];
  logic       [   OP_W-1:0] t_chain_r    [OPS];
  logic       [    OPS-1:0] t_succ_r;

  // ---------------------------------------------------------------------------
  // Engine registers
  // ---------------------------------------------------------------------------
  eng_state_e               e_state_r;
  logic       [   OP_W-1:0] e_idx_r;
  logic                     e_claim_r;
  dec_kind_e                e_kind_r;
  ent_t                     e_ent_r;
  line_t                    e_line_r;
  epoch_t                   e_epoch_r;
  logic                     e_prev_r;
  level_e                   e_level_r;
  node_t                    e_node_r;
  logic                     e_new_r;
  cache_rsp_e               x_status_r;
  logic       [        5:0] x_frame_r;
  node_t                    x_node_r;
  logic       [ FILL_W-1:0] x_tag_r;
  logic       [       95:0] x_data_r;
  logic                     x_double_r;
  logic                     x_woke_r;

  // Shortcut from the upper address bits to the level-2 node
  logic                     sc_valid_r;
  slot_t                    sc_slot_r;
  logic       [SHORT_W-1:0] sc_prefix_r;
  node_t                    sc_node_r;

  // ---------------------------------------------------------------------------
  // Engine decode
  // ---------------------------------------------------------------------------
  slot_t                    e_slot;
  logic       [        7:0] e_index;
  logic                     e_int_level;
  leaf_ent_t                x_leaf;
  node_t                    x_child;
  logic                     x_logged;
  logic                     x_woke;
  logic                     sc_hit;

  assign e_slot      = e_prev_r ? prev_slot_r : cur_slot_r;
  assign e_int_level = (e_level_r == LV_ROOT) || (e_level_r == LV_L1) || (e_level_r == LV_L2);
  assign x_leaf      = e_line_r[0] ? x_data_r[95:48] : x_data_r[47:0];
  assign x_logged    = x_leaf.valid && !x_leaf.folded && (x_leaf.stamp == e_epoch_r.stamp);
  assign x_woke      = x_woke_r || (i_wake_valid && (i_wake_tag == x_tag_r));
  assign sc_hit      = sc_valid_r && (sc_slot_r == e_slot) && (sc_prefix_r == e_line_r[29:14]);

  always_comb begin
    unique case (e_level_r)
      LV_ROOT: e_index = e_line_r[29:22];
      LV_L1:   e_index = e_line_r[21:14];
      default: e_index = e_line_r[13:6];
    endcase
  end

  assign x_child = x_data_r[e_index[1:0]*24+:24];

  // ---------------------------------------------------------------------------
  // Cache request
  // ---------------------------------------------------------------------------
  logic answer_off;

  // Lost or disabled tracking answers at once without touching the trie
  assign answer_off    = (e_state_r == E_REQ) && (lost_r || !i_enable);

  assign o_req_valid   = (e_state_r == E_REQ) && !answer_off;
  assign o_req_int     = e_int_level;
  assign o_req_slot    = e_slot;
  assign o_req_key     = e_int_level ? e_node_r : line_page(e_line_r);
  assign o_req_node    = e_node_r;
  assign o_req_sector  = e_int_level ? e_index[7:2] : {1'b0, e_line_r[5:1]};
  assign o_req_install = (e_level_r != LV_TAG);
  assign o_req_new     = e_new_r;

  // ---------------------------------------------------------------------------
  // Engine actions
  // ---------------------------------------------------------------------------
  logic              act_park;
  logic              act_park_wait;
  logic              act_next;
  level_e            next_level;
  node_t             next_node;
  logic              next_new;
  logic              next_prev;
  logic              act_retire;
  logic              act_alloc;
  logic              act_stall;
  logic              alloc_int;
  logic              alloc_leaf;
  logic              sc_set;
  logic              rel_set;
  logic              fill_set;
  logic              hit_set;
  logic              log_push;
  logic              log_fwd;
  mptr_t             log_ptr;
  logic              claim_set;
  claim_rsp_e        claim_code;
  mptr_t             claim_ptr;
  logic              log_space;
  leaf_ent_t         new_leaf;
  logic       [95:0] new_int;
  node_t             new_child;

  always_comb begin
    new_child = (e_level_r == LV_L2) ? leaf_next_r[e_slot] : int_next_r[e_slot];
    new_int = x_data_r;
    new_int[e_index[1:0]*24+:24] = new_child;
    new_leaf = x_leaf;
    if (e_prev_r) begin
      new_leaf.ptr = i_alloc_ptr;
    end else begin
      new_leaf.valid  = 1'b1;
      new_leaf.folded = 1'b0;
      new_leaf.stamp  = e_epoch_r.stamp;
    end
    new_leaf.rsvd = '0;
  end

  always_comb begin
    act_park = 1'b0;
    act_park_wait = 1'b0;
    act_next = 1'b0;
    next_level = e_level_r;
    next_node = e_node_r;
    next_new = 1'b0;
    next_prev = e_prev_r;
    act_retire = 1'b0;
    act_alloc = 1'b0;
    act_stall = 1'b0;
    alloc_int = 1'b0;
    alloc_leaf = 1'b0;
    sc_set = 1'b0;
    rel_set = 1'b0;
    fill_set = 1'b0;
    hit_set = 1'b0;
    log_push = 1'b0;
    log_fwd = 1'b0;
    log_ptr = '0;
    claim_set = 1'b0;
    claim_code = CLAIM_SKIP;
    claim_ptr = '0;
    o_wr_valid = 1'b0;
    o_wr_int = e_int_level;
    o_wr_frame = x_frame_r;
    o_wr_sector = e_int_level ? e_index[7:2] : {1'b0, e_line_r[5:1]};
    o_wr_node = e_int_level ? e_node_r : x_node_r;
    o_wr_payload  = e_int_level ? new_int :
        (e_line_r[0] ? {new_leaf, x_data_r[47:0]} : {x_data_r[95:48], new_leaf});

    unique case (e_state_r)
      E_REQ: begin
        if (answer_off) begin
          act_retire = 1'b1;
          claim_set  = e_claim_r;
          claim_code = CLAIM_FAIL;
          rel_set    = !e_claim_r;
        end
      end

      // A tag miss needs no data, so the walk starts from the next cycle
      E_RD: begin
        if (i_rsp_status == RSP_MISS) begin
          act_next   = 1'b1;
          next_level = level_e'(sc_hit ? LV_L2 : LV_ROOT);
          next_node  = sc_hit ? sc_node_r : '0;
        end
      end

      E_EXE: begin
        if (lost_r || !i_enable) begin
          act_retire = 1'b1;
          claim_set  = e_claim_r;
          claim_code = CLAIM_FAIL;
          rel_set    = !e_claim_r;
        end else if (x_status_r == RSP_BUSY || x_double_r) begin
          act_park = 1'b1;
        end else if (x_status_r == RSP_WAIT) begin
          act_park      = 1'b1;
          act_park_wait = !x_woke;
        end else if (e_int_level) begin
          act_next = 1'b1;
          unique case (e_level_r)
            LV_ROOT: next_level = LV_L1;
            LV_L1:   next_level = LV_L2;
            default: next_level = LV_LEAF;
          endcase
          sc_set = (e_level_r == LV_L1);
          if (x_child != '0) begin
            next_node = x_child;
          end else if (e_prev_r) begin
            // No path in the previous trie, so the line was never stamped there
            act_next   = 1'b0;
            sc_set     = 1'b0;
            act_stall  = !e_claim_r && !log_space;
            act_retire = !act_stall;
            log_push   = !e_claim_r && !act_stall;
            claim_set  = e_claim_r;
          end else begin
            next_node  = new_child;
            next_new   = 1'b1;
            o_wr_valid = 1'b1;
            alloc_int  = (e_level_r != LV_L2);
            alloc_leaf = (e_level_r == LV_L2);
          end
        end else if (!e_prev_r) begin
          if (x_logged) begin
            act_retire = 1'b1;
            rel_set    = 1'b1;
            fill_set   = 1'b1;
            hit_set    = 1'b1;
          end else if (i_abort) begin
            act_retire = 1'b1;
            rel_set    = 1'b1;
            fill_set   = 1'b1;
            o_wr_valid = 1'b1;
          end else if (REDO_EN && fwd_open_r && prev_valid) begin
            act_next   = 1'b1;
            next_prev  = 1'b1;
            next_level = LV_TAG;
            next_node  = '0;
            fill_set   = 1'b1;
            o_wr_valid = 1'b1;
          end else if (log_space) begin
            act_retire = 1'b1;
            fill_set   = 1'b1;
            log_push   = 1'b1;
            o_wr_valid = 1'b1;
          end else begin
            act_stall = 1'b1;
          end
        end else if (!e_claim_r && !log_space) begin
          act_stall = 1'b1;
        end else if (x_leaf.valid && x_leaf.ptr == '0) begin
          act_alloc = 1'b1;
        end else begin
          act_retire = 1'b1;
          log_push   = !e_claim_r;
          claim_set  = e_claim_r;
        end
      end

      E_ALLOC: begin
        if ((i_alloc_valid || i_alloc_fail) && (lost_r || !i_enable)) begin
          act_retire = 1'b1;
          claim_set  = e_claim_r;
          claim_code = CLAIM_FAIL;
          rel_set    = !e_claim_r;
        end else if (i_alloc_valid || i_alloc_fail) begin
          act_retire = 1'b1;
          log_push   = !e_claim_r;
          log_fwd    = i_alloc_valid;
          log_ptr    = i_alloc_valid ? i_alloc_ptr : '0;
          claim_set  = e_claim_r;
          claim_code = claim_rsp_e'(i_alloc_valid ? CLAIM_ALLOC : CLAIM_FAIL);
          claim_ptr  = log_ptr;
          o_wr_valid = i_alloc_valid;
        end
      end

      default: ;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Input acceptance
  // ---------------------------------------------------------------------------
  logic                table_empty;
  logic     [ OPS-1:0] free_vec;
  logic     [OP_W-1:0] free_idx;
  logic                accept_ok;
  logic                take_op;
  logic                take_mark;
  logic                take_claim;
  logic                claim_open;
  line_t               new_line;
  logic     [ OPS-1:0] chain_vec;
  logic     [OP_W-1:0] chain_idx;
  logic                mark_pending_r;
  // The kind of a held mark is known
  /* verilator lint_off UNUSEDSIGNAL */
  dec_req_t            mark_r;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    free_idx  = '0;
    chain_idx = '0;
    for (int i = OPS - 1; i >= 0; i--) begin
      free_vec[i] = (t_state_r[i] == T_FREE);
      chain_vec[i] = (t_state_r[i] != T_FREE) && !t_succ_r[i] &&
          (line_page(t_line_r[i]) == line_page(new_line)) && !(act_retire && e_idx_r == OP_W'(i));
      if (free_vec[i]) free_idx = OP_W'(i);
      if (chain_vec[i]) chain_idx = OP_W'(i);
    end
  end

  assign table_empty = (free_vec == '1);
  assign accept_ok   = running_r && !starting_r && !mark_pending_r && (free_vec != '0) &&
      i_cache_init_done;

  // Claim answers carry no tag, so one claim at a time keeps them in order
  assign claim_open = (t_claim_r & ~free_vec) != '0;
  assign o_pclaim_ready = REDO_EN && accept_ok && !claim_open;
  assign o_op_ready = accept_ok && !(o_pclaim_ready && i_pclaim_valid);
  assign take_claim = o_pclaim_ready && i_pclaim_valid;
  assign take_op = i_op_valid && o_op_ready && (i_op.kind != DEC_MARK);
  assign take_mark = i_op_valid && o_op_ready && (i_op.kind == DEC_MARK);
  assign new_line = take_claim ? i_pclaim_line : i_op.line;

  logic e_leaves;

  assign e_leaves = act_park || act_retire;

  // ---------------------------------------------------------------------------
  // Engine selection
  // ---------------------------------------------------------------------------
  logic [ OPS-1:0] ready_vec;
  logic [OP_W-1:0] pick_idx;
  logic            pick;

  // A chained operation may start in the cycle its predecessor retires,
  // because the predecessor's last write lands at that same edge.
  always_comb begin
    for (int unsigned i = 0; i < OPS; i++) begin
      ready_vec[i] = (t_state_r[i] == T_READY) ||
          (act_retire && t_state_r[i] == T_CHAIN && t_chain_r[i] == e_idx_r);
    end
  end

  // The next operation is taken in the cycle the current one leaves
  assign pick = ((e_state_r == E_IDLE) || e_leaves) && (ready_vec != '0);

  // Only the index of the grant is used
  /* verilator lint_off PINCONNECTEMPTY */
  fj_rr_arb #(
      .N(OPS)
  ) u_pick (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (ready_vec),
      .i_take     (pick),
      .o_grant    (),
      .o_grant_idx(pick_idx)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // Mark and role swap
  // ---------------------------------------------------------------------------
  logic mark_go;
  logic mark_new_gen;
  logic swap;

  assign mark_new_gen = gen_known_r && (mark_r.epoch.gen != cur_gen_r) && !lost_r;
  assign mark_go = mark_pending_r && table_empty && (e_state_r == E_IDLE) && log_space &&
      (!mark_new_gen || spare_ready_r);
  assign swap = mark_go && mark_new_gen;

  // ---------------------------------------------------------------------------
  // Log queue
  // ---------------------------------------------------------------------------
  log_req_t log_in;
  logic     log_in_valid;

  always_comb begin
    log_in_valid = log_push || mark_go;
    if (mark_go) begin
      log_in.kind    = DEC_MARK;
      log_in.ent     = mark_r.ent;
      log_in.line    = mark_r.line;
      log_in.epoch   = mark_r.epoch;
      log_in.fwd     = 1'b0;
      log_in.fwd_ptr = '0;
    end else begin
      log_in.kind    = e_kind_r;
      log_in.ent     = e_ent_r;
      log_in.line    = e_line_r;
      log_in.epoch   = e_epoch_r;
      log_in.fwd     = log_fwd;
      log_in.fwd_ptr = log_ptr;
    end
  end

  logic [2:0] log_count;

  fj_fifo #(
      .WIDTH($bits(log_req_t)),
      .DEPTH(4)
  ) u_log_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(log_in_valid),
      .o_ready(log_space),
      .i_data (log_in),
      .o_valid(o_log_valid),
      .i_ready(i_log_ready),
      .o_data (o_log),
      .o_count(log_count)
  );

  // ---------------------------------------------------------------------------
  // Table and engine update
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      for (int unsigned i = 0; i < OPS; i++) t_state_r[i] <= T_FREE;
      t_succ_r       <= '0;
      t_pinned_r     <= '0;
      e_state_r      <= E_IDLE;
      mark_pending_r <= 1'b0;
    end else begin
      // Wake from a landed fill
      for (int unsigned i = 0; i < OPS; i++) begin
        if (i_wake_valid && t_state_r[i] == T_WAIT && t_tag_r[i] == i_wake_tag) begin
          t_state_r[i] <= T_READY;
        end
      end

      // Accept
      if (take_op || take_claim) begin
        t_state_r[free_idx] <= op_state_e'((chain_vec != '0) ? T_CHAIN : T_READY);
        t_chain_r[free_idx] <= chain_idx;
        t_succ_r[free_idx]  <= 1'b0;
        t_claim_r[free_idx] <= take_claim;
        t_kind_r[free_idx]  <= dec_kind_e'(take_claim ? DEC_WRITE : i_op.kind);
        t_ent_r[free_idx]   <= take_claim ? '0 : i_op.ent;
        t_line_r[free_idx]  <= new_line;
        t_epoch_r[free_idx] <= take_claim ? '0 : i_op.epoch;
        t_prev_r[free_idx]  <= take_claim;
        t_level_r[free_idx] <= LV_TAG;
        t_node_r[free_idx]  <= '0;
        t_new_r[free_idx]   <= 1'b0;
        if (chain_vec != '0) t_succ_r[chain_idx] <= 1'b1;
      end
      if (take_mark) begin
        mark_pending_r <= 1'b1;
        mark_r         <= i_op;
      end
      if (mark_go) mark_pending_r <= 1'b0;

      // Step
      unique case (e_state_r)
        E_REQ:   e_state_r <= eng_state_e'(answer_off ? E_IDLE : E_RD);
        E_RD: begin
          x_status_r <= i_rsp_status;
          x_frame_r  <= i_rsp_frame;
          x_node_r   <= i_rsp_node;
          x_tag_r    <= i_rsp_tag;
          x_data_r   <= i_rsp_data;
          x_double_r <= i_rsp_double;
          x_woke_r   <= i_wake_valid && (i_wake_tag == i_rsp_tag);
          e_state_r  <= eng_state_e'(act_next ? E_REQ : E_EXE);
        end
        E_EXE: begin
          if (act_alloc) e_state_r <= E_ALLOC;
          else if (act_next) e_state_r <= E_REQ;
          else if (e_leaves) e_state_r <= E_IDLE;
        end
        E_ALLOC: if (act_retire) e_state_r <= E_IDLE;
        default: ;
      endcase

      if (act_next) begin
        e_level_r <= next_level;
        e_node_r  <= next_node;
        e_new_r   <= next_new;
        e_prev_r  <= next_prev;
      end

      // Park
      if (act_park) begin
        t_state_r[e_idx_r]     <= op_state_e'(act_park_wait ? T_WAIT : T_READY);
        t_prev_r[e_idx_r]      <= e_prev_r;
        t_level_r[e_idx_r]     <= e_level_r;
        t_node_r[e_idx_r]      <= e_node_r;
        t_new_r[e_idx_r]       <= e_new_r;
        t_tag_r[e_idx_r]       <= x_tag_r;
        t_pinned_r[e_idx_r]    <= (x_status_r == RSP_WAIT);
        t_pin_int_r[e_idx_r]   <= e_int_level;
        t_pin_frame_r[e_idx_r] <= x_frame_r;
      end

      // Retire and release the next operation on the same page
      if (act_retire) begin
        t_state_r[e_idx_r] <= T_FREE;
        for (int unsigned i = 0; i < OPS; i++) begin
          if (t_state_r[i] == T_CHAIN && t_chain_r[i] == e_idx_r) t_state_r[i] <= T_READY;
        end
      end

      // Select
      if (pick) begin
        t_state_r[pick_idx]  <= T_RUN;
        t_pinned_r[pick_idx] <= 1'b0;
        e_state_r            <= E_REQ;
        e_idx_r              <= pick_idx;
        e_claim_r            <= t_claim_r[pick_idx];
        e_kind_r             <= t_kind_r[pick_idx];
        e_ent_r              <= t_ent_r[pick_idx];
        e_line_r             <= t_line_r[pick_idx];
        e_epoch_r            <= t_epoch_r[pick_idx];
        e_prev_r             <= t_prev_r[pick_idx];
        e_level_r            <= t_level_r[pick_idx];
        e_node_r             <= t_node_r[pick_idx];
        e_new_r              <= t_new_r[pick_idx];
      end
    end
  end

  // Pins of parked operations
  always_comb begin
    o_pin_leaf = '0;
    o_pin_int  = '0;
    for (int unsigned i = 0; i < OPS; i++) begin
      if (t_pinned_r[i] && t_pin_int_r[i]) o_pin_int[t_pin_frame_r[i]] = 1'b1;
      if (t_pinned_r[i] && !t_pin_int_r[i]) o_pin_leaf[t_pin_frame_r[i][4:0]] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Allocators, shortcut and roles
  // ---------------------------------------------------------------------------
  logic                   fmt_start;
  logic [BUILD_SLOTS-1:0] fmt_start_mask;
  logic                   fwd_close;
  pa_t                    meta_base;
  pa_t                    slot_bytes;
  pa_t                    int_bytes;

  assign meta_base  = {i_cfg.meta_base, 12'h0};
  assign slot_bytes = PA_W'({i_cfg.meta_slot_pages, 12'h0});
  assign int_bytes  = PA_W'({i_cfg.meta_int_nodes, 10'h0});

  // Close only an open window, because the copier done input is a level and
  // is tied high without a copier. Otherwise the previous slot is flushed in
  // every cycle and the walker never reports idle.
  assign fwd_close  = REDO_EN && i_fwd_done && fwd_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_pages_r    <= '0;
      int_nodes_r     <= '0;
      leaf_limit_r    <= '0;
      cur_slot_r      <= 2'd0;
      prev_slot_r     <= 2'd2;
      spare_slot_r    <= 2'd1;
      prev_used_r     <= 1'b0;
      spare_ready_r   <= 1'b0;
      fwd_open_r      <= 1'b0;
      running_r       <= 1'b0;
      starting_r      <= 1'b0;
      start_step_r    <= '0;
      fmt_pending_r   <= 1'b0;
      fmt_for_start_r <= 1'b0;
      fmt_slot_r      <= '0;
      cur_gen_r       <= '0;
      gen_known_r     <= 1'b0;
      flush_mask_r    <= '0;
      for (int unsigned s = 0; s < BUILD_SLOTS; s++) begin
        slot_base_r[s] <= '0;
        leaf_base_r[s] <= '0;
        int_next_r[s]  <= '0;
        leaf_next_r[s] <= '0;
      end
      sc_valid_r   <= 1'b0;
      sc_slot_r    <= '0;
      sc_prefix_r  <= '0;
      sc_node_r    <= '0;
      o_start_done <= 1'b0;
    end else begin
      o_start_done <= 1'b0;

      // Node allocation
      if (alloc_int) int_next_r[e_slot] <= int_next_r[e_slot] + 1'b1;
      if (alloc_leaf) leaf_next_r[e_slot] <= leaf_next_r[e_slot] + 1'b1;
      if (sc_set) begin
        sc_valid_r  <= 1'b1;
        sc_slot_r   <= e_slot;
        sc_prefix_r <= e_line_r[29:14];
        sc_node_r   <= next_node;
      end

      // First generation seen after a start
      if (take_op && !gen_known_r) begin
        gen_known_r <= 1'b1;
        cur_gen_r   <= i_op.epoch.gen;
      end
      if (mark_go) begin
        gen_known_r <= 1'b1;
        cur_gen_r   <= mark_r.epoch.gen;
      end

      // Role swap at the first mark of a new generation
      if (swap) begin
        prev_slot_r  <= cur_slot_r;
        cur_slot_r   <= spare_slot_r;
        spare_slot_r <= prev_slot_r;
        prev_used_r  <= 1'b1;
        fwd_open_r   <= REDO_EN;
        if (REDO_EN) flush_mask_r[cur_slot_r] <= 1'b1;
        if (prev_used_r) begin
          spare_ready_r <= 1'b0;
          fmt_pending_r <= 1'b1;
          fmt_slot_r    <= prev_slot_r;
        end
      end
      if (fwd_close) begin
        fwd_open_r <= 1'b0;
        if (prev_used_r) flush_mask_r[prev_slot_r] <= 1'b1;
      end
      if (flush_mask_r != '0 && !i_flush_busy && !swap && !fwd_close) flush_mask_r <= '0;

      // Formatting
      if (fmt_start) begin
        fmt_pending_r <= 1'b0;
        fmt_for_start_r <= starting_r;
        int_next_r[fmt_slot_r] <= node_t'(1);
        leaf_next_r[fmt_slot_r] <= node_t'(1);
        if (sc_slot_r == fmt_slot_r) sc_valid_r <= 1'b0;
      end
      if (i_fmt_done) begin
        if (fmt_for_start_r) begin
          start_step_r <= start_step_r + 1'b1;
          if (start_step_r == 2'd2) begin
            starting_r    <= 1'b0;
            running_r     <= 1'b1;
            spare_ready_r <= 1'b1;
            o_start_done  <= 1'b1;
          end else begin
            fmt_pending_r <= 1'b1;
            fmt_slot_r    <= fmt_slot_r + 1'b1;
          end
        end else if (!starting_r) begin
          spare_ready_r <= 1'b1;
        end
      end

      // Start: every slot is formatted in turn
      if (i_start) begin
        slot_base_r[0] <= meta_base;
        slot_base_r[1] <= meta_base + slot_bytes;
        slot_base_r[2] <= meta_base + (slot_bytes << 1);
        leaf_base_r[0] <= meta_base + int_bytes;
        leaf_base_r[1] <= meta_base + slot_bytes + int_bytes;
        leaf_base_r[2] <= meta_base + (slot_bytes << 1) + int_bytes;
        slot_pages_r   <= i_cfg.meta_slot_pages;
        int_nodes_r    <= i_cfg.meta_int_nodes;
        leaf_limit_r   <= {i_cfg.meta_slot_pages[20:0], 3'h0} - {i_cfg.meta_int_nodes[22:0], 1'b0};
        cur_slot_r     <= 2'd0;
        spare_slot_r   <= 2'd1;
        prev_slot_r    <= 2'd2;
        prev_used_r    <= 1'b0;
        spare_ready_r  <= 1'b0;
        fwd_open_r     <= 1'b0;
        running_r      <= 1'b0;
        starting_r     <= 1'b1;
        start_step_r   <= '0;
        fmt_pending_r  <= 1'b1;
        fmt_slot_r     <= 2'd0;
        gen_known_r    <= 1'b0;
        flush_mask_r   <= '0;
        sc_valid_r     <= 1'b0;
      end
    end
  end

  // The formatter may still be busy with a background slot when a start
  // arrives, so the first job of the start waits for it.
  assign fmt_start = fmt_pending_r && !i_fmt_busy && !i_start;

  always_comb begin
    fmt_start_mask = '0;
    fmt_start_mask[fmt_slot_r] = fmt_start;
  end

  assign o_fmt_go = fmt_start;
  assign o_fmt_base = slot_base_r[fmt_slot_r];
  assign o_fmt_pages = slot_pages_r;
  assign o_fmt_int_nodes = int_nodes_r;
  assign o_inv_all = i_start;
  assign o_inv_mask = fmt_start_mask | ((swap && !REDO_EN) ? (BUILD_SLOTS'(1) << cur_slot_r) : '0);
  assign o_flush_mask = flush_mask_r;
  always_comb begin
    for (int unsigned s = 0; s < BUILD_SLOTS; s++) begin
      o_leaf_base[s] = leaf_base_r[s];
      o_int_base[s]  = slot_base_r[s];
    end
  end
  assign o_slot_ready = running_r && (spare_ready_r || lost_r);

  // ---------------------------------------------------------------------------
  // Lost trie
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lost_r      <= 1'b0;
      o_trie_lost <= 1'b0;
      o_lost_addr <= '0;
    end else begin
      o_trie_lost <= 1'b0;
      if (i_start) begin
        lost_r <= 1'b0;
      end else if (!lost_r && (i_cache_lost || i_fmt_err)) begin
        lost_r      <= 1'b1;
        o_trie_lost <= 1'b1;
        o_lost_addr <= i_cache_lost ? i_cache_lost_addr : i_fmt_err_addr;
      end
    end
  end

  assign o_lost_state = lost_r;

  // ---------------------------------------------------------------------------
  // Answers
  // ---------------------------------------------------------------------------
  logic alloc_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rel_valid        <= 1'b0;
      o_rel_ent          <= '0;
      o_fill_valid       <= 1'b0;
      o_fill             <= '0;
      o_pclaim_rsp_valid <= 1'b0;
      o_pclaim_rsp       <= '0;
      o_cnt_trie_hit     <= 1'b0;
      o_alloc_req        <= 1'b0;
      alloc_wait_r       <= 1'b0;
    end else begin
      o_rel_valid        <= rel_set;
      o_rel_ent          <= e_ent_r;
      o_fill_valid       <= fill_set;
      o_fill.line        <= e_line_r;
      o_fill.tag         <= e_epoch_r.gin[7:0];
      o_pclaim_rsp_valid <= claim_set;
      o_pclaim_rsp.rsp   <= claim_code;
      o_pclaim_rsp.ptr   <= claim_ptr;
      o_cnt_trie_hit     <= hit_set;
      o_alloc_req        <= REDO_EN && act_alloc;
      if (act_alloc) alloc_wait_r <= 1'b1;
      else if (i_alloc_valid || i_alloc_fail) alloc_wait_r <= 1'b0;
    end
  end

  assign o_idle = table_empty && (e_state_r == E_IDLE) && !mark_pending_r && (log_count == '0) &&
      !i_fill_busy && i_wb_idle && (flush_mask_r == '0) && !alloc_wait_r;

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
      (act_retire == (rel_set || (log_push && !e_claim_r) || claim_set)) &&
      !(rel_set && log_push) && !(claim_set && (rel_set || log_push)))
  else $error("fj_trie_walk: an operation left without exactly one answer");

  a_mark_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(mark_go && (!table_empty || e_state_r != E_IDLE)))
  else $error("fj_trie_walk: mark passed a non-empty walker");

  a_int_pool :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(alloc_int && int_next_r[e_slot] >= int_nodes_r))
  else $error("fj_trie_walk: interior pool overflow");

  a_leaf_pool :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(alloc_leaf && leaf_next_r[e_slot] >= leaf_limit_r))
  else $error("fj_trie_walk: leaf pool overflow");

  a_op_generation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(take_op && gen_known_r && i_op.epoch.gen != cur_gen_r))
  else $error("fj_trie_walk: operation of another generation before its mark");

  a_alloc_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !((i_alloc_valid || i_alloc_fail) && !alloc_wait_r))
  else $error("fj_trie_walk: allocation answer with no request");

  a_format_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_fmt_go && i_fmt_busy))
  else $error("fj_trie_walk: format started while the formatter is busy");
`endif

endmodule
