// =============================================================================
// fj_commit.sv : redo commit controller and metadata committer
// =============================================================================

module fj_commit
  import fj_cpr_pkg::*;
  import fj_copier_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  cfg_t i_cfg,
    input  logic i_enable,
    input  logic i_start,
    output logic o_start_done,
    output logic o_start_fail,

    // Scheduler
    input  logic i_redo_boundary,
    input  gen_t i_gen,
    input  logic i_mid,
    output logic o_hold_commit,
    output logic o_hold_job,
    input  logic i_overrun,
    output logic o_force_redo,

    // Walker
    input  logic  i_prev_valid,
    input  slot_t i_prev_slot,
    input  gen_t  i_prev_gen,
    input  node_t i_prev_int_count,
    input  node_t i_prev_leaf_count,
    input  logic  i_prev_synced,
    input  logic  i_prev_flushed,
    output logic  o_fwd_done,
    output logic  o_prev_drop,
    input  logic  i_trie_lost,

    // Allocator
    output logic  o_alloc_valid,
    output mptr_t o_alloc_ptr,
    output logic  o_alloc_exhausted,
    input  logic  i_alloc_take,

    // Copier jobs
    output logic       o_cjob_valid,
    input  logic       i_cjob_ready,
    output copy_job_t  o_cjob,
    input  logic       i_cjob_done,
    input  copy_stat_e i_cjob_status,
    output logic       o_cabort,

    // Apply engine
    output logic       o_apply_start,
    output chain_ent_t o_apply_entry,
    output logic       o_apply_base_valid,
    output logic       o_apply_base_area,
    input  logic       i_apply_done,
    input  logic       i_apply_mram_err,
    input  logic       i_apply_node_bad,
    input  logic       i_apply_lost,
    input  line_t      i_apply_lost_line,

    // Returns from copier and apply engine
    input  logic  i_ret_valid,
    output logic  o_ret_ready,
    input  mptr_t i_ret_ptr,

    // Forwards
    input logic i_fwd_idle,
    input logic i_fwd_err,
    input logic i_fwd_exhausted,

    // Rollback across a redo boundary
    input  logic i_rb_cross,
    output logic o_rb_cross_done,
    input  logic i_rb_done,

    // Status and events
    output logic     [15:0] o_redo_status,
    output logic     [63:0] o_sb_seq,
    output logic     [31:0] o_redo_gen,
    output logic     [31:0] o_free_places,
    output logic            o_ev_valid,
    input  logic            i_ev_ready,
    output log_ent_t        o_ev,
    output logic            o_irq_commit,
    output logic            o_irq_abort,
    output logic            o_irq_point_lost,
    output logic            o_cnt_commit,
    output logic            o_cnt_abort,
    output logic            o_cnt_ring_bad,

    // MRAM client
    output logic   o_mram_aw_valid,
    input  logic   i_mram_aw_ready,
    output mem_a_t o_mram_aw,
    output logic   o_mram_w_valid,
    input  logic   i_mram_w_ready,
    output mem_w_t o_mram_w,
    input  logic   i_mram_b_valid,
    input  mem_b_t i_mram_b,
    output logic   o_mram_ar_valid,
    input  logic   i_mram_ar_ready,
    output mem_a_t o_mram_ar,
    input  logic   i_mram_r_valid,
    input  mem_r_t i_mram_r,

    // DRAM read client
    output logic   o_dram_ar_valid,
    input  logic   i_dram_ar_ready,
    output mem_a_t o_dram_ar,
    input  logic   i_dram_r_valid,
    input  mem_r_t i_dram_r,

    output logic o_idle
);

  localparam int unsigned CHAIN_APPLY = CHAIN_MAX_NOCONS + 1;
  localparam logic [1:0] DRAM_IID_COMMIT = 2'b11;
  localparam logic [3:0] SETTLE_CYCLES = 4'd8;

  typedef enum logic [4:0] {
    C_OFF,
    C_SCAN,
    C_FORMAT,
    C_IDLE,
    C_JOB_ISSUE,
    C_JOB,
    C_SETTLE,
    C_SYNC,
    C_NODES,
    C_FLUSH,
    C_FLUSH_WAIT,
    C_SB,
    C_SB_WAIT,
    C_APPLY,
    C_ABORT_SETTLE,
    C_ABORT,
    C_HALT
  } ctl_e;

  // Purpose of a superblock write
  typedef enum logic [2:0] {
    SB_START,
    SB_COMMIT,
    SB_MARK,
    SB_FINAL,
    SB_DROP,
    SB_NONE
  } sb_use_e;

  // Engine copy of the chain and base image
  typedef struct packed {
    chain_ent_t [CHAIN_MAX-1:0] chain;
    logic [2:0]                 len;
    logic                       base_valid;
    logic                       base_area;
    gen_t                       base_gen;
    logic                       mark;
  } chain_state_t;

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  ctl_e                                  ctl_r;
  sb_use_e                               sb_use_r;
  chain_state_t                          eng_r;
  chain_state_t                          img_r;
  chain_state_t                          img_nxt;
  logic                                  started_r;
  logic                                  halted_r;
  logic                                  sb_stop_r;
  logic                                  sb_skip_r;
  logic         [       3:0]             settle_r;

  // Checkpoint of the previous trie
  logic                                  ck_active_r;
  logic                                  ck_mid_r;
  logic                                  ck_copied_r;
  logic                                  ck_sb_r;
  logic                                  ck_full_r;
  gen_t                                  ck_gen_r;
  slot_t                                 ck_slot_r;
  node_t                                 ck_ints_r;
  node_t                                 ck_leaves_r;
  logic                                  ck_latched_r;
  arena_t                                ck_arena_r;
  logic                                  committed_r;
  logic                                  cur_full_r;
  logic                                  lost_r;

  // Pending work
  logic                                  abort_pend_r;
  rabort_e                               abort_cause_r;
  logic                                  cap_pend_r;
  logic                                  fold_pend_r;
  logic                                  fold_free_r;
  logic                                  fold_wait_rb_r;
  logic                                  fold_latched_r;
  logic                                  fold_ran_r;
  logic                                  rb_pend_r;
  logic                                  apply_pend_r;
  logic                                  exh_loop_r;
  logic                                  exh_apply_r;
  logic                                  prev_drop_pend_r;
  copy_mode_e                            job_mode_r;
  logic                                  cabort_sent_r;
  logic                                  job_running;

  // Slot records for the limit rule
  logic         [       1:0]             rec_valid_r;
  logic         [       1:0][      63:0] rec_seq_r;
  fpos_t        [       1:0]             rec_tail_r;
  logic         [       1:0][ARENAS-1:0] rec_arenas_r;
  fpos_t                                 limit;
  fpos_t                                 committed_head_r;
  fpos_t                                 img_head_r;
  fpos_t                                 img_tail_r;
  logic         [ARENAS-1:0]             img_arenas;
  logic         [ARENAS-1:0]             arenas_used;
  logic                                  arena_found;
  arena_t                                arena_free;
  logic         [      31:0]             prot_lines_r;

  // Sub-unit handshakes
  logic                                  sb_scan;
  logic                                  sb_scan_done;
  logic         [      63:0]             sb_scan_seq;
  logic                                  sb_write;
  logic                                  sb_both;
  logic                                  sb_retry;
  sb_t                                   sb_image;
  logic                                  sb_write_done;
  logic                                  sb_write_ok;
  logic                                  sb_good;
  logic                                  sb_bad;
  logic                                  sb_out_slot;
  logic         [      63:0]             sb_out_seq;
  logic                                  sb_ready;
  logic                                  node_start;
  logic                                  node_done;
  logic                                  node_check_fail;
  logic                                  node_mram_err;
  logic                                  node_ready;
  logic                                  fl_format;
  logic                                  fl_format_done;
  fpos_t                                 fl_head;
  logic                                  fl_head_reset;
  fpos_t                                 fl_head_value;
  logic         [      31:0]             fl_free_places;
  logic                                  fl_flush;
  fpos_t                                 fl_tail;
  logic                                  fl_ret_idle;
  logic                                  fl_ring_bad;
  ma_t                                   fl_ring_bad_addr;
  logic                                  fl_mram_err;

  // Events raised by the controller
  logic                                  ev_commit;
  logic                                  ev_abort;
  rabort_e                               ev_abort_cause;
  logic                                  ev_applied;
  logic                                  ev_forced_apply;

  // ---------------------------------------------------------------------------
  // Protected lines and limit
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    prot_lines_r <= {
      (26'(i_cfg.region[0].pages) + 26'(i_cfg.region[1].pages) +
                      26'(i_cfg.region[2].pages) + 26'(i_cfg.region[3].pages)),
      6'd0
    };
  end

  // The limit is the tail of the older of the two slots' newest good superblocks
  always_comb begin
    if (rec_valid_r != 2'b11) limit = '0;
    else if (rec_seq_r[0] < rec_seq_r[1]) limit = rec_tail_r[0];
    else limit = rec_tail_r[1];
  end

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

  // An arena that either slot may still reference, or the engine chain, is in use
  assign img_arenas  = chain_arenas(img_r.chain, img_r.len);
  assign arenas_used = rec_arenas_r[0] | rec_arenas_r[1] | chain_arenas(eng_r.chain, eng_r.len);

  always_comb begin
    arena_found = 1'b0;
    arena_free  = '0;
    for (int a = ARENAS - 1; a >= 0; a--) begin
      if (!arenas_used[a]) begin
        arena_found = 1'b1;
        arena_free  = arena_t'(a);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Next superblock image
  // ---------------------------------------------------------------------------
  chain_ent_t                 new_entry;
  chain_ent_t [CHAIN_MAX-1:0] eng_chain;
  chain_ent_t [CHAIN_MAX-1:0] chain_nxt;
  logic       [          2:0] chain_top;
  gen_t                       top_gen;

  // Icarus takes no variable index into a struct member, so the chain is
  // indexed and rebuilt in variables of its own.
  assign eng_chain = eng_r.chain;
  assign chain_top = eng_r.len - 1'b1;
  assign top_gen   = eng_chain[chain_top].last_gen;

  always_comb begin
    new_entry           = '0;
    new_entry.valid     = 1'b1;
    new_entry.level     = CKLVL_SECOND;
    new_entry.full      = ck_full_r;
    new_entry.arena     = ck_arena_r;
    new_entry.first_gen = ck_gen_r;
    new_entry.last_gen  = ck_gen_r;
    new_entry.ints      = ck_ints_r;
    new_entry.leaves    = ck_leaves_r;
  end

  always_comb begin
    img_nxt      = eng_r;
    img_nxt.mark = 1'b0;
    chain_nxt    = eng_chain;
    case (sb_use_r)
      SB_START: begin
        img_nxt   = '0;
        chain_nxt = '0;
      end
      SB_COMMIT: begin
        chain_nxt[eng_r.len] = new_entry;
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
    sb_image                  = '0;
    sb_image.head.magic       = SB_MAGIC;
    sb_image.head.version     = SB_VERSION;
    sb_image.free.head        = img_head_r;
    sb_image.free.tail        = img_tail_r;
    sb_image.free.limit       = (sb_use_r == SB_START) ? img_tail_r : limit;
    sb_image.region_lo[0]     = i_cfg.region[0];
    sb_image.region_lo[1]     = i_cfg.region[1];
    sb_image.region_hi[0]     = i_cfg.region[2];
    sb_image.region_hi[1]     = i_cfg.region[3];
    sb_image.state.base_valid = img_r.base_valid;
    sb_image.state.base_area  = img_r.base_area;
    sb_image.state.apply_mark = img_r.mark;
    sb_image.state.apply_idx  = '0;
    sb_image.state.chain_len  = img_r.len;
    sb_image.state.base_gen   = img_r.base_gen;
    sb_image.chain            = img_r.chain;
  end

  // ---------------------------------------------------------------------------
  // Controller
  // ---------------------------------------------------------------------------
  logic ck_abortable;
  logic abort_trig;
  rabort_e abort_trig_cause;
  logic prev_ready;
  logic fold_ready;
  logic rb_now;
  logic ring_fail;
  logic mark_ok;
  logic exh_more;
  logic job_take;

  assign ck_abortable = ck_active_r && !ck_sb_r;
  assign prev_ready = i_prev_valid && i_prev_flushed && (i_prev_gen == ck_gen_r);
  assign fold_ready = fold_latched_r || prev_ready;
  assign exh_more = exh_loop_r && (eng_r.len != '0) && (fl_free_places < prot_lines_r);
  assign job_take = o_cjob_valid && i_cjob_ready;
  assign job_running = (ctl_r == C_JOB_ISSUE) || (ctl_r == C_JOB);
  assign rb_now = i_rb_cross && started_r;
  assign ring_fail = fl_mram_err && started_r;
  assign mark_ok = sb_write_done && sb_good && !sb_skip_r;

  // Abort causes, first one wins
  always_comb begin
    abort_trig = 1'b1;
    abort_trig_cause = RABORT_NONE;
    if (i_trie_lost) abort_trig_cause = RABORT_LOST;
    else if (i_fwd_err) abort_trig_cause = RABORT_MRAM;
    else if (i_fwd_exhausted) abort_trig_cause = RABORT_EXHAUST;
    else if (i_overrun) abort_trig_cause = RABORT_OVERRUN;
    else if (i_rb_cross) abort_trig_cause = RABORT_ROLLBACK;
    else if ((ctl_r == C_JOB) && (job_mode_r == JOB_COPY) && i_cjob_done) begin
      case (i_cjob_status)
        COPY_EXHAUSTED: abort_trig_cause = RABORT_EXHAUST;
        COPY_MRAM_ERR: abort_trig_cause = RABORT_MRAM;
        COPY_NODE_BAD: abort_trig_cause = RABORT_CHECK;
        default: abort_trig = 1'b0;
      endcase
    end else if ((ctl_r == C_NODES) && node_done && (node_check_fail || node_mram_err)) begin
      abort_trig_cause = rabort_e'(node_mram_err ? RABORT_MRAM : RABORT_CHECK);
    end else if ((ctl_r == C_SYNC) && !arena_found) begin
      abort_trig_cause = RABORT_EXHAUST;
    end else begin
      abort_trig = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_enable) begin
      ctl_r            <= C_OFF;
      sb_use_r         <= SB_START;
      eng_r            <= '0;
      img_r            <= '0;
      started_r        <= 1'b0;
      halted_r         <= 1'b0;
      sb_stop_r        <= 1'b0;
      sb_skip_r        <= 1'b0;
      settle_r         <= '0;
      ck_active_r      <= 1'b0;
      ck_mid_r         <= 1'b0;
      ck_copied_r      <= 1'b0;
      ck_sb_r          <= 1'b0;
      ck_full_r        <= 1'b0;
      ck_gen_r         <= '0;
      ck_slot_r        <= '0;
      ck_ints_r        <= '0;
      ck_leaves_r      <= '0;
      ck_latched_r     <= 1'b0;
      ck_arena_r       <= '0;
      committed_r      <= 1'b0;
      cur_full_r       <= 1'b0;
      lost_r           <= 1'b0;
      abort_pend_r     <= 1'b0;
      abort_cause_r    <= RABORT_NONE;
      cap_pend_r       <= 1'b0;
      fold_pend_r      <= 1'b0;
      fold_free_r      <= 1'b0;
      fold_wait_rb_r   <= 1'b0;
      fold_latched_r   <= 1'b0;
      fold_ran_r       <= 1'b0;
      rb_pend_r        <= 1'b0;
      apply_pend_r     <= 1'b0;
      exh_loop_r       <= 1'b0;
      exh_apply_r      <= 1'b0;
      prev_drop_pend_r <= 1'b0;
      job_mode_r       <= JOB_COPY;
      cabort_sent_r    <= 1'b0;
      rec_valid_r      <= '0;
      rec_seq_r        <= '0;
      rec_tail_r       <= '0;
      rec_arenas_r     <= '0;
      committed_head_r <= '0;
      img_head_r       <= '0;
      img_tail_r       <= '0;
      o_fwd_done       <= 1'b0;
      o_start_done     <= 1'b0;
      o_start_fail     <= 1'b0;
      o_force_redo     <= 1'b0;
      o_prev_drop      <= 1'b0;
      o_cabort         <= 1'b0;
      o_apply_start    <= 1'b0;
      o_rb_cross_done  <= 1'b0;
      ev_commit        <= 1'b0;
      ev_abort         <= 1'b0;
      ev_abort_cause   <= RABORT_NONE;
      ev_applied       <= 1'b0;
      ev_forced_apply  <= 1'b0;
    end else begin
      o_start_done    <= 1'b0;
      o_start_fail    <= 1'b0;
      o_force_redo    <= 1'b0;
      o_prev_drop     <= 1'b0;
      o_cabort        <= 1'b0;
      o_apply_start   <= 1'b0;
      o_rb_cross_done <= 1'b0;
      ev_commit       <= 1'b0;
      ev_abort        <= 1'b0;
      ev_applied      <= 1'b0;
      ev_forced_apply <= 1'b0;

      // Slot records follow every completed superblock write
      if (sb_good) begin
        rec_valid_r[sb_out_slot]  <= 1'b1;
        rec_seq_r[sb_out_slot]    <= sb_out_seq;
        rec_tail_r[sb_out_slot]   <= img_tail_r;
        rec_arenas_r[sb_out_slot] <= img_arenas;
      end else if (sb_bad) begin
        rec_arenas_r[sb_out_slot] <= rec_arenas_r[sb_out_slot] | img_arenas;
      end

      // Redo boundary
      if (i_redo_boundary && started_r) begin
        o_fwd_done   <= halted_r;
        committed_r  <= 1'b0;
        ck_latched_r <= 1'b0;
        ck_copied_r  <= 1'b0;
        ck_sb_r      <= 1'b0;
        ck_mid_r     <= i_mid;
        ck_gen_r     <= i_gen - 1'b1;
        ck_full_r    <= cur_full_r;
        cur_full_r   <= 1'b0;
        fold_ran_r   <= 1'b0;
        // A full chain cannot take the next commit, so the marked superblock
        // that was stopped by write errors is tried again here
        if (apply_pend_r) sb_stop_r <= 1'b0;
        if (lost_r) begin
          lost_r      <= 1'b0;
          cap_pend_r  <= 1'b1;
          ck_active_r <= 1'b0;
        end else begin
          ck_active_r <= !halted_r;
        end
      end else if (i_mid) begin
        ck_mid_r <= 1'b1;
      end

      // Lost trie: no fold into it, a capture follows its boundary
      if (i_trie_lost && started_r) begin
        lost_r         <= 1'b1;
        fold_pend_r    <= 1'b0;
        fold_wait_rb_r <= 1'b0;
        cap_pend_r     <= 1'b0;
      end

      // Abort requests of the checkpoint in progress
      if (abort_trig && ck_abortable && !abort_pend_r) begin
        abort_pend_r  <= 1'b1;
        abort_cause_r <= abort_trig_cause;
      end

      // Rollback across the boundary, answered once the abort or drop is done
      if (rb_now) rb_pend_r <= 1'b1;
      if (i_rb_cross && !started_r) o_rb_cross_done <= 1'b1;
      if (i_rb_done) fold_wait_rb_r <= 1'b0;

      // A failed ring write must never lie before a published tail
      if (ring_fail && !halted_r) begin
        halted_r       <= 1'b1;
        ev_abort       <= 1'b1;
        ev_abort_cause <= RABORT_MRAM;
      end

      case (ctl_r)
        C_OFF: begin
          if (i_start) begin
            started_r <= 1'b0;
            ctl_r     <= C_SCAN;
          end
        end

        // Start: scan both slots, format the ring, two empty superblocks
        C_SCAN: begin
          if (sb_scan_done) ctl_r <= C_FORMAT;
        end

        C_FORMAT: begin
          if (fl_format_done) begin
            sb_use_r <= SB_START;
            ctl_r    <= C_FLUSH;
          end
        end

        C_IDLE: begin
          if (halted_r) begin
            ctl_r <= C_HALT;
          end else if (abort_pend_r) begin
            o_fwd_done <= 1'b1;
            settle_r   <= SETTLE_CYCLES;
            ctl_r      <= C_ABORT_SETTLE;
          end else if (rb_pend_r && ck_abortable) begin
            abort_pend_r  <= 1'b1;
            abort_cause_r <= RABORT_ROLLBACK;
          end else if (rb_pend_r && committed_r) begin
            sb_use_r <= SB_DROP;
            ctl_r    <= C_FLUSH;
          end else if (rb_pend_r) begin
            // A fold of T(g) that already ran is repeated after the replay
            rb_pend_r       <= 1'b0;
            o_rb_cross_done <= 1'b1;
            fold_wait_rb_r  <= 1'b1;
            if (!lost_r && (ck_latched_r || fold_ran_r) && !fold_pend_r) begin
              fold_pend_r    <= 1'b1;
              fold_free_r    <= 1'b0;
              fold_latched_r <= 1'b1;
            end
          end else if (!sb_stop_r &&
                       (apply_pend_r || (exh_more && !fold_pend_r && !cap_pend_r))) begin
            apply_pend_r <= 1'b0;
            exh_apply_r  <= !apply_pend_r;
            sb_use_r     <= SB_MARK;
            ctl_r        <= C_FLUSH;
          end else if (cap_pend_r && !fold_wait_rb_r) begin
            cap_pend_r <= 1'b0;
            job_mode_r <= JOB_CAPTURE;
            ctl_r      <= C_JOB_ISSUE;
          end else if (fold_pend_r && !fold_wait_rb_r && fold_ready) begin
            fold_pend_r    <= 1'b0;
            fold_latched_r <= 1'b1;
            job_mode_r     <= copy_mode_e'(fold_free_r ? JOB_FOLD_FREE : JOB_FOLD);
            if (!fold_latched_r) begin
              ck_slot_r   <= i_prev_slot;
              ck_ints_r   <= i_prev_int_count;
              ck_leaves_r <= i_prev_leaf_count;
            end
            ctl_r <= C_JOB_ISSUE;
          end else if (prev_drop_pend_r && !fold_pend_r) begin
            prev_drop_pend_r <= 1'b0;
            o_prev_drop      <= 1'b1;
          end else if (ck_active_r && ck_mid_r && !ck_copied_r && prev_ready &&
                       (eng_r.len != 3'(CHAIN_APPLY))) begin
            ck_copied_r  <= 1'b1;
            ck_latched_r <= 1'b1;
            ck_slot_r    <= i_prev_slot;
            ck_ints_r    <= i_prev_int_count;
            ck_leaves_r  <= i_prev_leaf_count;
            job_mode_r   <= JOB_COPY;
            ctl_r        <= C_JOB_ISSUE;
          end
          if (!exh_more && !apply_pend_r && !fold_pend_r) exh_loop_r <= 1'b0;
        end

        C_JOB_ISSUE: begin
          cabort_sent_r <= 1'b0;
          if (job_take) ctl_r <= C_JOB;
        end

        C_JOB: begin
          if (job_mode_r == JOB_COPY && (abort_pend_r || halted_r) && !cabort_sent_r) begin
            o_cabort      <= 1'b1;
            cabort_sent_r <= 1'b1;
          end
          if (i_cjob_done) begin
            sb_use_r <= SB_NONE;
            if (job_mode_r == JOB_CAPTURE) cur_full_r <= 1'b1;
            if ((job_mode_r != JOB_COPY) && (i_cjob_status == COPY_NODE_BAD)) cur_full_r <= 1'b1;
            if (job_mode_r == JOB_FOLD) fold_ran_r <= 1'b1;
            if ((job_mode_r == JOB_COPY) && (i_cjob_status == COPY_OK) && !abort_pend_r &&
                !abort_trig && !halted_r) begin
              o_fwd_done <= 1'b1;
              settle_r   <= SETTLE_CYCLES;
              ctl_r      <= C_SETTLE;
            end else if (job_mode_r == JOB_FOLD_FREE) begin
              ctl_r <= C_FLUSH;
            end else begin
              ctl_r <= C_IDLE;
            end
          end
        end

        // The walker needs a few cycles to drop o_prev_synced after o_fwd_done
        C_SETTLE: begin
          settle_r <= settle_r - 1'b1;
          if (abort_pend_r || halted_r) ctl_r <= C_IDLE;
          else if (settle_r == '0) ctl_r <= C_SYNC;
        end

        C_SYNC: begin
          if (abort_pend_r || abort_trig || halted_r) begin
            ctl_r <= C_IDLE;
          end else if (i_fwd_idle && i_prev_synced && node_ready) begin
            ck_arena_r <= arena_free;
            ctl_r      <= C_NODES;
          end
        end

        C_NODES: begin
          if (node_done) begin
            if (node_check_fail || node_mram_err || abort_pend_r) begin
              ctl_r <= C_IDLE;
            end else begin
              sb_use_r <= SB_COMMIT;
              ck_sb_r  <= 1'b1;
              ctl_r    <= C_FLUSH;
            end
          end
        end

        // A partly filled tail ring line is written before every superblock
        C_FLUSH: begin
          settle_r <= 4'd2;
          ctl_r    <= C_FLUSH_WAIT;
        end

        C_FLUSH_WAIT: begin
          if (settle_r != '0) begin
            settle_r <= settle_r - 1'b1;
          end else if (fl_ret_idle && ((sb_use_r == SB_NONE) || halted_r || ring_fail)) begin
            ctl_r <= C_IDLE;
          end else if (fl_ret_idle && sb_ready) begin
            img_r <= img_nxt;
            img_head_r <= (sb_use_r == SB_COMMIT) ? fl_head :
                          (sb_use_r == SB_START) ? '0 : committed_head_r;
            img_tail_r <= fl_tail;
            if (sb_use_r == SB_COMMIT) sb_stop_r <= 1'b0;

            // Stopped after three errors: the drop takes effect unwritten
            if (sb_stop_r && (sb_use_r != SB_COMMIT)) begin
              sb_skip_r <= 1'b1;
              ctl_r     <= C_SB_WAIT;
            end else begin
              ctl_r <= C_SB;
            end
          end
        end

        C_SB: begin
          ctl_r <= C_SB_WAIT;
        end

        C_SB_WAIT: begin
          if (sb_write_done || sb_skip_r) begin
            // The chain is taken as written even after a failed write
            if (mark_ok || (sb_use_r != SB_MARK)) eng_r <= img_r;
            if (sb_use_r != SB_START) committed_head_r <= img_head_r;
            if (!sb_skip_r && sb_retry && !sb_good) sb_stop_r <= 1'b1;
            sb_skip_r <= 1'b0;
            ctl_r     <= C_IDLE;
            case (sb_use_r)
              SB_START: begin
                if (sb_write_ok) begin
                  started_r        <= 1'b1;
                  committed_head_r <= '0;
                  cap_pend_r       <= 1'b1;
                  o_start_done     <= 1'b1;
                end else begin
                  o_start_fail <= 1'b1;
                  ctl_r        <= C_OFF;
                end
              end
              SB_COMMIT: begin
                ev_commit        <= sb_write_ok;
                ck_active_r      <= 1'b0;
                committed_r      <= 1'b1;
                prev_drop_pend_r <= 1'b1;
                apply_pend_r     <= (img_r.len == 3'(CHAIN_APPLY));
              end
              SB_MARK: begin
                if (mark_ok) begin
                  o_apply_start   <= 1'b1;
                  ev_forced_apply <= exh_apply_r;
                  ctl_r           <= C_APPLY;
                end else if (!exh_apply_r) begin
                  apply_pend_r <= 1'b1;
                end
              end
              SB_FINAL: begin
                ev_applied <= 1'b1;
              end
              default: begin
                committed_r     <= 1'b0;
                rb_pend_r       <= 1'b0;
                o_rb_cross_done <= 1'b1;
                fold_pend_r     <= 1'b1;
                fold_free_r     <= 1'b1;
                fold_latched_r  <= 1'b1;
                fold_wait_rb_r  <= 1'b1;
              end
            endcase
          end
        end

        C_APPLY: begin
          if (i_apply_done) begin
            if (i_apply_mram_err || halted_r || ring_fail) begin
              halted_r       <= 1'b1;
              ev_abort       <= !halted_r;
              ev_abort_cause <= RABORT_MRAM;
              sb_use_r       <= SB_NONE;
              ctl_r          <= C_FLUSH;
            end else begin
              sb_use_r <= SB_FINAL;
              ctl_r    <= C_FLUSH;
            end
          end
        end

        // Abort: stop forwards, wait for every write of the checkpoint
        C_ABORT_SETTLE: begin
          settle_r <= settle_r - 1'b1;
          if (settle_r == '0) ctl_r <= C_ABORT;
        end

        C_ABORT: begin
          if (i_fwd_idle && (i_prev_synced || (abort_cause_r == RABORT_LOST))) begin
            abort_pend_r   <= 1'b0;
            ck_active_r    <= 1'b0;
            ev_abort       <= 1'b1;
            ev_abort_cause <= abort_cause_r;
            ctl_r          <= C_IDLE;
            case (abort_cause_r)
              RABORT_LOST: ;
              RABORT_CHECK: begin
                cap_pend_r       <= 1'b1;
                prev_drop_pend_r <= 1'b1;
                o_force_redo     <= 1'b1;
              end
              default: begin
                fold_pend_r      <= 1'b1;
                fold_free_r      <= 1'b0;
                fold_latched_r   <= ck_latched_r;
                fold_wait_rb_r   <= (abort_cause_r == RABORT_ROLLBACK);
                prev_drop_pend_r <= 1'b1;
                o_force_redo     <= 1'b1;
              end
            endcase
            if (abort_cause_r == RABORT_EXHAUST) exh_loop_r <= 1'b1;

            // A rollback that met an abort of any cause is answered here
            if (rb_pend_r || rb_now) begin
              rb_pend_r       <= 1'b0;
              o_rb_cross_done <= 1'b1;
              fold_wait_rb_r  <= (abort_cause_r != RABORT_LOST);
            end
          end
        end

        // An apply whose writes failed leaves the marked superblock current
        default: begin
          o_fwd_done  <= 1'b1;
          ck_active_r <= 1'b0;
          if ((rb_pend_r || rb_now) && i_fwd_idle) begin
            rb_pend_r       <= 1'b0;
            o_rb_cross_done <= 1'b1;
          end
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Sub-unit requests
  // ---------------------------------------------------------------------------
  assign sb_scan = (ctl_r == C_OFF) && i_start && i_enable;
  assign fl_format = (ctl_r == C_SCAN) && sb_scan_done;
  assign fl_head_reset = ((ctl_r == C_SCAN) && sb_scan_done) ||
      ((ctl_r == C_ABORT) && i_fwd_idle && (i_prev_synced || (abort_cause_r == RABORT_LOST)));
  assign fl_head_value = (ctl_r == C_SCAN) ? '0 : committed_head_r;
  assign fl_flush = (ctl_r == C_FLUSH);
  assign sb_write = (ctl_r == C_SB);
  assign sb_both = (sb_use_r == SB_START) || (sb_use_r == SB_DROP);
  assign sb_retry = (sb_use_r != SB_START);
  assign node_start    = (ctl_r == C_SYNC) && !abort_pend_r && !abort_trig && i_fwd_idle &&
      i_prev_synced && node_ready;

  assign o_cjob_valid = (ctl_r == C_JOB_ISSUE);
  assign o_cjob.mode = job_mode_r;
  assign o_cjob.slot = ck_slot_r;
  assign o_cjob.int_count = ck_ints_r;
  assign o_cjob.leaf_count = ck_leaves_r;

  assign o_apply_entry = eng_r.chain[0];
  assign o_apply_base_valid = eng_r.base_valid;
  assign o_apply_base_area = eng_r.base_area;

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  logic        sb_slot_r;
  logic [63:0] sb_seq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sb_slot_r <= 1'b0;
      sb_seq_r  <= '0;
    end else begin
      if (sb_good || sb_bad) sb_slot_r <= sb_out_slot;
      if (sb_good) sb_seq_r <= sb_out_seq;
    end
  end

  assign o_hold_commit = ck_active_r;

  // A halted controller serves nothing, so it must not hold the boundary either
  assign o_hold_job = !halted_r && (cap_pend_r || fold_pend_r || rb_pend_r ||
      (!sb_stop_r && (apply_pend_r || exh_more)) || (job_running && (job_mode_r != JOB_COPY)) || (ctl_r == C_APPLY) ||
      ((ctl_r != C_IDLE) && (ctl_r != C_OFF) && !ck_active_r));

  always_comb begin
    o_redo_status = '0;
    o_redo_status[RST_CHAIN_LSB+:3] = eng_r.len;
    o_redo_status[RST_BASE_VALID] = eng_r.base_valid;
    o_redo_status[RST_BASE_AREA] = eng_r.base_area;
    o_redo_status[RST_APPLY_MARK] = eng_r.mark;
    o_redo_status[RST_WINDOW] = ck_active_r && !o_fwd_done;
    o_redo_status[RST_COPYING] = job_running && (job_mode_r == JOB_COPY);
    o_redo_status[RST_COMMITTING] = ck_active_r && ((ctl_r == C_NODES) || ck_sb_r);
    o_redo_status[RST_APPLYING]           = (ctl_r == C_APPLY) ||
        ((sb_use_r == SB_MARK || sb_use_r == SB_FINAL) && (ctl_r == C_SB_WAIT || ctl_r == C_FLUSH_WAIT));
    o_redo_status[RST_FOLDING]            = job_running &&
        ((job_mode_r == JOB_FOLD) || (job_mode_r == JOB_FOLD_FREE));
    o_redo_status[RST_CAPTURE] = job_running && (job_mode_r == JOB_CAPTURE);
    o_redo_status[RST_SB_SLOT] = sb_slot_r;
  end

  assign o_sb_seq = sb_seq_r;
  assign o_redo_gen = {eng_r.base_gen, (eng_r.len == '0) ? 16'd0 : top_gen};
  assign o_free_places = fl_free_places;
  assign o_idle = ((ctl_r == C_IDLE) || (ctl_r == C_OFF) || (ctl_r == C_HALT)) && !o_hold_job &&
      !ck_active_r && fl_ret_idle && node_ready && sb_ready;

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  fj_commit_ev u_ev (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_commit        (ev_commit),
      .i_commit_gen    (top_gen),
      .i_commit_seq    (sb_seq_r[PA_W-1:0]),
      .i_abort         (ev_abort),
      .i_abort_cause   (ev_abort_cause),
      .i_abort_counted (!halted_r),
      .i_applied       (ev_applied),
      .i_base_gen      (eng_r.base_gen),
      .i_forced_apply  (ev_forced_apply),
      .i_sb_bad        (sb_bad),
      .i_ring_bad      (fl_ring_bad),
      .i_ring_bad_addr (fl_ring_bad_addr),
      .i_lost          (i_apply_lost),
      .i_lost_line     (i_apply_lost_line),
      .o_valid         (o_ev_valid),
      .i_ready         (i_ev_ready),
      .o_ev            (o_ev),
      .o_irq_commit    (o_irq_commit),
      .o_irq_abort     (o_irq_abort),
      .o_irq_point_lost(o_irq_point_lost),
      .o_cnt_commit    (o_cnt_commit),
      .o_cnt_abort     (o_cnt_abort),
      .o_cnt_ring_bad  (o_cnt_ring_bad)
  );

  // ---------------------------------------------------------------------------
  // Sub-units
  // ---------------------------------------------------------------------------
  logic   [2:0] m_aw_valid;
  logic   [2:0] m_aw_ready;
  mem_a_t [2:0] m_aw;
  logic   [2:0] m_w_valid;
  logic   [2:0] m_w_ready;
  mem_w_t [2:0] m_w;
  logic   [2:0] m_b_valid;
  logic   [2:0] m_ar_valid;
  logic   [2:0] m_ar_ready;
  mem_a_t [2:0] m_ar;
  logic   [2:0] m_r_valid;
  mem_a_t       node_dram_ar;

  fj_commit_node u_node (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (i_cfg),
      .i_start        (node_start),
      .i_slot         (ck_slot_r),
      .i_arena        (arena_free),
      .i_gen          (ck_gen_r),
      .i_int_count    (ck_ints_r),
      .i_leaf_count   (ck_leaves_r),
      .o_done         (node_done),
      .o_check_fail   (node_check_fail),
      .o_mram_err     (node_mram_err),
      .o_ready        (node_ready),
      .o_dram_ar_valid(o_dram_ar_valid),
      .i_dram_ar_ready(i_dram_ar_ready),
      .o_dram_ar      (node_dram_ar),
      .i_dram_r_valid (i_dram_r_valid),
      .i_dram_r       (i_dram_r),
      .o_mram_aw_valid(m_aw_valid[0]),
      .i_mram_aw_ready(m_aw_ready[0]),
      .o_mram_aw      (m_aw[0]),
      .o_mram_w_valid (m_w_valid[0]),
      .i_mram_w_ready (m_w_ready[0]),
      .o_mram_w       (m_w[0]),
      .i_mram_b_valid (m_b_valid[0]),
      .i_mram_b       (i_mram_b)
  );

  always_comb begin
    o_dram_ar    = node_dram_ar;
    o_dram_ar.id = {DRAM_IID_COMMIT, node_dram_ar.id[3:0]};
  end

  assign m_ar_valid[0] = 1'b0;
  assign m_ar[0]       = '0;

  fj_commit_sb u_sb (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_scan         (sb_scan),
      .o_scan_done    (sb_scan_done),
      .o_scan_seq     (sb_scan_seq),
      .i_write        (sb_write),
      .i_sb           (sb_image),
      .i_both         (sb_both),
      .i_retry        (sb_retry),
      .o_write_done   (sb_write_done),
      .o_write_ok     (sb_write_ok),
      .o_good         (sb_good),
      .o_bad          (sb_bad),
      .o_out_slot     (sb_out_slot),
      .o_out_seq      (sb_out_seq),
      .o_ready        (sb_ready),
      .o_mram_aw_valid(m_aw_valid[1]),
      .i_mram_aw_ready(m_aw_ready[1]),
      .o_mram_aw      (m_aw[1]),
      .o_mram_w_valid (m_w_valid[1]),
      .i_mram_w_ready (m_w_ready[1]),
      .o_mram_w       (m_w[1]),
      .i_mram_b_valid (m_b_valid[1]),
      .i_mram_b       (i_mram_b),
      .o_mram_ar_valid(m_ar_valid[1]),
      .i_mram_ar_ready(m_ar_ready[1]),
      .o_mram_ar      (m_ar[1]),
      .i_mram_r_valid (m_r_valid[1]),
      .i_mram_r       (i_mram_r)
  );

  fj_freelist u_free (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cfg            (i_cfg),
      .i_format         (fl_format),
      .o_format_done    (fl_format_done),
      .o_alloc_valid    (o_alloc_valid),
      .o_alloc_ptr      (o_alloc_ptr),
      .o_alloc_exhausted(o_alloc_exhausted),
      .i_alloc_take     (i_alloc_take),
      .o_head           (fl_head),
      .i_head_reset     (fl_head_reset),
      .i_head_value     (fl_head_value),
      .i_limit          (limit),
      .o_free_places    (fl_free_places),
      .i_ret_valid      (i_ret_valid),
      .o_ret_ready      (o_ret_ready),
      .i_ret_ptr        (i_ret_ptr),
      .i_ret_flush      (fl_flush),
      .o_tail           (fl_tail),
      .o_ret_idle       (fl_ret_idle),
      .o_ring_bad       (fl_ring_bad),
      .o_ring_bad_addr  (fl_ring_bad_addr),
      .o_mram_err       (fl_mram_err),
      .o_mram_aw_valid  (m_aw_valid[2]),
      .i_mram_aw_ready  (m_aw_ready[2]),
      .o_mram_aw        (m_aw[2]),
      .o_mram_w_valid   (m_w_valid[2]),
      .i_mram_w_ready   (m_w_ready[2]),
      .o_mram_w         (m_w[2]),
      .i_mram_b_valid   (m_b_valid[2]),
      .i_mram_b         (i_mram_b),
      .o_mram_ar_valid  (m_ar_valid[2]),
      .i_mram_ar_ready  (m_ar_ready[2]),
      .o_mram_ar        (m_ar[2]),
      .i_mram_r_valid   (m_r_valid[2]),
      .i_mram_r         (i_mram_r)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  fj_commit_mux #(
      .N(3)
  ) u_mux (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_aw_valid(m_aw_valid),
      .o_aw_ready(m_aw_ready),
      .i_aw      (m_aw),
      .i_w_valid (m_w_valid),
      .o_w_ready (m_w_ready),
      .i_w       (m_w),
      .o_b_valid (m_b_valid),
      .i_ar_valid(m_ar_valid),
      .o_ar_ready(m_ar_ready),
      .i_ar      (m_ar),
      .o_r_valid (m_r_valid),
      .o_aw_valid(o_mram_aw_valid),
      .i_aw_ready(i_mram_aw_ready),
      .o_aw      (o_mram_aw),
      .o_w_valid (o_mram_w_valid),
      .i_w_ready (i_mram_w_ready),
      .o_w       (o_mram_w),
      .i_b_valid (i_mram_b_valid),
      .i_b       (i_mram_b),
      .o_ar_valid(o_mram_ar_valid),
      .i_ar_ready(i_mram_ar_ready),
      .o_ar      (o_mram_ar),
      .i_r_valid (i_mram_r_valid),
      .i_r       (i_mram_r)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Inputs and fields that this unit does not need
  logic unused_inputs;

  assign unused_inputs = ^{i_apply_node_bad, sb_scan_seq, m_r_valid[0], m_ar_ready[0]};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FJ_ASSERT
  a_chain_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) eng_r.len <= 3'(CHAIN_APPLY))
  else $error("fj_commit: chain longer than five entries");

  a_job_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_cjob_valid && !i_cjob_ready) |=> (o_cjob_valid && $stable(
      o_cjob
  )))
  else $error("fj_commit: copier job changed while stalled");

  a_job_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cjob_done |-> (ctl_r == C_JOB))
  else $error("fj_commit: copier done with no job running");

  a_apply_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_apply_done |-> (ctl_r == C_APPLY))
  else $error("fj_commit: apply done with no apply running");

  a_arena_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) node_start |-> !arenas_used[arena_free])
  else $error("fj_commit: arena still referenced");

  a_sb_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (ctl_r == C_SB) |-> !sb_stop_r)
  else $error("fj_commit: superblock issued after three errors");

  a_sb_halted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (ctl_r == C_SB) |-> !halted_r)
  else $error("fj_commit: superblock issued while halted");

  a_drop_nonempty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((ctl_r == C_SB) && (sb_use_r == SB_DROP)) |-> (eng_r.len != '0))
  else $error("fj_commit: drop with an empty chain");

  a_base_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (eng_r.len != '0) |-> (eng_r.base_valid || eng_r.chain[0].full))
  else $error("fj_commit: base not valid and entry 0 not full");
`endif

endmodule
