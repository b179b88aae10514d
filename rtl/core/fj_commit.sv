// =============================================================================
// fj_commit.sv : redo commit controller and metadata committer
// =============================================================================

module fj_commit
  import fj_cpr_pkg::*;
  import fj_copier_pkg::*;
  import fj_commit_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  cfg_t i_cfg,
    input  logic i_enable,
    input  logic i_stop,
    input  logic i_clear,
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


  localparam logic [1:0] DRAM_IID_COMMIT = 2'b11;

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
  logic                      sub_rst_n;
  logic                      sb_slot_r;
  logic         [      63:0] sb_seq_r;

  // Sub-unit handshakes
  logic                      sb_scan;
  logic                      sb_scan_done;
  logic         [      63:0] sb_scan_seq;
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

  // Events raised by the controller
  logic                      ev_commit;
  logic                      ev_abort;
  rabort_e                   ev_abort_cause;
  logic                      ev_applied;
  logic                      ev_forced_apply;

  // ---------------------------------------------------------------------------
  // Controller
  // ---------------------------------------------------------------------------
  fj_commit_ctl u_ctl (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cfg            (i_cfg),
      .i_enable         (i_enable),
      .i_stop           (i_stop),
      .i_clear          (i_clear),
      .i_start          (i_start),
      .o_start_done     (o_start_done),
      .o_start_fail     (o_start_fail),
      .i_redo_boundary  (i_redo_boundary),
      .i_gen            (i_gen),
      .i_mid            (i_mid),
      .o_hold_commit    (o_hold_commit),
      .o_hold_job       (o_hold_job),
      .i_overrun        (i_overrun),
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
      .o_cjob_valid     (o_cjob_valid),
      .i_cjob_ready     (i_cjob_ready),
      .o_cjob           (o_cjob),
      .i_cjob_done      (i_cjob_done),
      .i_cjob_status    (i_cjob_status),
      .o_cabort         (o_cabort),
      .o_apply_start    (o_apply_start),
      .i_apply_done     (i_apply_done),
      .i_apply_mram_err (i_apply_mram_err),
      .i_fwd_idle       (i_fwd_idle),
      .i_fwd_err        (i_fwd_err),
      .i_fwd_exhausted  (i_fwd_exhausted),
      .i_rb_cross       (i_rb_cross),
      .o_rb_cross_done  (o_rb_cross_done),
      .i_rb_done        (i_rb_done),
      .i_eng            (eng),
      .i_img_len        (img_len),
      .i_committed_head (committed_head),
      .i_arena_found    (arena_found),
      .i_arena_free     (arena_free),
      .o_sb_use         (sb_use),
      .o_entry          (new_entry),
      .o_img_load       (img_load),
      .o_sb_taken       (sb_taken),
      .o_mark_ok        (mark_ok),
      .o_ck_slot        (ck_slot),
      .o_ck_gen         (ck_gen),
      .o_ck_int_count   (ck_ints),
      .o_ck_leaf_count  (ck_leaves),
      .o_sb_scan        (sb_scan),
      .i_sb_scan_done   (sb_scan_done),
      .o_sb_write       (sb_write),
      .o_sb_both        (sb_both),
      .o_sb_retry       (sb_retry),
      .i_sb_write_done  (sb_write_done),
      .i_sb_write_ok    (sb_write_ok),
      .i_sb_good        (sb_good),
      .i_sb_ready       (sb_ready),
      .i_sb_slot        (sb_slot_r),
      .o_node_start     (node_start),
      .i_node_done      (node_done),
      .i_node_check_fail(node_check_fail),
      .i_node_mram_err  (node_mram_err),
      .i_node_ready     (node_ready),
      .o_fl_format      (fl_format),
      .i_fl_format_done (fl_format_done),
      .o_fl_head_reset  (fl_head_reset),
      .o_fl_head_value  (fl_head_value),
      .i_fl_free_places (fl_free_places),
      .o_fl_flush       (fl_flush),
      .i_fl_ret_idle    (fl_ret_idle),
      .i_fl_mram_err    (fl_mram_err),
      .o_redo_status    (o_redo_status),
      .o_halted         (halted),
      .o_ev_commit      (ev_commit),
      .o_ev_abort       (ev_abort),
      .o_ev_abort_cause (ev_abort_cause),
      .o_ev_applied     (ev_applied),
      .o_ev_forced_apply(ev_forced_apply),
      .o_idle           (o_idle)
  );

  // ---------------------------------------------------------------------------
  // Chain and image
  // ---------------------------------------------------------------------------
  fj_commit_chain u_chain (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (i_cfg),
      .i_enable        (i_enable),
      .i_clear         (i_clear),
      .i_sb_use        (sb_use),
      .i_entry         (new_entry),
      .i_img_load      (img_load),
      .i_sb_taken      (sb_taken),
      .i_mark_ok       (mark_ok),
      .i_write_ok      (sb_write_ok),
      .i_sb_good       (sb_good),
      .i_sb_bad        (sb_bad),
      .i_sb_slot       (sb_out_slot),
      .i_sb_seq        (sb_out_seq),
      .i_fl_head       (fl_head),
      .i_fl_tail       (fl_tail),
      .o_eng           (eng),
      .o_img_len       (img_len),
      .o_top_gen       (top_gen),
      .o_committed_head(committed_head),
      .o_limit         (limit),
      .o_arena_found   (arena_found),
      .o_arena_free    (arena_free),
      .o_arenas_used   (arenas_used),
      .o_sb_image      (sb_image)
  );

  assign o_apply_entry = eng.chain[0];
  assign o_apply_base_valid = eng.base_valid;
  assign o_apply_base_area = eng.base_area;

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sb_slot_r <= 1'b0;
      sb_seq_r  <= '0;
    end else begin
      if (sb_good || sb_bad) sb_slot_r <= sb_out_slot;
      if (sb_good) sb_seq_r <= sb_out_seq;
    end
  end

  assign o_sb_seq = sb_seq_r;
  assign o_redo_gen = {eng.base_gen, (eng.len == '0) ? 16'd0 : top_gen};
  assign o_free_places = fl_free_places;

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
      .i_abort_counted (!halted),
      .i_applied       (ev_applied),
      .i_base_gen      (eng.base_gen),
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

  // Sub-units are cleared with the controller at the end of a stop
  assign sub_rst_n = i_rst_n && !i_clear;

  fj_commit_node u_node (
      .i_clk          (i_clk),
      .i_rst_n        (sub_rst_n),
      .i_cfg          (i_cfg),
      .i_start        (node_start),
      .i_slot         (ck_slot),
      .i_arena        (arena_free),
      .i_gen          (ck_gen),
      .i_int_count    (ck_ints),
      .i_leaf_count   (ck_leaves),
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
      .i_rst_n        (sub_rst_n),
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
      .i_rst_n          (sub_rst_n),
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
      .i_rst_n   (sub_rst_n),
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

  assign unused_inputs = ^{i_apply_node_bad, sb_scan_seq, m_r_valid[0], m_ar_ready[0], arenas_used};


  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FJ_ASSERT
  a_arena_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) node_start |-> !arenas_used[arena_free])
  else $error("fj_commit: arena still referenced");
`endif

endmodule
