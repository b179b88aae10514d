// =============================================================================
// fj_commit_chain.sv : redo chain, slot records and superblock image
// =============================================================================

module fj_commit_chain
  import fj_cpr_pkg::*;
  import fj_commit_pkg::*;
#(
    parameter bit CONSOLIDATOR_EN = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,

    input cfg_t i_cfg,
    input logic i_enable,
    input logic i_clear,
    input logic i_keep,

    // Restored superblock, the second of the two written by a restore
    input logic i_resume,
    input sb_t  i_resume_sb,
    input logic i_resume_slot,

    // Controller
    input sb_use_e    i_sb_use,
    input chain_ent_t i_entry,
    input logic       i_img_load,
    input logic       i_sb_taken,
    input logic       i_mark_ok,
    input logic       i_write_ok,
    input chain_ent_t i_result,

    // Superblock results
    input logic        i_sb_good,
    input logic        i_sb_bad,
    input logic        i_sb_slot,
    input logic [63:0] i_sb_seq,

    // Free list positions
    input fpos_t i_fl_head,
    input fpos_t i_fl_tail,

    output chain_state_t              o_eng,
    output logic         [       2:0] o_img_len,
    output gen_t                      o_top_gen,
    output logic         [      31:0] o_redo_gen,
    output logic         [      63:0] o_sb_seq,
    output logic                      o_sb_slot,
    output fpos_t                     o_committed_head,
    output fpos_t                     o_limit,
    output logic                      o_arena_found,
    output arena_t                    o_arena_free,
    output logic         [ARENAS-1:0] o_arenas_used,
    output sb_t                       o_sb_image,
    output sb_t                       o_cur_sb,
    output logic                      o_cur_slot,

    // Entries of the restored chain beyond its length, to be released
    input  logic       i_release_next,
    output logic       o_release_pend,
    output chain_ent_t o_release_entry,

    // Consolidation step and its inputs
    output step_e            o_step,
    output chain_ent_t       o_step_a,
    output chain_ent_t       o_step_b,
    output logic       [1:0] o_step_level
);

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  chain_state_t                             eng_r;
  chain_state_t                             img_r;
  chain_state_t                             img_nxt;
  fpos_t                                    committed_head_r;
  fpos_t                                    img_head_r;
  fpos_t                                    img_tail_r;
  fpos_t                                    taken_tail_r;

  // Slot records for the limit rule
  logic         [          1:0]             rec_valid_r;
  logic         [          1:0][      63:0] rec_seq_r;
  fpos_t        [          1:0]             rec_tail_r;
  logic         [          1:0][ARENAS-1:0] rec_arenas_r;
  fpos_t                                    limit;
  logic         [   ARENAS-1:0]             img_arenas;
  logic         [   ARENAS-1:0]             arenas_used;

  // Dropped entries of a restore or a rollback, released oldest first
  chain_ent_t   [CHAIN_MAX-1:0]             release_r;
  logic         [CHAIN_MAX-1:0]             release_done_r;
  logic         [   ARENAS-1:0]             release_arenas;

  // ---------------------------------------------------------------------------
  // Limit
  // ---------------------------------------------------------------------------
  // The limit is the tail of the older of the two slots' newest good superblocks
  always_comb begin
    if (rec_valid_r != 2'b11) limit = '0;
    else if (rec_seq_r[0] < rec_seq_r[1]) limit = rec_tail_r[0];
    else limit = rec_tail_r[1];
  end

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  logic        sb_slot_r;
  logic [63:0] sb_seq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sb_slot_r <= 1'b0;
      sb_seq_r  <= '0;
    end else if (i_resume) begin
      sb_slot_r <= i_resume_slot;
      sb_seq_r  <= i_resume_sb.head.seq;
    end else begin
      if (i_sb_good || i_sb_bad) sb_slot_r <= i_sb_slot;
      if (i_sb_good) sb_seq_r <= i_sb_seq;
    end
  end

  assign o_sb_slot  = sb_slot_r;
  assign o_sb_seq   = sb_seq_r;
  assign o_redo_gen = {eng_r.base_gen, (eng_r.len == '0) ? 16'd0 : o_top_gen};

  // ---------------------------------------------------------------------------
  // Arena allocation
  // ---------------------------------------------------------------------------
  function automatic logic [ARENAS-1:0] chain_arenas(chain_ent_t [CHAIN_MAX-1:0] chain,
                                                     logic [2:0] len);
    logic [ARENAS-1:0] mask;
    mask = '0;
    for (int i = 0; i < CHAIN_MAX; i++) begin
      if (3'(i) < len) mask[chain[i].arena] = 1'b1;
    end
    return mask;
  endfunction

  // An arena that either slot may still reference, the engine chain or a
  // release still to read, is in use
  always_comb begin
    release_arenas = '0;
    for (int i = 0; i < CHAIN_MAX; i++) begin
      if (release_r[i].valid) release_arenas[release_r[i].arena] = 1'b1;
    end
  end

  assign img_arenas = chain_arenas(img_r.chain, img_r.len);
  assign arenas_used = rec_arenas_r[0] | rec_arenas_r[1] | release_arenas | chain_arenas(
      eng_r.chain, eng_r.len
  );

  always_comb begin
    o_arena_found = 1'b0;
    o_arena_free  = '0;
    for (int a = ARENAS - 1; a >= 0; a--) begin
      if (!arenas_used[a]) begin
        o_arena_found = 1'b1;
        o_arena_free  = arena_t'(a);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Next superblock image
  // ---------------------------------------------------------------------------
  chain_ent_t [CHAIN_MAX-1:0] eng_chain;
  chain_ent_t [CHAIN_MAX-1:0] chain_nxt;
  logic       [          2:0] chain_top;

  // Icarus takes no variable index into a struct member, so the chain is
  // indexed and rebuilt in variables of its own.
  assign eng_chain = eng_r.chain;
  assign chain_top = eng_r.len - 1'b1;
  assign o_top_gen = eng_chain[chain_top].last_gen;

  // ---------------------------------------------------------------------------
  // Consolidation step
  // ---------------------------------------------------------------------------
  logic  [2:0] hour_count;
  logic  [2:0] minute_count;
  logic  [2:0] second_count;
  logic  [2:0] first_minute;
  logic  [2:0] first_second;
  logic        minute_open;
  logic        hour_open;
  step_e       step;
  logic  [2:0] step_keep;
  logic  [2:0] step_drop;

  always_comb begin
    hour_count   = '0;
    minute_count = '0;
    second_count = '0;
    for (int i = 0; i < CHAIN_MAX; i++) begin
      if (3'(i) < eng_r.len) begin
        case (eng_chain[i].level)
          CKLVL_HOUR:   hour_count = hour_count + 1'b1;
          CKLVL_MINUTE: minute_count = minute_count + 1'b1;
          default:      second_count = second_count + 1'b1;
        endcase
      end
    end
    first_minute = hour_count;
    first_second = hour_count + minute_count;
  end

  assign minute_open = (eng_r.seconds != '0);
  assign hour_open   = (eng_r.minutes != '0);

  // The keep index takes the result, the drop index is removed behind it
  always_comb begin
    step         = STEP_NONE;
    step_keep    = '0;
    step_drop    = '0;
    o_step_level = CKLVL_MINUTE;
    if (second_count >= 3'd2) begin
      step         = step_e'(minute_open ? STEP_SECOND_MERGE : STEP_SECOND_MOVE);
      step_keep    = minute_open ? first_second - 1'b1 : first_second;
      step_drop    = first_second;
      o_step_level = CKLVL_MINUTE;
    end else if (minute_open && (eng_r.seconds >= i_cfg.minute_ratio)) begin
      if (minute_count >= 3'd2) begin
        step         = step_e'(hour_open ? STEP_MINUTE_MERGE : STEP_MINUTE_MOVE);
        step_keep    = hour_open ? first_minute - 1'b1 : first_minute;
        step_drop    = first_minute;
        o_step_level = CKLVL_HOUR;
      end else begin
        step = STEP_MINUTE_ROLL;
      end
    end else if (hour_open && (eng_r.minutes >= i_cfg.hour_ratio)) begin
      step = step_e'((hour_count >= 3'd2) ? STEP_HOUR_APPLY : STEP_HOUR_ROLL);
    end
    if (!CONSOLIDATOR_EN) step = STEP_NONE;
  end

  assign o_step   = step;
  assign o_step_a = eng_chain[step_keep];
  assign o_step_b = eng_chain[step_drop];

  // ---------------------------------------------------------------------------
  // Chain after a step
  // ---------------------------------------------------------------------------
  chain_ent_t [CHAIN_MAX-1:0] step_chain;
  logic       [          2:0] step_len;
  logic       [          7:0] step_seconds;
  logic       [          7:0] step_minutes;
  chain_ent_t                 moved;

  always_comb begin
    moved        = '0;
    step_chain   = eng_chain;
    step_len     = eng_r.len;
    step_seconds = eng_r.seconds;
    step_minutes = eng_r.minutes;
    case (step)
      STEP_SECOND_MERGE, STEP_MINUTE_MERGE: begin
        for (int i = 0; i < CHAIN_MAX; i++) begin
          if (3'(i) == step_keep) step_chain[i] = i_result;
          else if ((3'(i) >= step_drop) && (i < CHAIN_MAX - 1)) step_chain[i] = eng_chain[i+1];
          else if (3'(i) >= step_drop) step_chain[i] = '0;
        end
        step_len = eng_r.len - 1'b1;
      end
      STEP_SECOND_MOVE, STEP_MINUTE_MOVE: begin
        for (int i = 0; i < CHAIN_MAX; i++) begin
          moved = step_chain[i];
          moved.level = o_step_level;
          if (3'(i) == step_drop) step_chain[i] = moved;
        end
      end
      default: ;
    endcase
    case (step)
      STEP_SECOND_MERGE, STEP_SECOND_MOVE: step_seconds = eng_r.seconds + 1'b1;
      STEP_MINUTE_MERGE, STEP_MINUTE_MOVE: begin
        step_seconds = '0;
        step_minutes = eng_r.minutes + 1'b1;
      end
      STEP_MINUTE_ROLL: step_seconds = '0;
      STEP_HOUR_ROLL: step_minutes = '0;
      default: ;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Count of a level that loses its last entry to an apply
  // ---------------------------------------------------------------------------
  // A full current hour whose older hour is applied becomes the previous hour,
  // which also covers an exhaustion apply of that older hour.
  logic [7:0] final_seconds;
  logic [7:0] final_minutes;

  always_comb begin
    final_seconds = eng_r.seconds;
    final_minutes = eng_r.minutes;
    if ((eng_chain[0].level == CKLVL_MINUTE) &&
        ((eng_r.len < 3'd2) || (eng_chain[1].level != CKLVL_MINUTE))) begin
      final_seconds = '0;
    end
    if ((eng_chain[0].level == CKLVL_HOUR) &&
        ((eng_r.len < 3'd2) || (eng_chain[1].level != CKLVL_HOUR) ||
         (eng_r.minutes >= i_cfg.hour_ratio))) begin
      final_minutes = '0;
    end
    if (!CONSOLIDATOR_EN) begin
      final_seconds = '0;
      final_minutes = '0;
    end
  end

  always_comb begin
    img_nxt      = eng_r;
    img_nxt.mark = 1'b0;
    chain_nxt    = eng_chain;
    case (i_sb_use)
      SB_START: begin
        img_nxt   = '0;
        chain_nxt = '0;
      end
      SB_COMMIT: begin
        chain_nxt[eng_r.len] = i_entry;
        img_nxt.len = eng_r.len + 1'b1;
      end
      SB_MARK: begin
        img_nxt.mark = 1'b1;
      end
      SB_FINAL: begin
        chain_nxt          = eng_chain >> $bits(chain_ent_t);
        img_nxt.len        = eng_r.len - 1'b1;
        img_nxt.base_valid = 1'b1;
        img_nxt.base_area  = !eng_r.base_area;
        img_nxt.base_gen   = eng_r.chain[0].last_gen;
        img_nxt.seconds    = final_seconds;
        img_nxt.minutes    = final_minutes;
      end
      SB_STEP: begin
        chain_nxt       = step_chain;
        img_nxt.len     = step_len;
        img_nxt.seconds = step_seconds;
        img_nxt.minutes = step_minutes;
      end
      SB_DROP: begin
        chain_nxt[chain_top] = '0;
        img_nxt.len = eng_r.len - 1'b1;
      end
      default: ;
    endcase
    img_nxt.chain = chain_nxt;
  end

  always_comb begin
    o_sb_image                   = '0;
    o_sb_image.head.magic        = SB_MAGIC;
    o_sb_image.head.version      = SB_VERSION;
    o_sb_image.free.head         = img_head_r;
    o_sb_image.free.tail         = img_tail_r;
    o_sb_image.free.limit        = (i_sb_use == SB_START) ? img_tail_r : limit;
    o_sb_image.region_lo[0]      = i_cfg.region[0];
    o_sb_image.region_lo[1]      = i_cfg.region[1];
    o_sb_image.region_hi[0]      = i_cfg.region[2];
    o_sb_image.region_hi[1]      = i_cfg.region[3];
    o_sb_image.state.base_valid  = img_r.base_valid;
    o_sb_image.state.base_area   = img_r.base_area;
    o_sb_image.state.apply_mark  = img_r.mark;
    o_sb_image.state.apply_idx   = '0;
    o_sb_image.state.chain_len   = img_r.len;
    o_sb_image.state.base_gen    = img_r.base_gen;
    o_sb_image.state.rsvd1[7:0]  = img_r.seconds;
    o_sb_image.state.rsvd1[15:8] = img_r.minutes;
    o_sb_image.chain             = img_r.chain;
  end

  // Newest superblock as the engine chain holds it, with the tail taken with
  // that chain, in the slot of the newest good write, so that a slot with a
  // failed write is written next. The free list reads the places before the
  // tail back from its ring line, because returns made after the superblock
  // can have filled that line.
  logic good_slot;

  assign good_slot = rec_valid_r[1] && (rec_seq_r[1] == sb_seq_r);

  // Only the entries of the chain, because a resume releases those above it
  chain_ent_t [CHAIN_MAX-1:0] cur_chain;

  always_comb begin
    cur_chain = '0;
    for (int i = 0; i < CHAIN_MAX; i++) begin
      if (3'(i) < eng_r.len) cur_chain[i] = eng_chain[i];
    end
  end

  always_comb begin
    o_cur_sb                   = '0;
    o_cur_sb.head.magic        = SB_MAGIC;
    o_cur_sb.head.version      = SB_VERSION;
    o_cur_sb.head.seq          = sb_seq_r;
    o_cur_sb.free.head         = committed_head_r;
    o_cur_sb.free.tail         = taken_tail_r;
    o_cur_sb.free.limit        = limit;
    o_cur_sb.state.base_valid  = eng_r.base_valid;
    o_cur_sb.state.base_area   = eng_r.base_area;
    o_cur_sb.state.apply_mark  = eng_r.mark;
    o_cur_sb.state.chain_len   = eng_r.len;
    o_cur_sb.state.base_gen    = eng_r.base_gen;
    o_cur_sb.state.rsvd1[7:0]  = eng_r.seconds;
    o_cur_sb.state.rsvd1[15:8] = eng_r.minutes;
    o_cur_sb.chain             = cur_chain;
  end

  assign o_cur_slot = good_slot;

  // ---------------------------------------------------------------------------
  // Restored chain
  // ---------------------------------------------------------------------------
  chain_state_t                 resume_state;
  logic         [   ARENAS-1:0] resume_arenas;

  chain_ent_t   [CHAIN_MAX-1:0] resume_sb_chain;
  chain_ent_t   [CHAIN_MAX-1:0] resume_chain;
  chain_ent_t   [CHAIN_MAX-1:0] resume_release;

  assign resume_sb_chain = i_resume_sb.chain;

  // Places from the chain length up carry the entries that the restore dropped
  always_comb begin
    resume_chain   = '0;
    resume_release = '0;
    for (int i = 0; i < CHAIN_MAX; i++) begin
      if (3'(i) < i_resume_sb.state.chain_len) resume_chain[i] = resume_sb_chain[i];
      else if (resume_sb_chain[i].valid) resume_release[i] = resume_sb_chain[i];
    end
  end

  always_comb begin
    resume_state            = '0;
    resume_state.chain      = resume_chain;
    resume_state.len        = i_resume_sb.state.chain_len;
    resume_state.base_valid = i_resume_sb.state.base_valid;
    resume_state.base_area  = i_resume_sb.state.base_area;
    resume_state.base_gen   = i_resume_sb.state.base_gen;
    resume_state.mark       = i_resume_sb.state.apply_mark;
    if (CONSOLIDATOR_EN) begin
      resume_state.seconds = i_resume_sb.state.rsvd1[7:0];
      resume_state.minutes = i_resume_sb.state.rsvd1[15:8];
    end
  end

  assign resume_arenas = chain_arenas(resume_chain, i_resume_sb.state.chain_len);

  // ---------------------------------------------------------------------------
  // Release list
  // ---------------------------------------------------------------------------
  logic [2:0] release_idx;

  always_comb begin
    o_release_pend = 1'b0;
    release_idx    = '0;
    for (int i = CHAIN_MAX - 1; i >= 0; i--) begin
      if (release_r[i].valid && !release_done_r[i]) begin
        o_release_pend = 1'b1;
        release_idx    = 3'(i);
      end
    end
  end

  assign o_release_entry = release_r[release_idx];

  // An entry stays on the list until a superblock is taken after its
  // returns, so a resume can make every unpublished return again from its
  // own tail. The dropped top entry of a rollback joins the list, because a
  // restore or a lost trie can come before its returns.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_enable || (i_clear && !i_keep)) begin
      release_r      <= '0;
      release_done_r <= '0;
    end else if (i_resume) begin
      release_done_r <= '0;
      for (int i = 0; i < CHAIN_MAX; i++) begin
        if (3'(i) < i_resume_sb.state.chain_len) release_r[i] <= '0;
        else if (resume_release[i].valid) release_r[i] <= resume_release[i];
      end
    end else begin
      if (i_release_next) release_done_r[release_idx] <= 1'b1;

      if (i_sb_taken) begin
        for (int i = 0; i < CHAIN_MAX; i++) begin
          if (release_done_r[i] || (i_sb_use == SB_START)) begin
            release_r[i]      <= '0;
            release_done_r[i] <= 1'b0;
          end
        end
        if (i_sb_use == SB_DROP) release_r[chain_top] <= eng_chain[chain_top];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Chain registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_enable || (i_clear && !i_keep)) begin
      eng_r            <= '0;
      img_r            <= '0;
      rec_valid_r      <= '0;
      rec_seq_r        <= '0;
      rec_tail_r       <= '0;
      rec_arenas_r     <= '0;
      committed_head_r <= '0;
      img_head_r       <= '0;
      img_tail_r       <= '0;
      taken_tail_r     <= '0;
    end else begin
      // Slot records follow every completed superblock write
      if (i_sb_good) begin
        rec_valid_r[i_sb_slot]  <= 1'b1;
        rec_seq_r[i_sb_slot]    <= i_sb_seq;
        rec_tail_r[i_sb_slot]   <= img_tail_r;
        rec_arenas_r[i_sb_slot] <= img_arenas;
      end else if (i_sb_bad) begin
        rec_arenas_r[i_sb_slot] <= rec_arenas_r[i_sb_slot] | img_arenas;
      end

      if (i_img_load) begin
        img_r <= img_nxt;
        img_head_r <= (i_sb_use == SB_COMMIT) ? i_fl_head :
                      (i_sb_use == SB_START) ? '0 : committed_head_r;
        img_tail_r <= i_fl_tail;
      end

      // The chain is taken as written even after a failed write
      if (i_sb_taken) begin
        if (i_mark_ok || (i_sb_use != SB_MARK)) eng_r <= img_r;
        taken_tail_r <= img_tail_r;
        if (i_sb_use != SB_START) committed_head_r <= img_head_r;
        else if (i_write_ok) committed_head_r <= '0;
      end

      // A restore wrote the same superblock to both slots, the given slot
      // last, so both slot records hold its tail and arenas. A kept chain
      // keeps its slot records.
      if (i_resume) begin
        eng_r            <= resume_state;
        img_r            <= resume_state;
        committed_head_r <= i_resume_sb.free.head;
        img_head_r       <= i_resume_sb.free.head;
        img_tail_r       <= i_resume_sb.free.tail;
        taken_tail_r     <= i_resume_sb.free.tail;
        if (!i_keep) begin
          rec_valid_r               <= 2'b11;
          rec_seq_r[i_resume_slot]  <= i_resume_sb.head.seq;
          rec_seq_r[!i_resume_slot] <= i_resume_sb.head.seq - 1'b1;
          rec_tail_r                <= {i_resume_sb.free.tail, i_resume_sb.free.tail};
          rec_arenas_r              <= {resume_arenas, resume_arenas};
        end
      end
    end
  end

  assign o_eng = eng_r;
  assign o_img_len = img_r.len;
  assign o_committed_head = committed_head_r;
  // A kept limit is hidden until the resume, so that the free list, reset by
  // the clear, reads no ring line while the restore engine owns the client
  assign o_limit = i_keep ? '0 : limit;
  assign o_arenas_used = arenas_used;

  // Fields that this unit does not need
  logic unused_cfg;

  assign unused_cfg = ^{i_cfg, i_resume_sb};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FJ_ASSERT
  a_chain_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      eng_r.len <= (CONSOLIDATOR_EN ? 3'(CHAIN_MAX) : 3'(CHAIN_APPLY)))
  else $error("fj_commit: chain too long");

  a_base_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (eng_r.len != '0) |-> (eng_r.base_valid || eng_r.chain[0].full))
  else $error("fj_commit: base not valid and entry 0 not full");

  a_drop_place :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_sb_taken && (i_sb_use == SB_DROP)) |-> !release_r[chain_top].valid)
  else $error("fj_commit: dropped entry meets a pending release");
`endif

endmodule
