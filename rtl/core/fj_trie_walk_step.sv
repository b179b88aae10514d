// =============================================================================
// fj_trie_walk_step.sv : decision of one walk step
// =============================================================================

module fj_trie_walk_step
  import fj_cpr_pkg::*;
  import fj_trie_pkg::*;
#(
    parameter bit REDO_EN = 1'b1
) (
    input logic            i_valid,
    input role_e           i_role,
    input line_t           i_line,
    input walk_pos_t       i_pos,
    input logic            i_stale,
    input logic            i_retry,
    input stamp_t          i_stamp,
    input logic            i_has_sib,
    input logic            i_dec,
    input logic            i_dec_log,
    input logic      [1:0] i_mask,
    input logic            i_wait,
    input logic            i_refuse,

    input cache_rsp_e        i_status,
    input logic       [ 5:0] i_frame,
    input node_t             i_rsp_node,
    input logic       [95:0] i_data,
    input logic              i_double,
    input logic              i_woke,

    input logic  i_lost,
    input logic  i_enable,
    input logic  i_log_space,
    input logic  i_prev_walk,
    input node_t i_new_child,
    input logic  i_sc_hit,
    input node_t i_sc_node,

    input  logic  i_alloc_valid,
    input  mptr_t i_alloc_ptr,
    input  logic  i_alloc_exhausted,
    output logic  o_alloc_take,

    output logic       o_next,
    output walk_pos_t  o_next_pos,
    output line_t      o_next_line,
    output logic       o_advance,
    output logic       o_park,
    output ctx_state_e o_park_state,
    output logic       o_pinned,
    output logic       o_free,

    output logic         o_wr_valid,
    output logic         o_wr_int,
    output logic  [ 5:0] o_wr_frame,
    output logic  [ 5:0] o_wr_sector,
    output node_t        o_wr_node,
    output logic  [95:0] o_wr_payload,
    output logic         o_alloc_int,
    output logic         o_alloc_leaf,
    output logic         o_sc_set,

    output logic       o_rel,
    output logic       o_fill,
    output logic       o_hit,
    output logic       o_log,
    output logic       o_claim,
    output claim_rsp_e o_claim_code,
    output mptr_t      o_claim_ptr,
    output logic       o_fwd_done,
    output logic       o_fwd,
    output mptr_t      o_fwd_ptr,
    output logic       o_fwd_exhausted,
    output logic       o_dec,
    output logic       o_dec_log,
    output logic       o_leaf_dec,
    output logic       o_scan,
    output scan_ans_t  o_scan_ans
);

  // ---------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------
  logic            int_level;
  logic      [7:0] index;
  node_t           child;
  leaf_ent_t       leaf;
  leaf_ent_t       leaf_even;
  leaf_ent_t       leaf_odd;
  logic            logged;
  logic            prev_trie;
  logic            off;
  logic            need_ptr;
  logic            alloc_go;
  logic      [5:0] sector;
  logic            act_next;
  logic            leaf_step;

  assign int_level = (i_pos.level == LV_ROOT) || (i_pos.level == LV_L1) || (i_pos.level == LV_L2);
  assign prev_trie = (i_role == ROLE_FWD) || (i_role == ROLE_CLAIM) || (i_role == ROLE_SCAN);
  assign leaf_even = i_data[47:0];
  assign leaf_odd  = i_data[95:48];
  assign leaf      = i_line[0] ? leaf_odd : leaf_even;
  assign logged    = leaf.valid && !leaf.folded && (leaf.stamp == i_stamp);
  assign need_ptr  = leaf.valid && (leaf.ptr == '0);
  assign sector    = int_level ? index[7:2] : {1'b0, i_line[5:1]};

  always_comb begin
    unique case (i_pos.level)
      LV_ROOT: index = i_line[29:22];
      LV_L1:   index = i_line[21:14];
      default: index = i_line[13:6];
    endcase
  end

  assign child = i_data[index[1:0]*24+:24];

  // Scan answer of this leaf sector: the lines still to copy
  logic [1:0] scan_mask;
  logic       scan_end;

  assign scan_mask = {leaf_odd.valid && (leaf_odd.ptr == '0), leaf_even.valid && (leaf_even.ptr == '0)};
  assign scan_end  = (i_line[5:1] == 5'd31);

  // A claim or scan without a walkable previous trie fails like a lost one
  assign off   = i_lost || !i_enable || (((i_role == ROLE_CLAIM) || (i_role == ROLE_SCAN)) &&
      !i_prev_walk);

  // ---------------------------------------------------------------------------
  // New sector contents
  // ---------------------------------------------------------------------------
  logic      [95:0] new_int;
  leaf_ent_t        new_leaf;
  leaf_ent_t        fold_even;
  leaf_ent_t        fold_odd;

  always_comb begin
    new_int = i_data;
    new_int[index[1:0]*24+:24] = i_new_child;

    new_leaf = leaf;
    if (prev_trie) begin
      new_leaf.ptr = i_alloc_ptr;
    end else begin
      new_leaf.valid  = 1'b1;
      new_leaf.folded = 1'b0;
      new_leaf.stamp  = i_stamp;
    end
    new_leaf.rsvd = '0;

    fold_even = leaf_even;
    fold_odd = leaf_odd;
    if (i_mask[0] && !leaf_even.valid) begin
      fold_even        = '0;
      fold_even.valid  = 1'b1;
      fold_even.folded = 1'b1;
    end
    if (i_mask[1] && !leaf_odd.valid) begin
      fold_odd        = '0;
      fold_odd.valid  = 1'b1;
      fold_odd.folded = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Actions
  // ---------------------------------------------------------------------------
  always_comb begin
    act_next = 1'b0;
    o_next_pos = i_pos;
    o_next_pos.new_node = 1'b0;
    o_next_line = i_line;
    o_advance = 1'b0;
    o_scan = 1'b0;
    o_scan_ans = '0;
    o_scan_ans.sector = i_line[5:1];
    o_park = 1'b0;
    o_park_state = C_READY;
    o_pinned = 1'b0;
    o_free = 1'b0;
    o_alloc_int = 1'b0;
    o_alloc_leaf = 1'b0;
    o_sc_set = 1'b0;
    o_rel = 1'b0;
    o_fill = 1'b0;
    o_hit = 1'b0;
    o_log = 1'b0;
    o_claim = 1'b0;
    o_claim_code = CLAIM_SKIP;
    o_claim_ptr = '0;
    o_fwd_done = 1'b0;
    o_fwd = 1'b0;
    o_fwd_ptr = '0;
    o_fwd_exhausted = 1'b0;
    o_dec = 1'b0;
    o_dec_log = 1'b0;
    leaf_step = 1'b0;
    alloc_go = 1'b0;
    o_wr_valid = 1'b0;
    o_wr_int = int_level;
    o_wr_frame = i_frame;
    o_wr_sector = sector;
    o_wr_node = int_level ? i_pos.node : i_rsp_node;
    if (int_level) o_wr_payload = new_int;
    else if (i_role == ROLE_FOLD) o_wr_payload = {fold_odd, fold_even};
    else if (i_line[0]) o_wr_payload = {new_leaf, leaf_even};
    else o_wr_payload = {leaf_odd, new_leaf};

    if (!i_valid) begin
      // Bubble
    end else if (off) begin
      // Answered without touching the trie
      o_free       = (i_role != ROLE_FWD);
      o_rel        = (i_role == ROLE_OP);
      o_dec        = (i_role == ROLE_OP) && i_has_sib;
      o_claim      = (i_role == ROLE_CLAIM);
      o_claim_code = CLAIM_FAIL;
      o_fwd_done   = (i_role == ROLE_FWD);
      o_scan       = (i_role == ROLE_SCAN);
      o_scan_ans.fail = 1'b1;
      o_scan_ans.last = 1'b1;
    end else if ((i_role == ROLE_CLAIM) && i_refuse) begin
      // Refused after an abort, once the older requests of its page are done
      if (i_wait) begin
        o_park       = 1'b1;
        o_park_state = C_CHAIN;
      end else begin
        o_free       = 1'b1;
        o_claim      = 1'b1;
        o_claim_code = CLAIM_FAIL;
      end
    end else if ((i_role == ROLE_FWD) && i_refuse) begin
      // Refused at a head reset: no pointer and no forward
      o_fwd_done = 1'b1;
    end else if (i_retry || i_double || (i_stale && i_status == RSP_HIT)) begin
      // Retried: lookup not sent, a bad word that is reported as lost, or a
      // sector that an older step rewrote after this one read it
      o_park = 1'b1;
    end else if (i_status == RSP_BUSY) begin
      o_park       = 1'b1;
      o_park_state = C_BUSY;
    end else if (i_status == RSP_WAIT) begin
      o_park       = 1'b1;
      o_park_state = ctx_state_e'(i_woke ? C_READY : C_FILL);
      o_pinned     = !i_woke;
    end else if (i_status == RSP_MISS) begin
      // A leaf tag miss needs no data
      act_next         = 1'b1;
      o_next_pos.level = level_e'(i_sc_hit ? LV_L2 : LV_ROOT);
      o_next_pos.node  = i_sc_hit ? i_sc_node : '0;
    end else if (int_level) begin
      act_next = 1'b1;
      unique case (i_pos.level)
        LV_ROOT: o_next_pos.level = LV_L1;
        LV_L1:   o_next_pos.level = LV_L2;
        default: o_next_pos.level = LV_LEAF;
      endcase
      o_sc_set = (i_pos.level == LV_L1);
      if (child != '0) begin
        o_next_pos.node = child;
      end else if (prev_trie) begin
        // No path in the previous trie, so the line is not valid there
        act_next     = 1'b0;
        o_sc_set     = 1'b0;
        o_free       = (i_role == ROLE_CLAIM) || (i_role == ROLE_SCAN);
        o_claim      = (i_role == ROLE_CLAIM);
        o_claim_code = CLAIM_SKIP;
        o_fwd_done   = (i_role == ROLE_FWD);
        o_scan       = (i_role == ROLE_SCAN);
        o_scan_ans.last = 1'b1;
      end else begin
        o_next_pos.node     = i_new_child;
        o_next_pos.new_node = 1'b1;
        o_wr_valid          = 1'b1;
        o_alloc_int         = (i_pos.level != LV_L2);
        o_alloc_leaf        = (i_pos.level == LV_L2);
      end
    end else if (prev_trie && i_wait) begin
      // An older request of the page has not taken its leaf step
      o_park       = 1'b1;
      o_park_state = C_CHAIN;
    end else begin
      leaf_step = 1'b1;
      unique case (i_role)
        ROLE_OP: begin
          if (logged) begin
            o_free = 1'b1;
            o_rel  = 1'b1;
            o_fill = 1'b1;
            o_hit  = 1'b1;
            o_dec  = i_has_sib;
          end else if (i_log_space) begin
            o_free     = 1'b1;
            o_fill     = 1'b1;
            o_log      = 1'b1;
            o_wr_valid = 1'b1;
            o_dec      = i_has_sib;
            o_dec_log  = 1'b1;
          end else begin
            o_park       = 1'b1;
            o_park_state = C_LOGQ;
          end
        end

        ROLE_FOLD: begin
          o_free     = 1'b1;
          o_wr_valid = 1'b1;
        end

        ROLE_SCAN: begin
          // One sector a step, answered when it holds a line to copy. The
          // scan parks between sectors, so that it takes the lookup stage
          // only when no other request needs it.
          o_scan          = (scan_mask != '0) || scan_end;
          o_scan_ans.mask = scan_mask;
          o_scan_ans.last = scan_end;
          if (scan_end) begin
            o_free = 1'b1;
          end else begin
            // The next sector starts again at the leaf tag, because the
            // node of a leaf found by its tag is not kept in the position
            o_park           = 1'b1;
            o_park_state     = C_READY;
            o_advance        = 1'b1;
            o_next_pos.level = LV_TAG;
            o_next_pos.node  = '0;
            o_next_line      = {i_line[LINE_W-1:6], i_line[5:1] + 1'b1, 1'b0};
          end
        end

        ROLE_CLAIM: begin
          if (!need_ptr) begin
            o_free       = 1'b1;
            o_claim      = 1'b1;
            o_claim_code = CLAIM_SKIP;
          end else if (i_alloc_valid) begin
            alloc_go     = 1'b1;
            o_free       = 1'b1;
            o_claim      = 1'b1;
            o_claim_code = CLAIM_ALLOC;
            o_claim_ptr  = i_alloc_ptr;
            o_wr_valid   = 1'b1;
          end else if (i_alloc_exhausted) begin
            o_free       = 1'b1;
            o_claim      = 1'b1;
            o_claim_code = CLAIM_FAIL;
          end else begin
            o_park       = 1'b1;
            o_park_state = C_ALLOC;
          end
        end

        default: begin
          // Forward lookup: the pointer is taken only for a logged line
          if (!need_ptr) begin
            o_fwd_done = 1'b1;
          end else if (!i_dec) begin
            o_park       = 1'b1;
            o_park_state = C_HOLD;
          end else if (!i_dec_log) begin
            o_fwd_done = 1'b1;
          end else if (i_alloc_valid) begin
            alloc_go   = 1'b1;
            o_fwd_done = 1'b1;
            o_fwd      = 1'b1;
            o_fwd_ptr  = i_alloc_ptr;
            o_wr_valid = 1'b1;
          end else if (i_alloc_exhausted) begin
            o_fwd_done      = 1'b1;
            o_fwd_exhausted = 1'b1;
          end else begin
            o_park       = 1'b1;
            o_park_state = C_ALLOC;
          end
        end
      endcase
    end
  end

  assign o_next       = act_next;
  assign o_leaf_dec   = leaf_step && !o_park;
  assign o_alloc_take = REDO_EN && alloc_go;

endmodule
