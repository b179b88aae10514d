// =============================================================================
// fj_trie_walk_ctx.sv : walk context table and engine selection
// =============================================================================

module fj_trie_walk_ctx
  import fj_cpr_pkg::*;
  import fj_trie_pkg::*;
#(
    parameter bit REDO_EN = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_start,

    input  logic       i_accept,
    input  logic       i_op_valid,
    output logic       o_op_ready,
    input  dec_req_t   i_op,
    input  logic       i_pclaim_valid,
    output logic       o_pclaim_ready,
    input  line_t      i_pclaim_line,
    input  claim_tag_t i_pclaim_tag,
    input  logic       i_scan_valid,
    output logic       o_scan_ready,
    input  scan_req_t  i_scan,
    input  logic       i_fold_valid,
    output logic       o_fold_ready,
    input  fold_req_t  i_fold,
    input  logic       i_fwd_open,
    input  logic       i_prev_walk,
    input  logic       i_abort,
    // Checked by an assertion only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic       i_prev_drop,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       o_take_op,
    output logic       o_take_mark,
    output logic       o_table_empty,
    output logic       o_ops_open,

    input logic              i_wake_valid,
    input logic [FILL_W-1:0] i_wake_tag,
    input logic [       5:0] i_wake_sector,
    input logic              i_wake_last,
    input logic              i_log_space,
    input logic              i_leaf_room,
    input logic              i_int_room,
    input logic              i_alloc_valid,
    input logic              i_alloc_exhausted,

    input  logic      i_next,
    output logic      o_pick,
    output ctx_t      o_pick_idx,
    output role_e     o_pick_role,
    output line_t     o_pick_line,
    output walk_pos_t o_pick_pos,

    input logic                    i_x_valid,
    input ctx_t                    i_x_idx,
    input logic                    i_x_free,
    input logic                    i_x_park,
    input ctx_state_e              i_x_park_state,
    input walk_pos_t               i_x_pos,
    input line_t                   i_x_line,
    input logic       [FILL_W-1:0] i_x_tag,
    input logic                    i_x_pinned,
    input logic                    i_x_pin_int,
    input logic       [       5:0] i_x_frame,
    input logic       [       5:0] i_x_sector,
    // Checked by an assertion only
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                    i_x_leaf,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                    i_x_fwd_done,
    input logic                    i_x_fwd,
    input mptr_t                   i_x_fwd_ptr,
    input logic                    i_x_fwd_exhausted,
    input logic                    i_x_dec,
    input logic                    i_x_dec_log,

    output dec_kind_e        o_x_kind,
    output ent_t             o_x_ent,
    output epoch_t           o_x_epoch,
    output claim_tag_t       o_x_tag,
    output logic       [1:0] o_x_mask,
    output logic             o_x_has_sib,
    output logic             o_x_dec,
    output logic             o_x_dec_log,
    output ctx_t             o_x_sib,
    output logic             o_x_wait,
    output logic             o_x_refused,

    input logic i_log_sent,
    input ctx_t i_log_sib_idx,

    output logic  o_fwd_valid,
    output ent_t  o_fwd_ent,
    output logic  o_fwd,
    output mptr_t o_fwd_ptr,
    output logic  o_fwd_exhausted,

    output logic [LEAF_FRAMES-1:0] o_pin_leaf,
    output logic [ INT_FRAMES-1:0] o_pin_int
);

  // ---------------------------------------------------------------------------
  // Context table
  // ---------------------------------------------------------------------------
  ctx_state_e               c_state_r     [CTX];
  role_e                    c_role_r      [CTX];
  dec_kind_e                c_kind_r      [CTX];
  ent_t                     c_ent_r       [CTX];
  line_t                    c_line_r      [CTX];
  epoch_t                   c_epoch_r     [CTX];
  claim_tag_t               c_tag_r       [CTX];
  logic        [       1:0] c_mask_r      [CTX];
  walk_pos_t                c_pos_r       [CTX];
  logic        [FILL_W-1:0] c_fill_r      [CTX];
  logic        [       5:0] c_fill_sec_r  [CTX];
  logic        [   CTX-1:0] c_pinned_r;
  logic        [   CTX-1:0] c_pin_int_r;
  logic        [       5:0] c_pin_frame_r [CTX];
  ctx_t                     c_chain_r     [CTX];
  logic        [   CTX-1:0] c_succ_r;
  logic        [   CTX-1:0] c_wait_r;
  logic        [   CTX-1:0] c_leaf_done_r;
  logic        [   CTX-1:0] c_refused_r;
  ctx_t                     c_sib_r       [CTX];
  logic        [   CTX-1:0] c_has_sib_r;
  logic        [   CTX-1:0] c_dec_r;
  logic        [   CTX-1:0] c_dec_log_r;
  logic        [   CTX-1:0] c_logout_r;
  logic        [   CTX-1:0] c_fwd_r;
  mptr_t                    c_fwd_ptr_r   [CTX];
  logic        [   CTX-1:0] c_fwd_exh_r;

  logic        [   CTX-1:0] free_vec;
  logic        [   CTX-1:0] prev_vec;
  logic        [   CTX-1:0] free_now;
  int unsigned              op_count;
  int unsigned              claim_count;
  int unsigned              fold_count;

  // Scans share the contexts of folds, because the copier sends folds and
  // scans in different jobs
  always_comb begin
    op_count    = 0;
    claim_count = 0;
    fold_count  = 0;
    for (int unsigned i = 0; i < CTX; i++) begin
      free_vec[i] = (c_state_r[i] == C_FREE);
      prev_vec[i] = (c_role_r[i] == ROLE_FWD) || (c_role_r[i] == ROLE_CLAIM) ||
          (c_role_r[i] == ROLE_SCAN);
      if (!free_vec[i] && (c_role_r[i] == ROLE_OP || c_role_r[i] == ROLE_FWD)) op_count++;
      if (!free_vec[i] && c_role_r[i] == ROLE_CLAIM) claim_count++;
      if (!free_vec[i] && (c_role_r[i] == ROLE_FOLD || c_role_r[i] == ROLE_SCAN)) fold_count++;
    end
  end

  assign o_table_empty = (free_vec == '1);
  assign o_ops_open    = (op_count != 0);

  // Fields of the deciding step
  assign o_x_kind      = c_kind_r[i_x_idx];
  assign o_x_ent       = c_ent_r[i_x_idx];
  assign o_x_epoch     = c_epoch_r[i_x_idx];
  assign o_x_tag       = c_tag_r[i_x_idx];
  assign o_x_mask      = c_mask_r[i_x_idx];
  assign o_x_has_sib   = c_has_sib_r[i_x_idx];
  assign o_x_dec       = c_dec_r[i_x_idx];
  assign o_x_dec_log   = c_dec_log_r[i_x_idx];
  assign o_x_sib       = c_sib_r[i_x_idx];
  assign o_x_wait      = c_wait_r[i_x_idx];
  assign o_x_refused   = c_refused_r[i_x_idx];

  // ---------------------------------------------------------------------------
  // Input acceptance
  // ---------------------------------------------------------------------------
  // One source per cycle. Operations and claims take turns, and a scan takes
  // the turn of the claims ahead of them. Folds come after all three, so that
  // a full capture does not slow the writes, and a fold that has waited
  // FOLD_AGE cycles goes ahead of them once.
  ctx_t                   free_lo;
  ctx_t                   free_hi;
  logic                   op_room;
  logic                   claim_room;
  logic                   fold_room;
  logic                   op_first_r;
  logic                   op_want;
  logic                   claim_want;
  logic                   scan_want;
  logic                   fold_want;
  logic  [FOLD_AGE_W-1:0] fold_in_age_r;
  logic                   fold_in_due;
  logic                   take_op;
  logic                   take_claim;
  logic                   take_scan;
  logic                   take_fold;
  logic                   take_fwd;
  line_t                  side_line;

  always_comb begin
    free_lo = '0;
    free_hi = '0;
    for (int i = CTX - 1; i >= 0; i--) if (free_vec[i]) free_lo = ctx_t'(i);
    for (int i = 0; i < CTX; i++) if (free_vec[i]) free_hi = ctx_t'(i);
  end

  assign op_room = (i_op.kind == DEC_MARK) || (op_count + 2 <= CTX_OPS);
  assign claim_room = REDO_EN && (claim_count < CTX_CLAIMS);
  assign fold_room = REDO_EN && (fold_count < CTX_FOLDS);
  assign op_want = i_op_valid && op_room;
  assign claim_want = i_pclaim_valid && claim_room;
  assign scan_want = i_scan_valid && fold_room;
  assign fold_want = i_fold_valid && fold_room;
  assign fold_in_due = fold_want && (fold_in_age_r == FOLD_AGE_W'(FOLD_AGE));

  assign o_op_ready = i_accept && op_room && !((claim_want || scan_want) && !op_first_r) &&
      !fold_in_due;
  assign o_pclaim_ready = i_accept && claim_room && !(op_want && op_first_r) && !fold_in_due &&
      !scan_want;
  assign o_scan_ready = i_accept && fold_room && !(op_want && op_first_r) && !fold_in_due;
  assign o_fold_ready = i_accept && fold_room &&
      (fold_in_due || (!op_want && !claim_want && !scan_want));

  // Cycles a fold has waited at the input with a context free for it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) fold_in_age_r <= '0;
    else if (take_fold || !fold_want || !i_accept) fold_in_age_r <= '0;
    else if (!fold_in_due) fold_in_age_r <= fold_in_age_r + 1'b1;
  end

  assign take_op = i_op_valid && o_op_ready && (i_op.kind != DEC_MARK);
  assign o_take_mark = i_op_valid && o_op_ready && (i_op.kind == DEC_MARK);
  assign take_claim = i_pclaim_valid && o_pclaim_ready;
  assign take_scan = i_scan_valid && o_scan_ready;
  assign take_fold = i_fold_valid && o_fold_ready;
  assign take_fwd = REDO_EN && take_op && i_fwd_open && i_prev_walk;
  assign side_line = take_claim ? i_pclaim_line :
      (take_scan ? {i_scan.page, 6'd0} : {i_fold.page, i_fold.sector, 1'b0});
  assign o_take_op = take_op;

  // Operations and folds on a page walk the current trie in arrival order,
  // each after the whole walk of its predecessor. Forward lookups and claims
  // on a page walk the previous trie at once and take their leaf steps in
  // arrival order. A scan takes no pointer and joins no chain.
  logic      [CTX-1:0] tail_cur;
  logic      [CTX-1:0] tail_prev;
  ctx_t                tail_cur_idx;
  ctx_t                tail_prev_idx;
  page_t               new_page;
  logic                new_chained;
  logic                new_wait;
  walk_pos_t           pos_start;
  logic      [CTX-1:0] leaf_done_now;
  logic      [CTX-1:0] wait_clear;
  logic      [CTX-1:0] wait_ahead;
  logic      [CTX-1:0] leaf_pos;

  assign new_page = line_page(take_op ? i_op.line : side_line);
  assign new_chained = !take_claim && !take_scan && (tail_cur != '0);
  assign new_wait    = (tail_prev != '0) && !c_leaf_done_r[tail_prev_idx] &&
      !leaf_done_now[tail_prev_idx];

  always_comb begin
    pos_start       = '0;
    pos_start.level = LV_TAG;
  end

  always_comb begin
    tail_cur_idx  = '0;
    tail_prev_idx = '0;
    for (int i = CTX - 1; i >= 0; i--) begin
      tail_cur[i] = !free_vec[i] && !c_succ_r[i] && !free_now[i] && !prev_vec[i] &&
          (line_page(c_line_r[i]) == new_page);
      tail_prev[i] = !free_vec[i] && !c_succ_r[i] && !free_now[i] && prev_vec[i] &&
          (c_role_r[i] != ROLE_SCAN) && (line_page(c_line_r[i]) == new_page);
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

  // A step that found no free frame or fill slot waits until the cache has
  // both for its pool, or for a landed fill or the next retry tick, so that
  // it does not take every lookup slot while the cleaner frees frames.
  logic [    2:0] retry_tick_r;
  logic           retry_go;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) retry_tick_r <= '0;
    else retry_tick_r <= retry_tick_r + 1'b1;
  end

  assign retry_go = (retry_tick_r == '0) || i_wake_valid;

  always_comb begin
    for (int unsigned i = 0; i < CTX; i++) begin
      ready_vec[i] = (c_state_r[i] == C_READY) ||
          (c_state_r[i] == C_BUSY && (retry_go || (c_pin_int_r[i] ? i_int_room : i_leaf_room))) ||
          (c_state_r[i] == C_LOGQ && i_log_space) ||
          (c_state_r[i] == C_ALLOC && (i_alloc_valid || i_alloc_exhausted)) ||
          (c_state_r[i] == C_CHAIN && (prev_vec[i] ? (!c_wait_r[i] || wait_clear[i] ||
          wait_ahead[i]) :
          free_now[c_chain_r[i]])) ||
          (c_refused_r[i] && (c_state_r[i] == C_ALLOC || c_state_r[i] == C_BUSY ||
          c_state_r[i] == C_FILL));
    end
  end

  // A context that goes on to its next node keeps the lookup slot
  assign pick = (ready_vec != '0) && !i_next;

  // Folds and scans are picked after every other ready context. A fold that
  // holds up a chained successor, or a fold or scan whose wait has reached
  // FOLD_AGE, is picked as an operation. A lookup or claim whose leaf step must still wait for an older
  // one of its page walks only in cycles that nothing else needs.
  logic [       CTX-1:0] fold_kind;
  logic [       CTX-1:0] fold_low;
  logic [       CTX-1:0] ready_high;
  logic [       CTX-1:0] order_low;
  logic [       CTX-1:0] pick_req;
  logic [FOLD_AGE_W-1:0] fold_pick_age_r;
  logic                  fold_pick_due;
  logic                  fold_ready;
  logic                  fold_picked;

  always_comb begin
    for (int unsigned i = 0; i < CTX; i++) begin
      fold_kind[i] = ((c_role_r[i] == ROLE_FOLD) || (c_role_r[i] == ROLE_SCAN)) && !c_succ_r[i];
    end
  end

  assign fold_pick_due = (fold_pick_age_r == FOLD_AGE_W'(FOLD_AGE));
  assign fold_low = fold_kind & {CTX{!fold_pick_due}};
  assign order_low = c_wait_r & ~wait_clear & ~wait_ahead;
  assign ready_high = ready_vec & ~fold_low & ~order_low;
  assign pick_req = (ready_high != '0) ? ready_high : ready_vec;
  assign fold_ready = (ready_vec & fold_kind) != '0;
  assign fold_picked = pick && ((c_role_r[pick_idx] == ROLE_FOLD) ||
      (c_role_r[pick_idx] == ROLE_SCAN));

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

  assign o_pick      = pick;
  assign o_pick_idx  = pick_idx;
  assign o_pick_role = c_role_r[pick_idx];
  assign o_pick_line = c_line_r[pick_idx];
  assign o_pick_pos  = c_pos_r[pick_idx];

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
    if (i_x_valid && i_x_free) free_now[i_x_idx] = 1'b1;
  end

  // A lookup or claim has taken its leaf step once it is answered, or once
  // its forward is decided
  always_comb begin
    leaf_done_now = free_now;
    if (i_x_valid && i_x_fwd_done) leaf_done_now[i_x_idx] = 1'b1;
    for (int unsigned i = 0; i < CTX; i++) wait_clear[i] = leaf_done_now[c_chain_r[i]];
  end

  // A successor on another leaf sector may follow its predecessor into the
  // pipeline one cycle behind, because the decide stage sees the leaf step of
  // the predecessor first. When the predecessor did not take its leaf step,
  // the successor parks again. One on the same sector would read it stale.
  // Field selects
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [4:0] leaf_sector(line_t line);
    return line[5:1];
  endfunction

  function automatic logic at_leaf(walk_pos_t pos);
    return (pos.level == LV_TAG) || (pos.level == LV_LEAF);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int unsigned i = 0; i < CTX; i++) begin
      leaf_pos[i] = at_leaf(c_pos_r[i]);
      wait_ahead[i] = (c_state_r[c_chain_r[i]] == C_RUN) && !c_wait_r[c_chain_r[i]] &&
          (leaf_sector(c_line_r[c_chain_r[i]]) != leaf_sector(c_line_r[i]));
    end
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
      o_fwd           <= c_fwd_r[send_idx] && !i_abort;
      o_fwd_ptr       <= c_fwd_ptr_r[send_idx];
      o_fwd_exhausted <= REDO_EN && send && c_fwd_exh_r[send_idx] && !i_abort;
    end
  end

  // ---------------------------------------------------------------------------
  // Table update
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      for (int unsigned i = 0; i < CTX; i++) c_state_r[i] <= C_FREE;
      c_succ_r <= '0;
      c_wait_r <= '0;
      c_leaf_done_r <= '0;
      c_refused_r <= '0;
      c_pinned_r <= '0;
      op_first_r <= 1'b0;
    end else begin
      // Sector landed, or the last sector of its fill. A context that waited
      // for its leaf sector and must still wait for an older one of its page
      // parks until that one has taken its leaf step.
      for (int unsigned i = 0; i < CTX; i++) begin
        if (i_wake_valid && c_state_r[i] == C_FILL && c_fill_r[i] == i_wake_tag &&
            (c_fill_sec_r[i] == i_wake_sector || i_wake_last)) begin
          c_state_r[i] <= ctx_state_e'((c_wait_r[i] && !wait_clear[i] && leaf_pos[i]) ? C_CHAIN :
              C_READY);
        end
      end

      // Leaf order in the previous trie
      for (int unsigned i = 0; i < CTX; i++) begin
        if (wait_clear[i]) c_wait_r[i] <= 1'b0;
        if (leaf_done_now[i]) c_leaf_done_r[i] <= 1'b1;
      end

      // Claims and forward lookups still held when the free-list head is
      // reset are refused. A forward that took its pointer before the reset
      // is not sent either, because the reset gives that pointer back.
      if (i_abort) begin
        for (int unsigned i = 0; i < CTX; i++) begin
          if (c_role_r[i] == ROLE_CLAIM || c_role_r[i] == ROLE_FWD) c_refused_r[i] <= 1'b1;
          c_fwd_r[i]     <= 1'b0;
          c_fwd_exh_r[i] <= 1'b0;
        end
      end

      // Decision of an operation reaches its forward lookup
      for (int unsigned i = 0; i < CTX; i++) begin
        if (hold_wake[i]) c_state_r[i] <= C_READY;
        if (free_now[i]) c_state_r[i] <= C_FREE;
        if (c_state_r[i] == C_CHAIN && free_now[c_chain_r[i]]) c_state_r[i] <= C_READY;
      end
      if (i_x_valid && i_x_dec) begin
        c_dec_r[c_sib_r[i_x_idx]]     <= 1'b1;
        c_dec_log_r[c_sib_r[i_x_idx]] <= i_x_dec_log;
      end
      if (i_log_sent) c_logout_r[i_log_sib_idx] <= 1'b1;

      // Step result
      if (i_x_valid && i_x_park) begin
        c_state_r[i_x_idx]     <= i_x_park_state;
        c_pos_r[i_x_idx]       <= i_x_pos;
        c_fill_r[i_x_idx]      <= i_x_tag;
        c_fill_sec_r[i_x_idx]  <= i_x_sector;
        if (c_role_r[i_x_idx] == ROLE_SCAN) c_line_r[i_x_idx] <= i_x_line;
        c_pinned_r[i_x_idx]    <= i_x_pinned;
        c_pin_int_r[i_x_idx]   <= i_x_pin_int;
        c_pin_frame_r[i_x_idx] <= i_x_frame;
      end
      if (i_x_valid && i_x_fwd_done) begin
        c_state_r[i_x_idx]   <= C_DONE;
        c_fwd_r[i_x_idx]     <= i_x_fwd && !i_abort;
        c_fwd_ptr_r[i_x_idx] <= i_x_fwd_ptr;
        c_fwd_exh_r[i_x_idx] <= i_x_fwd_exhausted && !i_abort;
      end

      // Accept
      if (take_op || take_claim || take_scan || take_fold) begin
        op_first_r <= !take_op;
        c_state_r[free_lo] <= ctx_state_e'(new_chained ? C_CHAIN : C_READY);
        c_chain_r[free_lo] <= take_claim ? tail_prev_idx : tail_cur_idx;
        c_succ_r[free_lo] <= 1'b0;
        c_wait_r[free_lo] <= take_claim && new_wait;
        c_leaf_done_r[free_lo] <= 1'b0;
        c_refused_r[free_lo] <= take_claim && i_abort;
        c_role_r[free_lo] <= role_e'(take_op ? ROLE_OP : (take_claim ? ROLE_CLAIM :
            (take_scan ? ROLE_SCAN : ROLE_FOLD)));
        c_kind_r[free_lo] <= dec_kind_e'(take_op ? i_op.kind : DEC_WRITE);
        c_ent_r[free_lo] <= i_op.ent;
        c_line_r[free_lo] <= take_op ? i_op.line : side_line;
        c_epoch_r[free_lo] <= i_op.epoch;
        c_tag_r[free_lo] <= take_scan ? i_scan.tag : i_pclaim_tag;
        c_mask_r[free_lo] <= i_fold.mask;
        c_pos_r[free_lo] <= pos_start;
        c_has_sib_r[free_lo] <= take_fwd;
        c_sib_r[free_lo] <= free_hi;
        if (new_chained) c_succ_r[tail_cur_idx] <= 1'b1;
        if (take_claim && tail_prev != '0) c_succ_r[tail_prev_idx] <= 1'b1;
      end
      if (take_fwd) begin
        c_state_r[free_hi]     <= C_READY;
        c_chain_r[free_hi]     <= tail_prev_idx;
        c_succ_r[free_hi]      <= 1'b0;
        c_wait_r[free_hi]      <= new_wait;
        c_leaf_done_r[free_hi] <= 1'b0;
        c_refused_r[free_hi]   <= i_abort;
        c_role_r[free_hi]      <= ROLE_FWD;
        c_kind_r[free_hi]      <= i_op.kind;
        c_ent_r[free_hi]       <= i_op.ent;
        c_line_r[free_hi]      <= i_op.line;
        c_epoch_r[free_hi]     <= i_op.epoch;
        c_pos_r[free_hi]       <= pos_start;
        c_has_sib_r[free_hi]   <= 1'b0;
        c_dec_r[free_hi]       <= 1'b0;
        c_dec_log_r[free_hi]   <= 1'b0;
        c_logout_r[free_hi]    <= 1'b0;
        if (tail_prev != '0) c_succ_r[tail_prev_idx] <= 1'b1;
      end

      // Select: the pin of a parked step holds until the step is retried
      if (pick) begin
        c_state_r[pick_idx]  <= C_RUN;
        c_pinned_r[pick_idx] <= 1'b0;
      end
    end
  end

  // Frames held by parked steps
  always_comb begin
    o_pin_leaf = '0;
    o_pin_int  = '0;
    for (int unsigned i = 0; i < CTX; i++) begin
      if (c_pinned_r[i] && c_pin_int_r[i]) o_pin_int[c_pin_frame_r[i]] = 1'b1;
      if (c_pinned_r[i] && !c_pin_int_r[i]) o_pin_leaf[c_pin_frame_r[i][4:0]] = 1'b1;
    end
  end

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
  else $error("fj_trie_walk_ctx: operation changed while stalled");

  a_prev_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_prev_drop && ((~free_vec & prev_vec) != '0)))
  else $error("fj_trie_walk_ctx: previous slot dropped under a walk");

  a_accept_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !((take_op || take_claim || take_scan || take_fold) && free_vec == '0) &&
      !(take_fwd && free_lo == free_hi))
  else $error("fj_trie_walk_ctx: context accepted with no free entry");

  // A claim never takes its leaf step while an older forward lookup of its
  // line has not taken its own
  logic [   31:0] seq_r;
  logic [   31:0] c_seq_r[CTX];
  logic [CTX-1:0] older_lookup;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_r <= '0;
    end else if (take_op || take_claim || take_scan || take_fold) begin
      seq_r <= seq_r + 1'b1;
      c_seq_r[free_lo] <= seq_r;
      if (take_fwd) c_seq_r[free_hi] <= seq_r;
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < CTX; i++) begin
      older_lookup[i] = !free_vec[i] && (c_role_r[i] == ROLE_FWD) && !c_leaf_done_r[i] &&
          (c_line_r[i] == c_line_r[i_x_idx]) && (c_seq_r[i] < c_seq_r[i_x_idx]);
    end
  end

  a_claim_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_x_valid && i_x_leaf && (c_role_r[i_x_idx] == ROLE_CLAIM) && (older_lookup != '0)))
  else $error("fj_trie_walk_ctx: claim found an older pending lookup of its entry");

  a_fwd_exhausted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(o_fwd_exhausted && (!o_fwd_valid || o_fwd)))
  else $error("fj_trie_walk_ctx: exhaustion flagged on a made forward");
`endif

endmodule
