// =============================================================================
// fj_restore_choice.sv : recovery point choice, results and events
// =============================================================================

module fj_restore_choice
  import fj_cpr_pkg::*;
  import fj_restore_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Validate results
    input sb_t  [1:0]      i_sb,
    input logic [1:0]      i_sb_valid,
    input logic [1:0]      i_taken,
    input logic [1:0]      i_base_ok,
    input logic [1:0][2:0] i_vlen,
    input logic [3:0]      i_position,

    // Entry results of slot 0, reused for equal entries of slot 1
    input  logic             i_vslot,
    input  chain_ent_t       i_vent,
    input  logic             i_vent_done,
    input  logic             i_vent_ok,
    input  logic       [2:0] i_vent_index,
    output logic             o_ent_hit,
    output logic             o_ent_hit_ok,
    output logic             o_base_hit,

    // Choice
    output logic o_any,
    output logic o_pick,
    output logic [2:0] o_len,
    output sb_t o_new_sb,

    // Sequencer steps
    input logic       i_start,
    input logic       i_choose,
    input logic       i_finish,
    input logic       i_fail,
    input logic [2:0] i_detail,
    input pa_t        i_fail_addr,
    input logic       i_written,
    input sb_t        i_written_sb,
    input logic       i_apply,
    input logic       i_line_done,

    // Results, held from the end to the next start
    output rs_result_t        o_result,
    output sb_t               o_new_written,
    output logic              o_new_slot,
    output gen_t              o_point_gen,
    output logic       [31:0] o_lines_restored,
    output logic       [31:0] o_apply_cycles,

    // Events
    output logic     o_ev_valid,
    input  logic     i_ev_ready,
    output log_ent_t o_ev
);

  // ---------------------------------------------------------------------------
  // Slot images
  // ---------------------------------------------------------------------------
  sb_t                        sb_of   [2];
  chain_ent_t [CHAIN_MAX-1:0] chain_of[2];

  for (genvar s = 0; s < 2; s++) begin : g_slot
    assign sb_of[s]    = i_sb[s];
    assign chain_of[s] = i_sb[s].chain;
  end

  // ---------------------------------------------------------------------------
  // Result cache, because MRAM does not change during a restore
  // ---------------------------------------------------------------------------
  logic       [CHAIN_MAX-1:0] checked_r;
  logic       [CHAIN_MAX-1:0] passed_r;
  chain_ent_t [CHAIN_MAX-1:0] chain0;
  sb_state_t                  state0;
  sb_state_t                  vstate;
  sb_t                        sb0;
  sb_t                        vsb;

  assign chain0 = chain_of[0];
  assign sb0    = sb_of[0];
  assign vsb    = sb_of[i_vslot];
  assign state0 = sb0.state;
  assign vstate = vsb.state;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      checked_r <= '0;
      passed_r  <= '0;
    end else if (i_vent_done && !i_vslot) begin
      checked_r[i_vent_index] <= 1'b1;
      passed_r[i_vent_index]  <= i_vent_ok;
    end
  end

  always_comb begin
    o_ent_hit    = 1'b0;
    o_ent_hit_ok = 1'b0;
    for (int unsigned k = 0; k < CHAIN_MAX; k++) begin
      if (i_vslot && checked_r[k] && (chain0[k] == i_vent)) begin
        o_ent_hit    = 1'b1;
        o_ent_hit_ok = passed_r[k];
      end
    end
  end

  assign o_base_hit = i_vslot && i_taken[0] && state0.base_valid &&
      (state0.base_area == vstate.base_area);

  // ---------------------------------------------------------------------------
  // Per slot: the prefix that the position selects, and where it ends
  // ---------------------------------------------------------------------------
  logic       has_rp [2];
  logic [2:0] sel_len[2];
  gen_t       end_gen[2];

  for (genvar s = 0; s < 2; s++) begin : g_choice
    sb_state_t                  state;
    chain_ent_t [CHAIN_MAX-1:0] chain;
    logic                       full_seen;
    logic       [          3:0] min_len;
    logic       [          3:0] len;
    chain_ent_t                 last_ent;
    sb_t                        image;

    assign image = sb_of[s];
    assign state = image.state;
    assign chain = chain_of[s];

    // Without a base image the prefix must reach past the oldest full entry
    always_comb begin
      full_seen = 1'b0;
      min_len   = state.base_valid ? 4'd0 : 4'd15;
      for (int unsigned k = 0; k < CHAIN_MAX; k++) begin
        if (!full_seen && (3'(k) < i_vlen[s]) && chain[k].full) begin
          full_seen = 1'b1;
          if (!state.base_valid) min_len = 4'(k + 1);
        end
      end
    end

    assign len = {1'b0, i_vlen[s]} - i_position;
    assign sel_len[s] = len[2:0];
    assign has_rp[s]  = i_taken[s] && (!state.base_valid || i_base_ok[s]) &&
        ({1'b0, i_vlen[s]} >= i_position) && (len >= min_len);
    assign last_ent = chain[len[2:0]-1'b1];
    assign end_gen[s] = (len[2:0] == '0) ? state.base_gen : last_ent.last_gen;

    logic unused_fields;

    assign unused_fields = ^{image, state, last_ent};
  end

  // ---------------------------------------------------------------------------
  // Choice: later redo boundary first, then the higher sequence number
  // ---------------------------------------------------------------------------
  sb_t                        sb1;
  sb_t                        chosen;
  sb_t                        other;
  chain_ent_t [CHAIN_MAX-1:0] chosen_chain;
  chain_ent_t [CHAIN_MAX-1:0] new_chain;
  logic                       pick;
  logic       [         63:0] last_seq;

  assign sb1 = sb_of[1];
  assign pick = has_rp[1] && (!has_rp[0] || (end_gen[1] > end_gen[0]) ||
      ((end_gen[1] == end_gen[0]) && (sb1.head.seq > sb0.head.seq)));

  assign chosen = sb_of[pick];
  assign other = sb_of[!pick];
  assign chosen_chain = chain_of[pick];

  assign o_any = has_rp[0] || has_rp[1];
  assign o_pick = pick;
  assign o_len = sel_len[pick];

  // The written superblocks follow the highest valid sequence number
  always_comb begin
    last_seq = '0;
    if (i_sb_valid[0]) last_seq = sb0.head.seq;
    if (i_sb_valid[1] && (sb1.head.seq > last_seq)) last_seq = sb1.head.seq;
  end

  // A count is kept while the newest entry of its level stays in the prefix
  level_count_t chosen_levels;
  logic         keep_minutes;
  logic         keep_seconds;

  assign chosen_levels = level_counts(chosen_chain, chosen.state.chain_len);
  assign keep_minutes  = (sel_len[pick] >= chosen_levels.hours);
  assign keep_seconds  = (sel_len[pick] >= (chosen_levels.hours + chosen_levels.minutes));

  always_comb begin
    new_chain = '0;
    for (int unsigned k = 0; k < CHAIN_MAX; k++) begin
      if (3'(k) < sel_len[pick]) new_chain[k] = chosen_chain[k];
    end
  end

  always_comb begin
    o_new_sb                  = '0;
    o_new_sb.head.magic       = SB_MAGIC;
    o_new_sb.head.version     = SB_VERSION;
    o_new_sb.head.seq         = last_seq + 64'd1;
    o_new_sb.free             = chosen.free;
    o_new_sb.region_lo        = chosen.region_lo;
    o_new_sb.region_hi        = chosen.region_hi;
    o_new_sb.state.base_valid = chosen.state.base_valid;
    o_new_sb.state.base_area  = chosen.state.base_area;
    o_new_sb.state.base_gen   = chosen.state.base_gen;
    o_new_sb.state.chain_len  = sel_len[pick];
    o_new_sb.chain            = new_chain;
    if (keep_seconds) o_new_sb.state.rsvd1[7:0] = chosen.state.rsvd1[7:0];
    if (keep_minutes) o_new_sb.state.rsvd1[15:8] = chosen.state.rsvd1[15:8];
    // A mark on an entry that stays keeps the unfinished apply visible
    if (chosen.state.apply_mark && (chosen.state.apply_idx < sel_len[pick])) begin
      o_new_sb.state.apply_mark = 1'b1;
      o_new_sb.state.apply_idx  = chosen.state.apply_idx;
    end
  end

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  rs_result_t result_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_r         <= '0;
      o_new_slot       <= 1'b0;
      o_point_gen      <= '0;
      o_lines_restored <= '0;
      o_apply_cycles   <= '0;
    end else begin
      if (i_start) begin
        result_r         <= '0;
        o_lines_restored <= '0;
        o_apply_cycles   <= '0;
      end
      if (i_choose) begin
        result_r.slot      <= pick;
        result_r.prefix    <= sel_len[pick];
        result_r.chain_len <= chosen.state.chain_len;
        result_r.valid_len <= i_vlen[pick];
        result_r.seq       <= chosen.head.seq;
        result_r.other     <= has_rp[!pick];
        result_r.other_len <= sel_len[!pick];
        result_r.other_seq <= other.head.seq;
        o_point_gen        <= end_gen[pick];
      end
      if (i_finish) begin
        result_r.ended  <= 1'b1;
        result_r.ok     <= !i_fail;
        result_r.detail <= i_detail;
      end
      if (i_written) o_new_slot <= result_r.slot;
      if (i_apply) o_apply_cycles <= o_apply_cycles + 1'b1;
      if (i_line_done) o_lines_restored <= o_lines_restored + 1'b1;
    end
  end

  always_comb begin
    o_result          = result_r;
    o_result.position = i_position;
  end

  // The committer takes the entries beyond the prefix from the places above
  // the chain length and returns their pool lines
  chain_ent_t [CHAIN_MAX-1:0] handover_chain;
  chain_ent_t [CHAIN_MAX-1:0] chosen_full;
  sb_t                        handover;

  assign chosen_full = chain_of[result_r.slot];

  always_comb begin
    handover_chain = i_written_sb.chain;
    for (int unsigned k = 0; k < CHAIN_MAX; k++) begin
      if ((3'(k) >= result_r.prefix) && (3'(k) < result_r.chain_len)) begin
        handover_chain[k] = chosen_full[k];
      end
    end
    handover       = i_written_sb;
    handover.chain = handover_chain;
  end

  always_ff @(posedge i_clk) begin
    if (i_written) o_new_written <= handover;
  end

  // ---------------------------------------------------------------------------
  // Events, two at most per restore
  // ---------------------------------------------------------------------------
  logic     ev_push;
  log_ent_t ev_in;

  always_comb begin
    ev_in   = '0;
    ev_push = 1'b0;
    if (i_choose && has_rp[0] && has_rp[1]) begin
      ev_push      = 1'b1;
      ev_in.code   = EV_RESTORE_OTHER;
      ev_in.detail = 16'(sel_len[!pick]);
      ev_in.addr   = other.head.seq[PA_W-1:0];
    end else if (i_finish && i_fail) begin
      ev_push      = 1'b1;
      ev_in.code   = EV_RESTORE_FAILED;
      ev_in.detail = 16'(i_detail);
      ev_in.addr   = i_fail_addr;
    end else if (i_finish) begin
      ev_push      = 1'b1;
      ev_in.code   = EV_RESTORE_DONE;
      ev_in.detail = 16'(result_r.prefix);
      ev_in.addr   = result_r.seq[PA_W-1:0];
    end
  end

  logic [1:0] ev_count;

  /* verilator lint_off PINCONNECTEMPTY */
  fj_fifo #(
      .WIDTH($bits(log_ent_t)),
      .DEPTH(2)
  ) u_ev_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(ev_push),
      .o_ready(),
      .i_data (ev_in),
      .o_valid(o_ev_valid),
      .i_ready(i_ev_ready),
      .o_data (o_ev),
      .o_count(ev_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  logic unused_inputs;

  assign unused_inputs = ^{ev_count, chosen, other, sb0, sb1, vsb, state0, vstate, result_r.position,
      chosen_levels.seconds};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FJ_ASSERT
  a_ev_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ev_push |-> (ev_count != 2'd2))
  else $error("fj_restore_choice: event queue overflow");

  a_choose_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_choose && i_finish))
  else $error("fj_restore_choice: choice and end in one cycle");
`endif

endmodule
