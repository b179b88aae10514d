// =============================================================================
// fj_trie.sv : trie walker, node cache and slot formatter
// =============================================================================

module fj_trie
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
    input  logic i_boundary_wait,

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

    output logic   o_dram_aw_valid,
    input  logic   i_dram_aw_ready,
    output mem_a_t o_dram_aw,
    output logic   o_dram_aw_bg,
    input  logic   i_dram_aw_sel,
    output logic   o_dram_w_valid,
    input  logic   i_dram_w_ready,
    output mem_w_t o_dram_w,
    input  logic   i_dram_b_valid,
    input  mem_b_t i_dram_b,
    output logic   o_dram_ar_valid,
    input  logic   i_dram_ar_ready,
    output mem_a_t o_dram_ar,
    input  logic   i_dram_r_valid,
    input  mem_r_t i_dram_r,

    output logic o_trie_lost,
    output logic o_lost,
    output pa_t  o_lost_addr,
    output logic o_idle,
    output logic o_cnt_trie_hit,

    input  logic i_scrub_tick,
    output logic o_ecc_corr,
    output logic o_ecc_uncorr
);

  // ---------------------------------------------------------------------------
  // Walker to cache
  // ---------------------------------------------------------------------------
  pa_t                          leaf_base        [BUILD_SLOTS];
  pa_t                          int_base         [BUILD_SLOTS];
  logic                         req_valid;
  logic                         req_int;
  slot_t                        req_slot;
  node_t                        req_key;
  node_t                        req_node;
  logic       [            5:0] req_sector;
  logic                         req_install;
  logic                         req_new;
  logic                         req_l2;
  node_t                        req_l2_node;
  logic       [            5:0] req_l2_sector;
  logic                         req_burst;
  logic       [LEAF_FRAMES-1:0] pin_leaf;
  logic       [ INT_FRAMES-1:0] pin_int;
  cache_rsp_e                   rsp_status;
  logic       [            5:0] rsp_frame;
  node_t                        rsp_node;
  logic       [     FILL_W-1:0] rsp_tag;
  logic       [           95:0] rsp_data;
  logic                         rsp_double;
  logic                         rsp_l2;
  logic                         leaf_room;
  logic                         int_room;
  logic                         wp_walks;
  logic                         wr_valid;
  logic                         wr_int;
  logic       [            5:0] wr_frame;
  logic       [            5:0] wr_sector;
  node_t                        wr_node;
  logic       [           95:0] wr_payload;
  logic                         wake_valid;
  logic       [     FILL_W-1:0] wake_tag;
  logic       [            5:0] wake_sector;
  logic                         wake_last;
  logic                         land_full;
  logic       [BUILD_SLOTS-1:0] flush_mask;
  logic                         flush_busy;
  logic                         inv_all;
  logic       [BUILD_SLOTS-1:0] inv_mask;
  logic                         lost_state;
  logic                         cache_lost;
  pa_t                          cache_lost_addr;
  logic                         fill_busy;
  logic                         wb_idle;
  logic                         cache_init_done;
  logic                         slots_start_done;
  logic                         start_wait_r;

  // Formatter
  logic                         fmt_go;
  pa_t                          fmt_base;
  logic       [           23:0] fmt_pages;
  node_t                        fmt_int_nodes;
  logic                         fmt_busy;
  logic                         fmt_done;
  logic                         fmt_err;
  pa_t                          fmt_err_addr;
  logic                         fmt_hold;
  logic                         fmt_wait;
  logic                         fmt_urgent;
  logic                         wb_esc;

  // Write channels of the two writers
  logic                         wb_aw_valid;
  logic                         wb_aw_ready;
  mem_a_t                       wb_aw;
  logic                         wb_aw_bg;
  logic                         wb_w_valid;
  logic                         wb_w_ready;
  mem_w_t                       wb_w;
  logic                         wb_b_valid;
  logic                         fmt_aw_valid;
  logic                         fmt_aw_ready;
  mem_a_t                       fmt_aw;
  logic                         fmt_w_valid;
  logic                         fmt_w_ready;
  mem_w_t                       fmt_w;
  logic                         fmt_b_valid;

  // Start end
  // The walker takes no work until the node cache has swept its RAMs, so the
  // start is not reported done before that sweep ends.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) start_wait_r <= 1'b0;
    else if (cache_init_done) start_wait_r <= 1'b0;
    else if (slots_start_done) start_wait_r <= 1'b1;
  end

  assign o_start_done = (slots_start_done || start_wait_r) && cache_init_done;
  assign o_lost = lost_state;

  fj_trie_walk #(
      .REDO_EN(REDO_EN)
  ) u_walk (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (i_cfg),
      .i_enable          (i_enable),
      .i_start           (i_start),
      .o_start_done      (slots_start_done),
      .o_slot_ready      (o_slot_ready),
      .i_op_valid        (i_op_valid),
      .o_op_ready        (o_op_ready),
      .i_op              (i_op),
      .o_rel_valid       (o_rel_valid),
      .o_rel_ent         (o_rel_ent),
      .o_fill_valid      (o_fill_valid),
      .o_fill            (o_fill),
      .o_log_valid       (o_log_valid),
      .i_log_ready       (i_log_ready),
      .o_log             (o_log),
      .i_abort           (i_abort),
      .o_fwd_valid       (o_fwd_valid),
      .o_fwd_ent         (o_fwd_ent),
      .o_fwd             (o_fwd),
      .o_fwd_ptr         (o_fwd_ptr),
      .o_fwd_exhausted   (o_fwd_exhausted),
      .i_pclaim_valid    (i_pclaim_valid),
      .o_pclaim_ready    (o_pclaim_ready),
      .i_pclaim_line     (i_pclaim_line),
      .i_pclaim_tag      (i_pclaim_tag),
      .o_pclaim_rsp_valid(o_pclaim_rsp_valid),
      .o_pclaim_rsp      (o_pclaim_rsp),
      .i_scan_valid      (i_scan_valid),
      .o_scan_ready      (o_scan_ready),
      .i_scan            (i_scan),
      .i_fwd_done        (i_fwd_done),
      .i_fold_valid      (i_fold_valid),
      .o_fold_ready      (o_fold_ready),
      .i_fold            (i_fold),
      .i_alloc_valid     (i_alloc_valid),
      .i_alloc_ptr       (i_alloc_ptr),
      .i_alloc_exhausted (i_alloc_exhausted),
      .o_alloc_take      (o_alloc_take),
      .o_cur_slot        (o_cur_slot),
      .o_prev_slot       (o_prev_slot),
      .o_prev_valid      (o_prev_valid),
      .o_prev_gen        (o_prev_gen),
      .o_prev_int_count  (o_prev_int_count),
      .o_prev_leaf_count (o_prev_leaf_count),
      .o_prev_synced     (o_prev_synced),
      .o_prev_flushed    (o_prev_flushed),
      .i_prev_drop       (i_prev_drop),
      .o_trie_lost       (o_trie_lost),
      .o_lost_addr       (o_lost_addr),
      .o_idle            (o_idle),
      .o_cnt_trie_hit    (o_cnt_trie_hit),
      .o_leaf_base       (leaf_base),
      .o_int_base        (int_base),
      .o_req_valid       (req_valid),
      .o_req_int         (req_int),
      .o_req_slot        (req_slot),
      .o_req_key         (req_key),
      .o_req_node        (req_node),
      .o_req_sector      (req_sector),
      .o_req_install     (req_install),
      .o_req_new         (req_new),
      .o_req_l2          (req_l2),
      .o_req_l2_node     (req_l2_node),
      .o_req_l2_sector   (req_l2_sector),
      .o_req_burst       (req_burst),
      .o_pin_leaf        (pin_leaf),
      .o_pin_int         (pin_int),
      .i_rsp_status      (rsp_status),
      .i_rsp_frame       (rsp_frame),
      .i_rsp_node        (rsp_node),
      .i_rsp_tag         (rsp_tag),
      .i_rsp_data        (rsp_data),
      .i_rsp_double      (rsp_double),
      .i_rsp_l2          (rsp_l2),
      .i_leaf_room       (leaf_room),
      .i_int_room        (int_room),
      .o_wp_walks        (wp_walks),
      .o_wr_valid        (wr_valid),
      .o_wr_int          (wr_int),
      .o_wr_frame        (wr_frame),
      .o_wr_sector       (wr_sector),
      .o_wr_node         (wr_node),
      .o_wr_payload      (wr_payload),
      .i_wake_valid      (wake_valid),
      .i_wake_tag        (wake_tag),
      .i_wake_sector     (wake_sector),
      .i_wake_last       (wake_last),
      .i_land_full       (land_full),
      .o_flush_mask      (flush_mask),
      .i_flush_busy      (flush_busy),
      .o_inv_all         (inv_all),
      .o_inv_mask        (inv_mask),
      .o_lost_state      (lost_state),
      .i_cache_lost      (cache_lost),
      .i_cache_lost_addr (cache_lost_addr),
      .i_fill_busy       (fill_busy),
      .i_wb_idle         (wb_idle),
      .i_cache_init_done (cache_init_done),
      .o_fmt_go          (fmt_go),
      .o_fmt_base        (fmt_base),
      .o_fmt_pages       (fmt_pages),
      .o_fmt_int_nodes   (fmt_int_nodes),
      .i_fmt_busy        (fmt_busy),
      .i_fmt_done        (fmt_done),
      .i_fmt_err         (fmt_err),
      .i_fmt_err_addr    (fmt_err_addr)
  );

  fj_trie_cache u_cache (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_leaf_base    (leaf_base),
      .i_int_base     (int_base),
      .i_req_valid    (req_valid),
      .i_req_int      (req_int),
      .i_req_slot     (req_slot),
      .i_req_key      (req_key),
      .i_req_node     (req_node),
      .i_req_sector   (req_sector),
      .i_req_install  (req_install),
      .i_req_new      (req_new),
      .i_req_l2       (req_l2),
      .i_req_l2_node  (req_l2_node),
      .i_req_l2_sector(req_l2_sector),
      .i_req_burst    (req_burst),
      .i_pin_leaf     (pin_leaf),
      .i_pin_int      (pin_int),
      .o_rsp_status   (rsp_status),
      .o_rsp_frame    (rsp_frame),
      .o_rsp_node     (rsp_node),
      .o_rsp_tag      (rsp_tag),
      .o_rsp_data     (rsp_data),
      .o_rsp_double   (rsp_double),
      .o_rsp_l2       (rsp_l2),
      .o_leaf_room    (leaf_room),
      .o_int_room     (int_room),
      .i_wp_walks     (wp_walks),
      .i_wr_valid     (wr_valid),
      .i_wr_int       (wr_int),
      .i_wr_frame     (wr_frame),
      .i_wr_sector    (wr_sector),
      .i_wr_node      (wr_node),
      .i_wr_payload   (wr_payload),
      .o_wake_valid   (wake_valid),
      .o_wake_tag     (wake_tag),
      .o_wake_sector  (wake_sector),
      .o_wake_last    (wake_last),
      .o_land_full    (land_full),
      .i_flush_mask   (flush_mask),
      .o_flush_busy   (flush_busy),
      .i_inv_all      (inv_all),
      .i_inv_mask     (inv_mask),
      .i_lost         (lost_state),
      .o_lost         (cache_lost),
      .o_lost_addr    (cache_lost_addr),
      .o_fill_busy    (fill_busy),
      .o_wb_idle      (wb_idle),
      .o_ar_valid     (o_dram_ar_valid),
      .i_ar_ready     (i_dram_ar_ready),
      .o_ar           (o_dram_ar),
      .i_r_valid      (i_dram_r_valid),
      .i_r            (i_dram_r),
      .o_aw_valid     (wb_aw_valid),
      .i_aw_ready     (wb_aw_ready),
      .o_aw           (wb_aw),
      .o_aw_bg        (wb_aw_bg),
      .o_w_valid      (wb_w_valid),
      .i_w_ready      (wb_w_ready),
      .o_w            (wb_w),
      .i_b_valid      (wb_b_valid),
      .i_b            (i_dram_b),
      .o_init_done    (cache_init_done),
      .i_scrub_tick   (i_scrub_tick),
      .o_ecc_corr     (o_ecc_corr),
      .o_ecc_uncorr   (o_ecc_uncorr)
  );

  // Fills and write-backs go ahead of formatting until a burst is urgent. The
  // port keeps background bursts out of the way of L2 writes itself.
  assign fmt_hold = o_dram_ar_valid || wb_aw_valid;

  fj_trie_fmt u_fmt (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_go        (fmt_go),
      .i_slot_base (fmt_base),
      .i_slot_pages(fmt_pages),
      .i_int_nodes (fmt_int_nodes),
      .i_hold      (fmt_hold),
      .i_wb_idle   (wb_idle),
      .i_urgent    (fmt_urgent),
      .o_wait      (fmt_wait),
      .o_busy      (fmt_busy),
      .o_done      (fmt_done),
      .o_err       (fmt_err),
      .o_err_addr  (fmt_err_addr),
      .o_aw_valid  (fmt_aw_valid),
      .i_aw_ready  (fmt_aw_ready),
      .o_aw        (fmt_aw),
      .o_w_valid   (fmt_w_valid),
      .i_w_ready   (fmt_w_ready),
      .o_w         (fmt_w),
      .i_b_valid   (fmt_b_valid),
      .i_b         (i_dram_b)
  );

  // ---------------------------------------------------------------------------
  // Write channel sharing
  // ---------------------------------------------------------------------------
  // A write-path AW on offer stays until taken. A background AW stays only
  // while the port has the trie selected, and otherwise gives way to a
  // write-back, so that a formatter burst held back by L2 traffic never
  // blocks the write-back that a walk waits for. W follows the AW order
  // through a small owner queue, so a writer may send its next AW while the
  // data of its last burst is still going out. With the queue empty the
  // writer of the AW on offer sends W along with it, because the port starts
  // a background burst only with W empty and counts on it being gone within
  // two cycles. A burst whose last beat leaves before its AW is taken is not
  // queued, and early_done_r stops the next one from following early. An
  // escalated burst goes as write-path traffic, and an urgent formatter burst
  // goes ahead of write-backs.
  typedef enum logic [1:0] {
    WR_NONE,
    WR_WB,
    WR_FMT
  } writer_e;

  localparam int unsigned W_OPEN = 4;

  writer_e       aw_offer_r;
  logic          aw_offer_bg_r;
  logic          aw_held;
  writer_e       aw_sel;
  writer_e       w_owner;
  logic    [1:0] w_owner_bits;
  logic          w_owner_valid;
  logic          w_queue_ready;
  logic          aw_take;
  logic          w_last_take;
  logic          w_early;
  logic          early_last;
  logic          early_done_r;

  assign aw_held = (aw_offer_r != WR_NONE) && (i_dram_aw_sel || !aw_offer_bg_r);

  always_comb begin
    if (aw_held) aw_sel = aw_offer_r;
    else if (!w_queue_ready) aw_sel = WR_NONE;
    else if (fmt_aw_valid && fmt_urgent) aw_sel = WR_FMT;
    else if (wb_aw_valid) aw_sel = WR_WB;
    else if (fmt_aw_valid) aw_sel = WR_FMT;
    else aw_sel = WR_NONE;
  end

  assign o_dram_aw_valid = (aw_sel == WR_WB) ? wb_aw_valid : (aw_sel == WR_FMT) ? fmt_aw_valid : 1'b0;
  assign o_dram_aw = (aw_sel == WR_FMT) ? fmt_aw : wb_aw;
  assign wb_aw_ready = (aw_sel == WR_WB) && i_dram_aw_ready;
  assign fmt_aw_ready = (aw_sel == WR_FMT) && i_dram_aw_ready;
  assign aw_take = o_dram_aw_valid && i_dram_aw_ready;
  assign o_dram_aw_bg = aw_held ? aw_offer_bg_r :
      ((aw_sel == WR_FMT && !fmt_urgent) || (aw_sel == WR_WB && wb_aw_bg && !wb_esc));

  // Only the head of the queue is used
  /* verilator lint_off PINCONNECTEMPTY */
  fj_fifo #(
      .WIDTH($bits(writer_e)),
      .DEPTH(W_OPEN)
  ) u_w_owner (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(aw_take && !early_done_r && !early_last),
      .o_ready(w_queue_ready),
      .i_data (aw_sel),
      .o_valid(w_owner_valid),
      .i_ready(w_last_take),
      .o_data (w_owner_bits),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // A background AW may still give way until the port selects it, so its
  // beat goes early only from then on
  assign w_early = !w_owner_valid && !early_done_r && (aw_sel != WR_NONE) &&
      (!o_dram_aw_bg || i_dram_aw_sel);
  always_comb begin
    if (w_owner_valid) w_owner = writer_e'(w_owner_bits);
    else if (w_early) w_owner = aw_sel;
    else w_owner = WR_NONE;
  end

  assign o_dram_w_valid = (w_owner == WR_WB) ? wb_w_valid : (w_owner == WR_FMT) ? fmt_w_valid : 1'b0;
  assign o_dram_w = (w_owner == WR_FMT) ? fmt_w : wb_w;
  assign wb_w_ready = (w_owner == WR_WB) && i_dram_w_ready;
  assign fmt_w_ready = (w_owner == WR_FMT) && i_dram_w_ready;
  assign w_last_take = o_dram_w_valid && i_dram_w_ready && o_dram_w.last;
  assign early_last = !w_owner_valid && w_last_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_offer_r    <= WR_NONE;
      aw_offer_bg_r <= 1'b0;
    end else begin
      aw_offer_r    <= writer_e'((o_dram_aw_valid && !i_dram_aw_ready) ? aw_sel : WR_NONE);
      aw_offer_bg_r <= o_dram_aw_bg;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) early_done_r <= 1'b0;
    else if (aw_take) early_done_r <= 1'b0;
    else if (early_last) early_done_r <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Background escalation
  // ---------------------------------------------------------------------------
  // Background bursts are wanted while a redo boundary waits at the scheduler
  // and while a start or restore formats the slots. The age then counts the
  // cycles in which a background burst waits, and at ESC_AGE one burst is
  // offered to the port as write-path traffic, a formatter burst first. Any
  // escalated take, and any take of the waiting writer, restarts the age, so
  // escalated bursts are at least ESC_AGE cycles apart. Write-path bursts of
  // the write-back engine restart nothing.
  localparam int unsigned ESC_AGE = 16;
  localparam int unsigned ESC_AGE_W = $clog2(ESC_AGE + 1);

  logic                 start_fmt_r;
  logic                 bg_want;
  logic                 wb_wait;
  logic                 bg_wait;
  logic                 offer_esc;
  logic                 offer_esc_r;
  logic                 esc_take;
  logic                 wait_take;
  logic [ESC_AGE_W-1:0] esc_age_r;
  logic                 esc;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) start_fmt_r <= 1'b0;
    else if (i_start) start_fmt_r <= 1'b1;
    else if (o_start_done) start_fmt_r <= 1'b0;
  end

  assign bg_want   = i_boundary_wait || start_fmt_r;
  assign wb_wait   = wb_aw_valid && wb_aw_bg;
  assign bg_wait   = fmt_wait || wb_wait;
  assign esc_take  = aw_take && offer_esc;
  assign wait_take = (fmt_aw_valid && fmt_aw_ready) || (wb_aw_valid && wb_aw_ready && wb_aw_bg && !fmt_wait);

  // An offer keeps its escalation while the port holds it
  assign offer_esc = aw_held ? offer_esc_r :
      (!o_dram_aw_bg && ((aw_sel == WR_FMT) || (aw_sel == WR_WB && wb_aw_bg)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) offer_esc_r <= 1'b0;
    else offer_esc_r <= offer_esc;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) esc_age_r <= '0;
    else if (!bg_want || esc_take || wait_take) esc_age_r <= '0;
    else if (bg_wait && esc_age_r != ESC_AGE_W'(ESC_AGE)) esc_age_r <= esc_age_r + 1'b1;
  end

  assign esc        = bg_want && (esc_age_r == ESC_AGE_W'(ESC_AGE));
  assign fmt_urgent = esc && fmt_wait;
  assign wb_esc     = esc && !fmt_wait;

  assign wb_b_valid  = i_dram_b_valid && (i_dram_b.id[IID_W-1:IID_W-2] != IID_FMT);
  assign fmt_b_valid = i_dram_b_valid && (i_dram_b.id[IID_W-1:IID_W-2] == IID_FMT);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FJ_ASSERT
  a_w_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_dram_w_valid && !w_owner_valid && !w_early))
  else $error("fj_trie: write data with no burst open");

  logic   aw_hold_r;
  logic   aw_bg_r;
  mem_a_t aw_prev_r;

  always_ff @(posedge i_clk) begin
    aw_hold_r <= i_rst_n && o_dram_aw_valid && !i_dram_aw_ready;
    aw_bg_r   <= o_dram_aw_bg;
    aw_prev_r <= o_dram_aw;
  end

  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(aw_hold_r && (i_dram_aw_sel || !aw_bg_r)) ||
      (o_dram_aw_valid && o_dram_aw == aw_prev_r && o_dram_aw_bg == aw_bg_r))
  else $error("fj_trie: AW changed while stalled");

  a_fmt_urgent_offer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (fmt_urgent && fmt_aw_valid && w_queue_ready && !(aw_held && aw_offer_r != WR_FMT)) |->
      (aw_sel == WR_FMT && (!o_dram_aw_bg || i_dram_aw_sel)))
  else $error("fj_trie: urgent formatter burst not offered as write-path traffic");

  a_wb_esc_offer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (wb_esc && wb_aw_valid && w_queue_ready && !aw_held) |-> (aw_sel == WR_WB && !o_dram_aw_bg))
  else $error("fj_trie: escalated write-back not offered as write-path traffic");

  // Background bursts go as write-path traffic only once escalated
  a_esc_wanted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_dram_aw_valid && !o_dram_aw_bg && !aw_held && ((aw_sel == WR_FMT) || wb_aw_bg)) |-> esc)
  else $error("fj_trie: background burst offered as write-path traffic with no escalation");

  // Escalated takes at least ESC_AGE cycles apart
  logic [ESC_AGE_W-1:0] esc_since_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) esc_since_r <= ESC_AGE_W'(ESC_AGE);
    else if (esc_take) esc_since_r <= '0;
    else if (esc_since_r != ESC_AGE_W'(ESC_AGE)) esc_since_r <= esc_since_r + 1'b1;
  end

  a_esc_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) esc_take |-> (esc_since_r == ESC_AGE_W'(ESC_AGE)))
  else $error("fj_trie: escalated bursts less than %0d cycles apart", ESC_AGE);

  a_pclaim_off :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      REDO_EN || !(o_pclaim_ready || o_scan_ready || o_pclaim_rsp_valid || o_alloc_take ||
      o_fold_ready || o_fwd_valid || o_prev_valid))
  else $error("fj_trie: previous-trie port active without the redo path");
`endif

endmodule
