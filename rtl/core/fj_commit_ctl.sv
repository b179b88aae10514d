// =============================================================================
// fj_commit_ctl.sv : redo commit controller state machine
// =============================================================================

module fj_commit_ctl
  import fj_cpr_pkg::*;
  import fj_copier_pkg::*;
  import fj_commit_pkg::*;
#(
    parameter bit CONSOLIDATOR_EN = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic i_enable,
    input  logic i_stop,
    input  logic i_clear,
    input  logic i_start,
    output logic o_start_done,
    output logic o_start_fail,

    // Resume from a restored superblock
    input logic       i_resume,
    input logic       i_resume_mark,
    input logic [2:0] i_resume_len,
    input logic       i_keep,

    // Scheduler
    input  logic i_redo_boundary,
    input  gen_t i_gen,
    input  logic i_mid,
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

    // Copier jobs
    output logic       o_cjob_valid,
    input  logic       i_cjob_ready,
    output copy_job_t  o_cjob,
    input  logic       i_cjob_done,
    input  copy_stat_e i_cjob_status,
    output logic       o_cabort,

    // Apply engine
    output logic o_apply_start,
    input  logic i_apply_done,
    input  logic i_apply_mram_err,

    // Entries dropped by a restore, whose lines go back to the free list
    input  logic i_release_pend,
    output logic o_release_next,

    // Consolidation steps
    input  logic    i_step_end,
    input  sb_use_e i_step_use,
    input  ctl_e    i_step_next,
    output logic    o_merge_start,
    input  logic    i_merge_done,
    input  logic    i_merge_mram_err,
    input  logic    i_merge_node_bad,

    // Forwards and the status decode
    input logic    i_fwd_idle,
    input logic    i_abort_trig,
    input rabort_e i_abort_cause,
    input logic    i_exh_more,
    input sb_use_e i_exh_use,

    // Rollback across a redo boundary
    input  logic i_rb_cross,
    output logic o_rb_cross_done,
    input  logic i_rb_done,

    // Chain and image
    input  chain_state_t       i_eng,
    input  logic         [2:0] i_img_len,
    input  fpos_t              i_committed_head,
    input  arena_t             i_arena_free,
    output sb_use_e            o_sb_use,
    output chain_ent_t         o_entry,

    // Checkpoint for the node committer
    output slot_t o_ck_slot,
    output gen_t  o_ck_gen,
    output node_t o_ck_int_count,
    output node_t o_ck_leaf_count,

    // Superblock scan and write step
    output logic o_sb_scan,
    input  logic i_sb_scan_done,
    output logic o_sb_unstop,
    output logic o_ring_fail,
    input  logic i_step_none,
    input  logic i_sb_taken,
    input  logic i_sb_write_ok,
    input  logic i_mark_ok,
    input  logic i_sb_stop,

    // Node committer
    output logic o_node_start,
    input  logic i_node_done,
    input  logic i_node_check_fail,
    input  logic i_node_mram_err,
    input  logic i_node_ready,

    // Free list
    output logic  o_fl_format,
    input  logic  i_fl_format_done,
    output logic  o_fl_head_reset,
    output fpos_t o_fl_head_value,
    output logic  o_fl_flush,
    input  logic  i_fl_mram_err,

    // Status and events
    output ctl_view_t o_view,
    output logic      o_halted,
    output logic      o_ev_commit,
    output logic      o_ev_abort,
    output rabort_e   o_ev_abort_cause,
    output logic      o_ev_applied,
    output logic      o_ev_forced_apply,
    output logic      o_ev_node_lost
);

  localparam logic [3:0] SETTLE_CYCLES = 4'd8;

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  ctl_e             ctl_r;
  sb_use_e          sb_use_r;
  logic             started_r;
  logic             halted_r;
  logic       [3:0] settle_r;

  // Checkpoint of the previous trie
  logic             ck_active_r;
  logic             ck_mid_r;
  logic             ck_copied_r;
  logic             ck_sb_r;
  logic             ck_full_r;
  gen_t             ck_gen_r;
  slot_t            ck_slot_r;
  node_t            ck_ints_r;
  node_t            ck_leaves_r;
  logic             ck_latched_r;
  arena_t           ck_arena_r;
  logic             committed_r;
  logic             cur_full_r;
  logic             lost_r;

  // Pending work
  logic             abort_pend_r;
  rabort_e          abort_cause_r;
  logic             cap_pend_r;
  logic             fold_pend_r;
  logic             fold_free_r;
  logic             fold_wait_rb_r;
  logic             fold_latched_r;
  logic             fold_ran_r;
  logic             rb_pend_r;
  logic             apply_pend_r;
  logic             exh_loop_r;
  logic             exh_apply_r;
  logic             cons_pend_r;
  logic             resume_apply_r;
  logic             resume_cons_r;
  logic             prev_drop_pend_r;
  logic             release_sb_r;
  copy_mode_e       job_mode_r;
  logic             cabort_sent_r;

  // ---------------------------------------------------------------------------
  // Entry of the checkpoint
  // ---------------------------------------------------------------------------
  always_comb begin
    o_entry           = '0;
    o_entry.valid     = 1'b1;
    o_entry.level     = CKLVL_SECOND;
    o_entry.full      = ck_full_r;
    o_entry.arena     = ck_arena_r;
    o_entry.first_gen = ck_gen_r;
    o_entry.last_gen  = ck_gen_r;
    o_entry.ints      = ck_ints_r;
    o_entry.leaves    = ck_leaves_r;
  end

  // ---------------------------------------------------------------------------
  // Controller
  // ---------------------------------------------------------------------------
  logic ck_abortable;
  logic prev_ready;
  logic fold_ready;
  logic rb_now;
  logic ring_fail;
  logic job_take;
  logic run_end;
  logic run_err;
  logic run_node_bad;

  logic resume_apply;
  logic fold_free_wait;

  // A dropped trie whose FOLD_FREE is still to run is released by that job
  assign fold_free_wait = fold_free_r && (fold_pend_r || fold_wait_rb_r);
  assign resume_apply = i_resume_mark || (!CONSOLIDATOR_EN && (i_resume_len == 3'(CHAIN_APPLY)));
  assign ck_abortable = ck_active_r && !ck_sb_r;
  assign prev_ready = i_prev_valid && i_prev_flushed && (i_prev_gen == ck_gen_r);
  assign fold_ready = fold_latched_r || prev_ready;
  assign job_take = o_cjob_valid && i_cjob_ready;
  assign rb_now = i_rb_cross && started_r;
  assign ring_fail = i_fl_mram_err && started_r;

  // Apply and merge engines hold their status until their next run, so only
  // the engine that this state started is heard
  assign run_end = ((ctl_r == C_APPLY) && i_apply_done) || ((ctl_r == C_MERGE) && i_merge_done);
  assign run_err = ((ctl_r == C_APPLY) && i_apply_mram_err) ||
      ((ctl_r == C_MERGE) && i_merge_mram_err);
  assign run_node_bad = (ctl_r == C_MERGE) && i_merge_node_bad;

  always_ff @(posedge i_clk) begin
    // Pulses
    o_start_done <= 1'b0;
    o_start_fail <= 1'b0;
    o_force_redo <= 1'b0;
    o_prev_drop <= 1'b0;
    o_cabort <= 1'b0;
    o_apply_start <= 1'b0;
    o_merge_start <= 1'b0;
    o_rb_cross_done <= 1'b0;
    o_ev_commit <= 1'b0;
    o_ev_abort <= 1'b0;
    o_ev_applied <= 1'b0;
    o_ev_forced_apply <= 1'b0;
    o_ev_node_lost <= 1'b0;

    if (!i_rst_n || !i_enable || i_clear) begin
      ctl_r            <= C_OFF;
      sb_use_r         <= SB_START;
      started_r        <= 1'b0;
      halted_r         <= i_rst_n && i_enable && i_keep && halted_r;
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
      cons_pend_r      <= 1'b0;
      resume_apply_r   <= 1'b0;
      resume_cons_r    <= 1'b0;
      prev_drop_pend_r <= 1'b0;
      release_sb_r     <= 1'b0;
      job_mode_r       <= JOB_COPY;
      cabort_sent_r    <= 1'b0;
      o_fwd_done       <= 1'b0;
      o_ev_abort_cause <= RABORT_NONE;
    end

    // A superblock whose write was issued before a stop still reports its
    // event, also in the cycle of the clear, which can follow its response
    // at once. The rest of the controller stays frozen until the clear.
    if (i_rst_n && i_enable && i_stop && (ctl_r == C_SB_WAIT) && i_sb_taken) begin
      if (!i_clear) ctl_r <= C_IDLE;
      o_ev_commit  <= (sb_use_r == SB_COMMIT) && i_sb_write_ok;
      o_ev_applied <= (sb_use_r == SB_FINAL);
    end

    // A stop freezes every state until the cluster clears it
    if (i_rst_n && i_enable && !i_clear && !i_stop) begin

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

        // Work left in a restored chain runs ahead of the first copy
        if (resume_apply_r) apply_pend_r <= 1'b1;
        if (resume_cons_r) cons_pend_r <= 1'b1;
        resume_apply_r <= 1'b0;
        resume_cons_r  <= 1'b0;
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
      if (i_abort_trig && ck_abortable && !abort_pend_r) begin
        abort_pend_r  <= 1'b1;
        abort_cause_r <= i_abort_cause;
      end

      // Rollback across the boundary, answered once the abort or drop is done
      if (rb_now) rb_pend_r <= 1'b1;
      if (i_rb_cross && !started_r) o_rb_cross_done <= 1'b1;
      if (i_rb_done) fold_wait_rb_r <= 1'b0;

      // A failed ring write must never lie before a published tail
      if (ring_fail && !halted_r) begin
        halted_r         <= 1'b1;
        o_ev_abort       <= 1'b1;
        o_ev_abort_cause <= RABORT_MRAM;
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
          if (i_sb_scan_done) ctl_r <= C_FORMAT;
        end

        C_FORMAT: begin
          if (i_fl_format_done) begin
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
          end else if (i_release_pend && !fold_free_wait) begin
            release_sb_r  <= 1'b1;
            o_apply_start <= 1'b1;
            ctl_r         <= C_RELEASE;
          end else if (release_sb_r) begin
            release_sb_r <= 1'b0;
            sb_use_r     <= SB_RELEASE;
            ctl_r        <= C_FLUSH;
          end else if (!i_sb_stop &&
                       (apply_pend_r || (i_exh_more && !fold_pend_r && !cap_pend_r))) begin
            apply_pend_r <= 1'b0;
            exh_apply_r  <= !apply_pend_r;
            sb_use_r     <= sb_use_e'(apply_pend_r ? SB_MARK : i_exh_use);
            ctl_r        <= C_FLUSH;
          end else if (cap_pend_r && !fold_wait_rb_r && !i_trie_lost_level) begin
            // A lost trie drops folds until the mark of the new generation
            // reaches it, which can come after the boundary, so the capture
            // waits for that recovery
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
          end else if (cons_pend_r && !apply_pend_r && !fold_pend_r) begin
            cons_pend_r   <= !i_step_end;
            exh_apply_r   <= 1'b0;
            sb_use_r      <= i_step_use;
            ctl_r         <= i_step_next;
            o_merge_start <= (i_step_next == C_MERGE);
          end else if (ck_active_r && ck_mid_r && !ck_copied_r && prev_ready && !cons_pend_r &&
                       (i_eng.len != 3'(CONSOLIDATOR_EN ? CHAIN_MAX : CHAIN_APPLY))) begin
            ck_copied_r  <= 1'b1;
            ck_latched_r <= 1'b1;
            ck_slot_r    <= i_prev_slot;
            ck_ints_r    <= i_prev_int_count;
            ck_leaves_r  <= i_prev_leaf_count;
            job_mode_r   <= JOB_COPY;
            ctl_r        <= C_JOB_ISSUE;
          end
          if (!i_exh_more && !apply_pend_r && !fold_pend_r) exh_loop_r <= 1'b0;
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
            // A full trie folded back leaves every protected line in the
            // current one, which the base rule may need as a full entry 0
            if (((job_mode_r == JOB_FOLD) || (job_mode_r == JOB_FOLD_FREE)) && ck_full_r)
              cur_full_r <= 1'b1;
            if ((job_mode_r == JOB_COPY) && (i_cjob_status == COPY_OK) && !abort_pend_r &&
                !i_abort_trig && !halted_r) begin
              o_fwd_done <= 1'b1;
              settle_r   <= SETTLE_CYCLES;
              ctl_r      <= C_SETTLE;
            end else if (job_mode_r == JOB_FOLD_FREE) begin
              // Both slots publish the returned lines of the dropped trie
              sb_use_r <= SB_RELEASE;
              ctl_r    <= C_FLUSH;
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
          if (abort_pend_r || i_abort_trig || halted_r) begin
            ctl_r <= C_IDLE;
          end else if (i_fwd_idle && i_prev_synced && i_node_ready) begin
            ck_arena_r <= i_arena_free;
            ctl_r      <= C_NODES;
          end
        end

        C_NODES: begin
          if (i_node_done) begin
            if (i_node_check_fail || i_node_mram_err || abort_pend_r) begin
              ctl_r <= C_IDLE;
            end else begin
              sb_use_r <= SB_COMMIT;
              ck_sb_r  <= 1'b1;
              ctl_r    <= C_FLUSH;
            end
          end
        end

        // The step module flushes the ring and writes the superblock
        C_FLUSH: begin
          ctl_r <= C_SB_WAIT;
        end

        C_SB_WAIT: begin
          if (i_step_none) ctl_r <= C_IDLE;
          if (i_sb_taken) begin
            ctl_r <= C_IDLE;
            case (sb_use_r)
              SB_START: begin
                if (i_sb_write_ok) begin
                  started_r    <= 1'b1;
                  cap_pend_r   <= 1'b1;
                  o_start_done <= 1'b1;
                end else begin
                  o_start_fail <= 1'b1;
                  ctl_r        <= C_OFF;
                end
              end
              SB_COMMIT: begin
                o_ev_commit      <= i_sb_write_ok;
                ck_active_r      <= 1'b0;
                committed_r      <= 1'b1;
                prev_drop_pend_r <= 1'b1;
                apply_pend_r     <= !CONSOLIDATOR_EN && (i_img_len == 3'(CHAIN_APPLY));
                cons_pend_r      <= CONSOLIDATOR_EN;
              end
              SB_MARK: begin
                if (i_mark_ok) begin
                  o_apply_start     <= 1'b1;
                  o_ev_forced_apply <= exh_apply_r;
                  ctl_r             <= C_APPLY;
                end else if (!exh_apply_r) begin
                  apply_pend_r <= 1'b1;
                  cons_pend_r  <= 1'b0;
                end
              end
              SB_FINAL: begin
                o_ev_applied <= 1'b1;
              end
              SB_STEP, SB_RELEASE: ;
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

        // A write error halts the controller with the current superblock kept
        C_APPLY, C_MERGE: begin
          if (run_end) begin
            sb_use_r <= sb_use_e'((ctl_r == C_MERGE) ? SB_STEP : SB_FINAL);
            ctl_r    <= C_FLUSH;
            if (run_err || halted_r || ring_fail) begin
              halted_r         <= 1'b1;
              o_ev_abort       <= !halted_r;
              o_ev_abort_cause <= RABORT_MRAM;
              sb_use_r         <= SB_NONE;
            end else if (run_node_bad) begin
              o_ev_node_lost <= 1'b1;
              cap_pend_r     <= 1'b1;
            end
          end
        end

        // Lines under a node that fails, or behind a read error, stay lost
        C_RELEASE: begin
          if (i_apply_done) ctl_r <= C_IDLE;
        end

        // Abort: stop forwards, wait for every write of the checkpoint
        C_ABORT_SETTLE: begin
          settle_r <= settle_r - 1'b1;
          if (settle_r == '0) ctl_r <= C_ABORT;
        end

        C_ABORT: begin
          if (i_fwd_idle && (i_prev_synced || (abort_cause_r == RABORT_LOST))) begin
            abort_pend_r     <= 1'b0;
            ck_active_r      <= 1'b0;
            o_ev_abort       <= 1'b1;
            o_ev_abort_cause <= abort_cause_r;
            ctl_r            <= C_IDLE;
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

      // Resume: the restored chain replaces all redo work, and a new
      // generation starts with an empty current trie, so no capture follows.
      // An unfinished apply and the consolidation steps wait for the next
      // boundary, because a restore writes no superblock beyond its own two.
      // A kept chain lost its checkpoint in progress, and a failed restore
      // may have written lines that no trie holds, so a capture follows it.
      if (i_resume) begin
        ctl_r            <= C_IDLE;
        started_r        <= 1'b1;
        halted_r         <= i_keep && halted_r;
        ck_active_r      <= 1'b0;
        ck_mid_r         <= 1'b0;
        ck_copied_r      <= 1'b0;
        ck_sb_r          <= 1'b0;
        ck_latched_r     <= 1'b0;
        committed_r      <= 1'b0;
        cur_full_r       <= 1'b0;
        lost_r           <= 1'b0;
        abort_pend_r     <= 1'b0;
        cap_pend_r       <= i_keep;
        fold_pend_r      <= 1'b0;
        fold_free_r      <= 1'b0;
        fold_wait_rb_r   <= 1'b0;
        fold_latched_r   <= 1'b0;
        fold_ran_r       <= 1'b0;
        rb_pend_r        <= 1'b0;
        apply_pend_r     <= 1'b0;
        resume_apply_r   <= resume_apply;
        exh_loop_r       <= 1'b0;
        exh_apply_r      <= 1'b0;
        cons_pend_r      <= 1'b0;
        resume_cons_r    <= CONSOLIDATOR_EN;
        prev_drop_pend_r <= 1'b0;
        release_sb_r     <= 1'b0;
        o_fwd_done       <= 1'b1;
      end
    end
  end
  // ---------------------------------------------------------------------------
  // Sub-unit requests
  // ---------------------------------------------------------------------------
  assign o_sb_scan = (ctl_r == C_OFF) && i_start && i_enable && !i_stop;
  assign o_fl_format = (ctl_r == C_SCAN) && i_sb_scan_done && !i_stop;
  assign o_fl_head_reset = !i_stop && (((ctl_r == C_SCAN) && i_sb_scan_done) ||
      ((ctl_r == C_ABORT) && i_fwd_idle && (i_prev_synced || (abort_cause_r == RABORT_LOST))));
  assign o_fl_head_value = (ctl_r == C_SCAN) ? '0 : i_committed_head;
  assign o_fl_flush = (ctl_r == C_FLUSH) && !i_stop;
  // Superblocks stopped by write errors are tried again at the boundary, so
  // that the applies of a full chain or of an exhausted pool can move the limit
  assign o_sb_unstop = i_redo_boundary && started_r;
  assign o_ring_fail = ring_fail;

  // The entry is done with the done of its run, so the idle state never
  // starts it again
  assign o_release_next = (((ctl_r == C_RELEASE) && i_apply_done) ||
      ((ctl_r == C_JOB) && (job_mode_r == JOB_FOLD_FREE) && i_cjob_done)) &&
      i_enable && !i_stop && !i_clear;
  assign o_node_start  = (ctl_r == C_SYNC) && !i_stop && !abort_pend_r && !i_abort_trig && i_fwd_idle &&
      i_prev_synced && i_node_ready;

  assign o_cjob_valid = (ctl_r == C_JOB_ISSUE);
  assign o_cjob.mode = job_mode_r;
  assign o_cjob.slot = ck_slot_r;
  assign o_cjob.int_count = ck_ints_r;
  assign o_cjob.leaf_count = ck_leaves_r;

  assign o_sb_use = sb_use_r;

  assign o_ck_slot = ck_slot_r;
  assign o_ck_gen = ck_gen_r;
  assign o_ck_int_count = ck_ints_r;
  assign o_ck_leaf_count = ck_leaves_r;

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  always_comb begin
    o_view            = '0;
    o_view.state      = ctl_r;
    o_view.sb_use     = sb_use_r;
    o_view.job_mode   = job_mode_r;
    o_view.halted     = halted_r;
    o_view.sb_stop    = i_sb_stop;
    o_view.ck_active  = ck_active_r;
    o_view.ck_sb      = ck_sb_r;
    o_view.fwd_done   = o_fwd_done;
    o_view.cap_pend   = cap_pend_r;
    o_view.fold_pend  = fold_pend_r;
    o_view.rb_pend    = rb_pend_r;
    o_view.apply_pend = apply_pend_r;
    o_view.exh_loop   = exh_loop_r;
    o_view.cons_pend  = cons_pend_r;
    o_view.drop_pend  = prev_drop_pend_r;
  end

  assign o_halted = halted_r;

  // Fields that this unit does not need
  logic unused_inputs;

  assign unused_inputs = ^{i_eng};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FJ_ASSERT
  // A clear resets the copier in the same cycle, so an offered job may go
  a_job_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear || !i_enable)
      (o_cjob_valid && !i_cjob_ready) |=> (o_cjob_valid && $stable(
      o_cjob
  )))
  else $error("fj_commit: copier job changed while stalled");

  a_job_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cjob_done |-> (ctl_r == C_JOB))
  else $error("fj_commit: copier done with no job running");

  a_merge_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_merge_done |-> (ctl_r == C_MERGE))
  else $error("fj_commit: merge done with no merge running");

  a_apply_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_apply_done |-> ((ctl_r == C_APPLY) || (ctl_r == C_RELEASE)))
  else $error("fj_commit: apply done with no apply running");

  a_resume_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_resume |-> ((ctl_r == C_OFF) || (ctl_r == C_IDLE) || (ctl_r == C_HALT)))
  else $error("fj_commit: resume outside an idle state");

  a_drop_nonempty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((ctl_r == C_FLUSH) && (sb_use_r == SB_DROP)) |-> (i_eng.len != '0))
  else $error("fj_commit: drop with an empty chain");
`endif

endmodule
