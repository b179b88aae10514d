// =============================================================================
// fj_commit.sv : redo commit controller and metadata committer
// =============================================================================

module fj_commit
  import fj_cpr_pkg::*;
  import fj_copier_pkg::*;
  import fj_commit_pkg::*;
#(
    parameter bit CONSOLIDATOR_EN = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,

    input  cfg_t i_cfg,
    input  logic i_enable,
    input  logic i_stop,
    input  logic i_clear,
    input  logic i_start,
    output logic o_start_done,
    output logic o_start_fail,

    // Resume from a restored superblock, taken while o_idle is high. With
    // i_keep a clear leaves the chain in place and a resume goes on from it.
    input logic i_resume,
    input sb_t i_resume_sb,
    input logic i_resume_slot,
    input mptr_t [RING_PTRS-1:0] i_resume_ring,
    input logic i_keep,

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
    input  logic  i_trie_lost_level,

    // Allocator
    output logic  o_alloc_valid,
    output mptr_t o_alloc_ptr,
    output logic  o_alloc_exhausted,
    input  logic  i_alloc_take,
    output logic  o_alloc_reset,

    // Copier jobs
    output logic       o_cjob_valid,
    input  logic       i_cjob_ready,
    output copy_job_t  o_cjob,
    input  logic       i_cjob_done,
    input  copy_stat_e i_cjob_status,
    output logic       o_cabort,

    // Apply engine
    output logic       o_apply_start,
    output logic       o_apply_return_only,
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

    // Lost lines of a merge
    output logic      o_fold_valid,
    input  logic      i_fold_ready,
    output fold_req_t o_fold,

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


  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  chain_state_t              eng;
  logic         [       2:0] img_len;
  gen_t                      top_gen;
  fpos_t                     committed_head;
  fpos_t                     limit;
  logic                      arena_found;
  arena_t                    arena_free;
  logic         [ARENAS-1:0] arenas_used;
  sb_use_e                   sb_use;
  chain_ent_t                new_entry;
  logic                      img_load;
  logic                      sb_taken;
  logic                      mark_ok;
  slot_t                     ck_slot;
  gen_t                      ck_gen;
  node_t                     ck_ints;
  node_t                     ck_leaves;
  logic                      halted;
  logic                      sb_slot;
  logic                      resume;
  logic                      release_pend;
  logic                      release_next;
  chain_ent_t                release_entry;

  // Sub-unit handshakes
  logic                      sb_scan;
  logic                      sb_scan_done;
  logic                      sb_write;
  logic                      sb_both;
  logic                      sb_retry;
  sb_t                       sb_image;
  logic                      sb_write_done;
  logic                      sb_write_ok;
  logic                      sb_good;
  logic                      sb_bad;
  logic                      sb_out_slot;
  logic         [      63:0] sb_out_seq;
  logic                      sb_ready;
  logic                      sb_unstop;
  logic                      sb_stop;
  logic                      ring_fail;
  logic                      step_none;
  logic                      node_start;
  logic                      node_done;
  logic                      node_check_fail;
  logic                      node_mram_err;
  logic                      node_ready;
  logic                      fl_format;
  logic                      fl_format_done;
  fpos_t                     fl_head;
  logic                      fl_head_reset;
  fpos_t                     fl_head_value;
  logic         [      31:0] fl_free_places;
  logic                      fl_flush;
  fpos_t                     fl_tail;
  logic                      fl_ret_idle;
  logic                      fl_ring_bad;
  ma_t                       fl_ring_bad_addr;
  logic                      fl_mram_err;

  // Controller view and status decode
  ctl_view_t                 ctl_view;
  logic                      abort_trig;
  rabort_e                   abort_cause;
  logic                      exh_more;
  sb_use_e                   exh_use;
  logic                      job_running;
  logic                      sb_step;

  // Events raised by the controller
  logic                      ev_commit;
  logic                      ev_abort;
  rabort_e                   ev_abort_cause;
  logic                      ev_applied;
  logic                      ev_forced_apply;
  logic                      ev_node_lost;

  // Consolidator
  step_e                     step;
  chain_ent_t                step_a;
  chain_ent_t                step_b;
  logic         [       1:0] step_level;
  logic                      step_end;
  sb_use_e                   step_use;
  ctl_e                      step_next;
  logic                      merge_start;
  logic                      merge_done;
  logic                      merge_mram_err;
  logic                      merge_node_bad;
  chain_ent_t                merge_result;
  logic                      lost;
  line_t                     lost_line;

  assign resume = i_resume && i_enable && !i_stop && !i_clear;

  // Resume image: the restored superblock, or the kept chain after a failed
  // restore
  sb_t                       cur_sb;
  logic                      cur_slot;
  sb_t                       resume_sb;
  logic                      resume_slot;
  mptr_t     [RING_PTRS-1:0] resume_ring;

  assign resume_sb   = i_keep ? cur_sb : i_resume_sb;
  assign resume_slot = i_keep ? cur_slot : i_resume_slot;
  assign resume_ring = i_keep ? '0 : i_resume_ring;

  // ---------------------------------------------------------------------------
  // Controller
  // ---------------------------------------------------------------------------
  fj_commit_ctl #(
      .CONSOLIDATOR_EN(CONSOLIDATOR_EN)
  ) u_ctl (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_enable         (i_enable),
      .i_stop           (i_stop),
      .i_clear          (i_clear),
      .i_start          (i_start),
      .o_start_done     (o_start_done),
      .o_start_fail     (o_start_fail),
      .i_resume         (resume),
      .i_resume_mark    (resume_sb.state.apply_mark),
      .i_resume_len     (resume_sb.state.chain_len),
      .i_keep           (i_keep),
      .i_redo_boundary  (i_redo_boundary),
      .i_gen            (i_gen),
      .i_mid            (i_mid),
      .o_force_redo     (o_force_redo),
      .i_prev_valid     (i_prev_valid),
      .i_prev_slot      (i_prev_slot),
      .i_prev_gen       (i_prev_gen),
      .i_prev_int_count (i_prev_int_count),
      .i_prev_leaf_count(i_prev_leaf_count),
      .i_prev_synced    (i_prev_synced),
      .i_prev_flushed   (i_prev_flushed),
      .o_fwd_done       (o_fwd_done),
      .o_prev_drop      (o_prev_drop),
      .i_trie_lost      (i_trie_lost),
      .i_trie_lost_level(i_trie_lost_level),
      .o_cjob_valid     (o_cjob_valid),
      .i_cjob_ready     (i_cjob_ready),
      .o_cjob           (o_cjob),
      .i_cjob_done      (i_cjob_done),
      .i_cjob_status    (i_cjob_status),
      .o_cabort         (o_cabort),
      .o_apply_start    (o_apply_start),
      .i_apply_done     (i_apply_done),
      .i_apply_mram_err (i_apply_mram_err),
      .i_release_pend   (release_pend),
      .o_release_next   (release_next),
      .i_step_end       (step_end),
      .i_step_use       (step_use),
      .i_step_next      (step_next),
      .o_merge_start    (merge_start),
      .i_merge_done     (merge_done),
      .i_merge_mram_err (merge_mram_err),
      .i_merge_node_bad (merge_node_bad),
      .i_fwd_idle       (i_fwd_idle),
      .i_abort_trig     (abort_trig),
      .i_abort_cause    (abort_cause),
      .i_exh_more       (exh_more),
      .i_exh_use        (exh_use),
      .i_rb_cross       (i_rb_cross),
      .o_rb_cross_done  (o_rb_cross_done),
      .i_rb_done        (i_rb_done),
      .i_eng            (eng),
      .i_img_len        (img_len),
      .i_committed_head (committed_head),
      .i_arena_free     (arena_free),
      .o_sb_use         (sb_use),
      .o_entry          (new_entry),
      .o_ck_slot        (ck_slot),
      .o_ck_gen         (ck_gen),
      .o_ck_int_count   (ck_ints),
      .o_ck_leaf_count  (ck_leaves),
      .o_sb_scan        (sb_scan),
      .i_sb_scan_done   (sb_scan_done),
      .o_sb_unstop      (sb_unstop),
      .o_ring_fail      (ring_fail),
      .i_step_none      (step_none),
      .i_sb_taken       (sb_taken),
      .i_sb_write_ok    (sb_write_ok),
      .i_mark_ok        (mark_ok),
      .i_sb_stop        (sb_stop),
      .o_node_start     (node_start),
      .i_node_done      (node_done),
      .i_node_check_fail(node_check_fail),
      .i_node_mram_err  (node_mram_err),
      .i_node_ready     (node_ready),
      .o_fl_format      (fl_format),
      .i_fl_format_done (fl_format_done),
      .o_fl_head_reset  (fl_head_reset),
      .o_fl_head_value  (fl_head_value),
      .o_fl_flush       (fl_flush),
      .i_fl_mram_err    (fl_mram_err),
      .o_view           (ctl_view),
      .o_halted         (halted),
      .o_ev_commit      (ev_commit),
      .o_ev_abort       (ev_abort),
      .o_ev_abort_cause (ev_abort_cause),
      .o_ev_applied     (ev_applied),
      .o_ev_forced_apply(ev_forced_apply),
      .o_ev_node_lost   (ev_node_lost)
  );

  // ---------------------------------------------------------------------------
  // Chain and image
  // ---------------------------------------------------------------------------
  fj_commit_chain #(
      .CONSOLIDATOR_EN(CONSOLIDATOR_EN)
  ) u_chain (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (i_cfg),
      .i_enable        (i_enable),
      .i_clear         (i_clear),
      .i_keep          (i_keep),
      .i_resume        (resume),
      .i_resume_sb     (resume_sb),
      .i_resume_slot   (resume_slot),
      .i_sb_use        (sb_use),
      .i_entry         (new_entry),
      .i_img_load      (img_load),
      .i_sb_taken      (sb_taken),
      .i_mark_ok       (mark_ok),
      .i_write_ok      (sb_write_ok),
      .i_result        (merge_result),
      .i_sb_good       (sb_good),
      .i_sb_bad        (sb_bad),
      .i_sb_slot       (sb_out_slot),
      .i_sb_seq        (sb_out_seq),
      .i_fl_head       (fl_head),
      .i_fl_tail       (fl_tail),
      .o_eng           (eng),
      .o_img_len       (img_len),
      .o_top_gen       (top_gen),
      .o_redo_gen      (o_redo_gen),
      .o_sb_seq        (o_sb_seq),
      .o_sb_slot       (sb_slot),
      .o_committed_head(committed_head),
      .o_limit         (limit),
      .o_arena_found   (arena_found),
      .o_arena_free    (arena_free),
      .o_arenas_used   (arenas_used),
      .o_sb_image      (sb_image),
      .o_cur_sb        (cur_sb),
      .o_cur_slot      (cur_slot),
      .i_release_next  (release_next),
      .o_release_pend  (release_pend),
      .o_release_entry (release_entry),
      .o_step          (step),
      .o_step_a        (step_a),
      .o_step_b        (step_b),
      .o_step_level    (step_level)
  );

  // ---------------------------------------------------------------------------
  // Exhaustion recovery
  // ---------------------------------------------------------------------------
  fj_commit_exh u_exh (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (i_cfg),
      .i_enable     (i_enable),
      .i_clear      (i_clear),
      .i_take       (i_alloc_take && o_alloc_valid),
      .i_head_reset (fl_head_reset),
      .i_head_load  (resume || fl_format),
      .i_head_commit(img_load && (sb_use == SB_COMMIT)),
      .i_limit      (limit),
      .i_tail       (fl_tail),
      .i_loop       (ctl_view.exh_loop),
      .i_chain_len  (eng.len),
      .o_more       (exh_more),
      .o_use        (exh_use)
  );

  // A release runs the apply engine's return pass alone on a dropped entry
  assign o_apply_return_only = (ctl_view.state == C_RELEASE);
  assign o_apply_entry = o_apply_return_only ? release_entry : eng.chain[0];
  assign o_apply_base_valid = eng.base_valid;
  assign o_apply_base_area = eng.base_area;

  assign o_free_places = fl_free_places;
  assign o_alloc_reset = fl_head_reset;

  // ---------------------------------------------------------------------------
  // Abort causes, first one wins
  // ---------------------------------------------------------------------------
  always_comb begin
    abort_trig  = 1'b1;
    abort_cause = RABORT_NONE;
    if (i_trie_lost) abort_cause = RABORT_LOST;
    else if (i_fwd_err) abort_cause = RABORT_MRAM;
    else if (i_fwd_exhausted) abort_cause = RABORT_EXHAUST;
    else if (i_overrun) abort_cause = RABORT_OVERRUN;
    else if (i_rb_cross) abort_cause = RABORT_ROLLBACK;
    else if ((ctl_view.state == C_JOB) && (ctl_view.job_mode == JOB_COPY) && i_cjob_done) begin
      case (i_cjob_status)
        COPY_EXHAUSTED: abort_cause = RABORT_EXHAUST;
        COPY_MRAM_ERR: abort_cause = RABORT_MRAM;
        COPY_NODE_BAD: abort_cause = RABORT_CHECK;
        default: abort_trig = 1'b0;
      endcase
    end else if ((ctl_view.state == C_NODES) && node_done &&
                 (node_check_fail || node_mram_err)) begin
      abort_cause = rabort_e'(node_mram_err ? RABORT_MRAM : RABORT_CHECK);
    end else if ((ctl_view.state == C_SYNC) && !arena_found) begin
      abort_cause = RABORT_EXHAUST;
    end else begin
      abort_trig = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Holds and status word
  // ---------------------------------------------------------------------------
  assign job_running = (ctl_view.state == C_JOB_ISSUE) || (ctl_view.state == C_JOB);
  assign sb_step = (ctl_view.state == C_FLUSH) || (ctl_view.state == C_SB_WAIT);

  assign o_hold_commit = ctl_view.ck_active;

  // A halted controller serves nothing, so it must not hold the boundary
  // either. A capture waits for a lost trie to recover at that boundary, so it
  // must not hold it. Merges, releases and their superblocks only hold the
  // next copy, which waits for them. A pending drop of the previous slot holds
  // it too, because a drop given after the boundary would take the new trie.
  assign o_hold_job = !ctl_view.halted && ((ctl_view.cap_pend && !i_trie_lost_level) ||
      ctl_view.fold_pend || ctl_view.rb_pend || ctl_view.drop_pend ||
      (!ctl_view.sb_stop && (ctl_view.apply_pend || ctl_view.exh_loop)) ||
      (job_running && (ctl_view.job_mode != JOB_COPY)) || (ctl_view.state == C_APPLY) ||
      ((ctl_view.state != C_IDLE) && (ctl_view.state != C_OFF) && (ctl_view.state != C_MERGE) &&
       (ctl_view.state != C_RELEASE) &&
       !(((ctl_view.sb_use == SB_STEP) || (ctl_view.sb_use == SB_RELEASE)) && sb_step) &&
       !ctl_view.ck_active));

  always_comb begin
    o_redo_status = '0;
    o_redo_status[RST_CHAIN_LSB+:3] = eng.len;
    o_redo_status[RST_BASE_VALID] = eng.base_valid;
    o_redo_status[RST_BASE_AREA] = eng.base_area;
    o_redo_status[RST_APPLY_MARK] = eng.mark;
    o_redo_status[RST_WINDOW] = ctl_view.ck_active && !ctl_view.fwd_done;
    o_redo_status[RST_COPYING] = job_running && (ctl_view.job_mode == JOB_COPY);
    // Every state that holds the next boundary shows a busy bit: committing
    // covers the wait for the last copy and forward responses after the
    // window closes and the consolidation steps, and a pending job shows the
    // bit of the job.
    o_redo_status[RST_COMMITTING] = (ctl_view.ck_active && (ctl_view.fwd_done ||
        (ctl_view.state == C_NODES) || ctl_view.ck_sb)) || (ctl_view.state == C_MERGE) ||
        (!ctl_view.halted && ctl_view.cons_pend) || ((ctl_view.sb_use == SB_STEP) && sb_step);
    o_redo_status[RST_APPLYING] = (ctl_view.state == C_APPLY) ||
        (!ctl_view.halted && !ctl_view.sb_stop && ctl_view.apply_pend) ||
        (((ctl_view.sb_use == SB_MARK) || (ctl_view.sb_use == SB_FINAL)) && sb_step) ||
        (ctl_view.exh_loop && (ctl_view.sb_use == SB_RELEASE) && sb_step);
    o_redo_status[RST_FOLDING] = (job_running &&
        ((ctl_view.job_mode == JOB_FOLD) || (ctl_view.job_mode == JOB_FOLD_FREE))) ||
        (!ctl_view.halted && ctl_view.fold_pend);
    o_redo_status[RST_CAPTURE] = (job_running && (ctl_view.job_mode == JOB_CAPTURE)) ||
        (!ctl_view.halted && ctl_view.cap_pend);
    o_redo_status[RST_SB_SLOT] = sb_slot;
  end

  assign o_idle = ((ctl_view.state == C_IDLE) || (ctl_view.state == C_OFF) || (ctl_view.state == C_HALT)) &&
      !o_hold_job && !(release_pend && (ctl_view.state != C_OFF)) &&
      !(ctl_view.cons_pend && !ctl_view.halted) && !ctl_view.ck_active &&
      fl_ret_idle && node_ready && sb_ready;

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  // Event details are kept from the superblock's completion, because the
  // clear that ends a stop can reset the chain before the event is queued
  gen_t ev_commit_gen_r;
  gen_t ev_base_gen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ev_commit_gen_r <= '0;
      ev_base_gen_r   <= '0;
    end else if (sb_taken) begin
      ev_commit_gen_r <= new_entry.last_gen;
      ev_base_gen_r   <= eng.chain[0].last_gen;
    end
  end

  fj_commit_ev u_ev (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_commit        (ev_commit),
      .i_commit_gen    (ev_commit_gen_r),
      .i_commit_seq    (o_sb_seq[PA_W-1:0]),
      .i_abort         (ev_abort),
      .i_abort_cause   (ev_abort_cause),
      .i_abort_counted (!halted),
      .i_applied       (ev_applied),
      .i_base_gen      (ev_base_gen_r),
      .i_forced_apply  (ev_forced_apply),
      .i_node_lost     (ev_node_lost),
      .i_sb_bad        (sb_bad),
      .i_ring_bad      (fl_ring_bad),
      .i_ring_bad_addr (fl_ring_bad_addr),
      .i_lost          (lost),
      .i_lost_line     (lost_line),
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
  // Ring flush and superblock write step
  // ---------------------------------------------------------------------------
  fj_commit_step u_step (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_enable       (i_enable),
      .i_stop         (i_stop),
      .i_clear        (i_clear),
      .i_go           (fl_flush),
      .i_use          (sb_use),
      .i_halted       (halted),
      .i_ring_fail    (ring_fail),
      .i_unstop       (sb_unstop),
      .i_resume       (resume),
      .o_none         (step_none),
      .o_taken        (sb_taken),
      .o_mark_ok      (mark_ok),
      .o_img_load     (img_load),
      .o_sb_stop      (sb_stop),
      .i_fl_ret_idle  (fl_ret_idle),
      .o_sb_write     (sb_write),
      .o_sb_both      (sb_both),
      .o_sb_retry     (sb_retry),
      .i_sb_write_done(sb_write_done),
      .i_sb_good      (sb_good),
      .i_sb_ready     (sb_ready)
  );

  // ---------------------------------------------------------------------------
  // Node mover, superblocks, free list and consolidator
  // ---------------------------------------------------------------------------
  fj_commit_meta #(
      .CONSOLIDATOR_EN(CONSOLIDATOR_EN)
  ) u_meta (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_clear           (i_clear),
      .i_cfg             (i_cfg),
      .i_arena           (arena_free),
      .i_node_start      (node_start),
      .i_node_slot       (ck_slot),
      .i_node_gen        (ck_gen),
      .i_node_int_count  (ck_ints),
      .i_node_leaf_count (ck_leaves),
      .o_node_done       (node_done),
      .o_node_check_fail (node_check_fail),
      .o_node_mram_err   (node_mram_err),
      .o_node_ready      (node_ready),
      .i_resume          (resume),
      .i_resume_seq      (resume_sb.head.seq),
      .i_resume_slot     (resume_slot),
      .i_resume_head     (resume_sb.free.head),
      .i_resume_tail     (resume_sb.free.tail),
      .i_resume_ring     (resume_ring),
      .i_resume_fetch    (i_keep),
      .i_sb_scan         (sb_scan),
      .o_sb_scan_done    (sb_scan_done),
      .i_sb_write        (sb_write),
      .i_sb_image        (sb_image),
      .i_sb_both         (sb_both),
      .i_sb_retry        (sb_retry),
      .o_sb_write_done   (sb_write_done),
      .o_sb_write_ok     (sb_write_ok),
      .o_sb_good         (sb_good),
      .o_sb_bad          (sb_bad),
      .o_sb_out_slot     (sb_out_slot),
      .o_sb_out_seq      (sb_out_seq),
      .o_sb_ready        (sb_ready),
      .i_fl_format       (fl_format),
      .o_fl_format_done  (fl_format_done),
      .o_alloc_valid     (o_alloc_valid),
      .o_alloc_ptr       (o_alloc_ptr),
      .o_alloc_exhausted (o_alloc_exhausted),
      .i_alloc_take      (i_alloc_take),
      .o_fl_head         (fl_head),
      .i_fl_head_reset   (fl_head_reset),
      .i_fl_head_value   (fl_head_value),
      .i_limit           (limit),
      .o_free_places     (fl_free_places),
      .i_fl_flush        (fl_flush),
      .o_fl_tail         (fl_tail),
      .o_fl_ret_idle     (fl_ret_idle),
      .o_fl_ring_bad     (fl_ring_bad),
      .o_fl_ring_bad_addr(fl_ring_bad_addr),
      .o_fl_mram_err     (fl_mram_err),
      .i_step            (step),
      .i_arena_found     (arena_found),
      .o_step_end        (step_end),
      .o_step_use        (step_use),
      .o_step_next       (step_next),
      .i_merge_start     (merge_start),
      .i_step_a          (step_a),
      .i_step_b          (step_b),
      .i_step_level      (step_level),
      .o_merge_done      (merge_done),
      .o_merge_result    (merge_result),
      .o_merge_mram_err  (merge_mram_err),
      .o_merge_node_bad  (merge_node_bad),
      .o_fold_valid      (o_fold_valid),
      .i_fold_ready      (i_fold_ready),
      .o_fold            (o_fold),
      .i_apply_lost      (i_apply_lost),
      .i_apply_lost_line (i_apply_lost_line),
      .o_lost            (lost),
      .o_lost_line       (lost_line),
      .i_ret_valid       (i_ret_valid),
      .o_ret_ready       (o_ret_ready),
      .i_ret_ptr         (i_ret_ptr),
      .o_mram_aw_valid   (o_mram_aw_valid),
      .i_mram_aw_ready   (i_mram_aw_ready),
      .o_mram_aw         (o_mram_aw),
      .o_mram_w_valid    (o_mram_w_valid),
      .i_mram_w_ready    (i_mram_w_ready),
      .o_mram_w          (o_mram_w),
      .i_mram_b_valid    (i_mram_b_valid),
      .i_mram_b          (i_mram_b),
      .o_mram_ar_valid   (o_mram_ar_valid),
      .i_mram_ar_ready   (i_mram_ar_ready),
      .o_mram_ar         (o_mram_ar),
      .i_mram_r_valid    (i_mram_r_valid),
      .i_mram_r          (i_mram_r),
      .o_dram_ar_valid   (o_dram_ar_valid),
      .i_dram_ar_ready   (i_dram_ar_ready),
      .o_dram_ar         (o_dram_ar),
      .i_dram_r_valid    (i_dram_r_valid),
      .i_dram_r          (i_dram_r)
  );

  // Inputs and fields that this unit does not need
  logic unused_inputs;

  assign unused_inputs = ^{i_apply_node_bad, arenas_used, top_gen};


  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FJ_ASSERT
  a_arena_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) node_start |-> !arenas_used[arena_free])
  else $error("fj_commit: arena still referenced");

  a_merge_arena_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) merge_start |-> !arenas_used[arena_free])
  else $error("fj_commit: merge into an arena still referenced");

  a_resume_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) resume |-> o_idle)
  else $error("fj_commit: restored superblock taken while busy");
`endif

endmodule
