// =============================================================================
// fj_cpr_write.sv : write path, undo log and DRAM master
// =============================================================================

module fj_cpr_write
  import fj_cpr_pkg::*;
#(
    parameter  bit          REDO_EN   = 1'b1,
    parameter  int unsigned S_ID_W    = 6,
    localparam int unsigned SEG_CNT_W = $clog2(RETAINED + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // L2 slave
    input  logic              i_s_axi_awvalid,
    output logic              o_s_axi_awready,
    input  logic [S_ID_W-1:0] i_s_axi_awid,
    input  logic [  PA_W-1:0] i_s_axi_awaddr,
    input  logic [       7:0] i_s_axi_awlen,
    input  logic [       2:0] i_s_axi_awsize,
    input  logic [       1:0] i_s_axi_awburst,
    input  logic              i_s_axi_wvalid,
    output logic              o_s_axi_wready,
    input  logic [DATA_W-1:0] i_s_axi_wdata,
    input  logic [STRB_W-1:0] i_s_axi_wstrb,
    input  logic              i_s_axi_wlast,
    output logic              o_s_axi_bvalid,
    input  logic              i_s_axi_bready,
    output logic [S_ID_W-1:0] o_s_axi_bid,
    output logic [       1:0] o_s_axi_bresp,
    input  logic              i_s_axi_arvalid,
    output logic              o_s_axi_arready,
    input  logic [S_ID_W-1:0] i_s_axi_arid,
    input  logic [  PA_W-1:0] i_s_axi_araddr,
    input  logic [       7:0] i_s_axi_arlen,
    input  logic [       2:0] i_s_axi_arsize,
    input  logic [       1:0] i_s_axi_arburst,
    output logic              o_s_axi_rvalid,
    input  logic              i_s_axi_rready,
    output logic [S_ID_W-1:0] o_s_axi_rid,
    output logic [DATA_W-1:0] o_s_axi_rdata,
    output logic [       1:0] o_s_axi_rresp,
    output logic              o_s_axi_rlast,

    // DRAM master
    output logic              o_m_dram_axi_awvalid,
    input  logic              i_m_dram_axi_awready,
    output logic [M_ID_W-1:0] o_m_dram_axi_awid,
    output logic [  PA_W-1:0] o_m_dram_axi_awaddr,
    output logic [       7:0] o_m_dram_axi_awlen,
    output logic [       2:0] o_m_dram_axi_awsize,
    output logic [       1:0] o_m_dram_axi_awburst,
    output logic              o_m_dram_axi_wvalid,
    input  logic              i_m_dram_axi_wready,
    output logic [DATA_W-1:0] o_m_dram_axi_wdata,
    output logic [STRB_W-1:0] o_m_dram_axi_wstrb,
    output logic              o_m_dram_axi_wlast,
    input  logic              i_m_dram_axi_bvalid,
    output logic              o_m_dram_axi_bready,
    input  logic [M_ID_W-1:0] i_m_dram_axi_bid,
    input  logic [       1:0] i_m_dram_axi_bresp,
    output logic              o_m_dram_axi_arvalid,
    input  logic              i_m_dram_axi_arready,
    output logic [M_ID_W-1:0] o_m_dram_axi_arid,
    output logic [  PA_W-1:0] o_m_dram_axi_araddr,
    output logic [       7:0] o_m_dram_axi_arlen,
    output logic [       2:0] o_m_dram_axi_arsize,
    output logic [       1:0] o_m_dram_axi_arburst,
    input  logic              i_m_dram_axi_rvalid,
    output logic              o_m_dram_axi_rready,
    input  logic [M_ID_W-1:0] i_m_dram_axi_rid,
    input  logic [DATA_W-1:0] i_m_dram_axi_rdata,
    input  logic [       1:0] i_m_dram_axi_rresp,
    input  logic              i_m_dram_axi_rlast,

    // Ownership hint
    input  logic            i_hint_valid,
    output logic            o_hint_ready,
    input  logic [PA_W-1:0] i_hint_addr,

    // Configuration and control
    input cfg_t i_cfg,
    input logic i_enable,
    input logic i_unit_start,
    input logic i_scrub_tick,

    // Scheduler
    input logic   i_redo_boundary,
    input logic   i_boundary_wait,
    input epoch_t i_epoch,
    input logic   i_advance,

    // Trie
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
    input  logic       i_fold_valid,
    output logic       o_fold_ready,
    input  fold_req_t  i_fold,
    input  logic       i_alloc_valid,
    input  mptr_t      i_alloc_ptr,
    input  logic       i_alloc_exhausted,
    output logic       o_alloc_take,
    input  logic       i_alloc_reset,
    output slot_t      o_prev_slot,
    output logic       o_prev_valid,
    output gen_t       o_prev_gen,
    output node_t      o_prev_int_count,
    output node_t      o_prev_leaf_count,
    output logic       o_prev_synced,
    output logic       o_prev_flushed,
    input  logic       i_prev_drop,
    output logic       o_fwd_exhausted,
    output logic       o_trie_lost,
    output logic       o_trie_lost_level,
    output logic       o_trie_start_done,
    output logic       o_slot_ready,
    output logic       o_mark_pend,
    output pa_t        o_lost_addr,
    output logic       o_trie_idle,

    // Interceptor
    input  logic                           i_claim_valid,
    input  claim_tag_t                     i_claim_tag,
    input  line_t                          i_claim_line,
    input  logic                           i_claim_drop_valid,
    input  claim_tag_t                     i_claim_drop_tag,
    output logic       [CLAIM_ENTRIES-1:0] o_claim_granted,
    output logic                           o_icpt_idle,
    output logic                           o_claim_take,
    input  logic                           i_claim_hold,

    // Undo-log writer
    output logic                                        o_undo_fwd_error,
    output logic                                        o_undo_fwd_idle,
    output seg_t                        [ RETAINED-1:0] o_seg_table,
    output logic                        [SEG_CNT_W-1:0] o_seg_count,
    output ring_pos_t                                   o_wr_pos,
    output seq_t                                        o_next_seq,
    output logic                                        o_undo_abort,
    output logic                                        o_undo_discard_error,
    output fj_undo_wr_pkg::undo_abort_e                 o_undo_abort_cause,
    output pa_t                                         o_undo_abort_addr,
    output logic                                        o_undo_aborted,
    output logic                                        o_undo_dropped,
    output logic                                        o_cnt_fwd,
    output logic                                        o_undo_idle,

    // DRAM reads of the redo cluster
    output logic   o_recov_r_valid,
    input  logic   i_redo_ar_valid,
    output logic   o_redo_ar_ready,
    input  mem_a_t i_redo_ar,

    // DRAM responses
    output mem_b_t o_dram_b,
    output mem_r_t o_dram_r,

    // MRAM client of the forwards
    output logic   o_fwd_aw_valid,
    input  logic   i_fwd_aw_ready,
    output mem_a_t o_fwd_aw,
    output logic   o_fwd_w_valid,
    input  logic   i_fwd_w_ready,
    output mem_w_t o_fwd_w,
    input  logic   i_fwd_b_valid,
    output logic   o_fwd_ar_valid,
    input  logic   i_fwd_ar_ready,
    output mem_a_t o_fwd_ar,
    input  logic   i_fwd_r_valid,
    input  mem_b_t i_mram_b,
    input  mem_r_t i_mram_r,

    // Decision pipeline
    output logic o_filter_busy,

    // Recovery
    input logic       i_truncate_valid,
    input logic [3:0] i_truncate_depth,
    input logic       i_block,

    // Tracking state
    input logic i_tracking_lost,

    // Recovery DRAM client
    input  logic   i_recov_aw_valid,
    output logic   o_recov_aw_ready,
    input  mem_a_t i_recov_aw,
    input  logic   i_recov_w_valid,
    output logic   o_recov_w_ready,
    input  mem_w_t i_recov_w,
    output logic   o_recov_b_valid,
    input  logic   i_recov_ar_valid,
    output logic   o_recov_ar_ready,
    input  mem_a_t i_recov_ar,

    // ECC events
    output logic o_icpt_ecc_corr,
    output logic o_icpt_ecc_uncorr,
    output logic o_flt_ecc_corr,
    output logic o_flt_ecc_uncorr,
    output logic o_trie_ecc_corr,
    output logic o_trie_ecc_uncorr,

    // Counter pulses
    output logic o_cnt_write,
    output logic o_cnt_hint,
    output logic o_cnt_hit,
    output logic o_cnt_trie_hit,
    output logic o_cnt_record,

    // DRAM guard
    output logic             o_dram_guard_hit,
    output logic [SRC_W-1:0] o_dram_guard_client,
    output pa_t              o_dram_guard_addr
);

  // ===========================================================================
  // Unit connections
  // ===========================================================================
  localparam int unsigned N_DCLI = 4;

  // Decision pipeline
  logic dec_valid;
  logic dec_ready;
  dec_req_t dec;
  logic rel_flt_valid;
  ent_t rel_flt_ent;
  logic miss_valid;
  logic miss_ready;
  dec_req_t miss;
  logic fill_valid;
  flt_fill_t fill;
  logic rel_trie_valid;
  ent_t rel_trie_ent;
  logic log_valid;
  logic log_ready;
  log_req_t log_req;
  logic rel_undo_valid;
  ent_t rel_undo_ent;

  // Trie
  slot_t cur_slot;
  logic fwd_dec_valid;
  ent_t fwd_dec_ent;
  logic fwd_dec;
  mptr_t fwd_dec_ptr;

  // Interceptor
  logic claim_ready;
  logic [WR_ENTRIES+HINT_ENTRIES-1:0] line_free;
  logic log_free;
  logic log_valid_free;

  // Undo-log writer
  seg_t seg_list[RETAINED];
  logic [WR_ENTRIES+HINT_ENTRIES-1:0] undo_read_open;
  epoch_t start_epoch;

  // DRAM clients: 0 L2, 1 undo writer, 2 trie walker, 3 recovery
  logic [N_DCLI-1:0] d_aw_valid;
  logic [N_DCLI-1:0] d_aw_ready;
  mem_a_t [N_DCLI-1:0] d_aw;
  logic [N_DCLI-1:0] d_w_valid;
  logic [N_DCLI-1:0] d_w_ready;
  mem_w_t [N_DCLI-1:0] d_w;
  logic [N_DCLI-1:0] d_b_valid;
  logic [N_DCLI-1:0] d_ar_valid;
  logic [N_DCLI-1:0] d_ar_ready;
  mem_a_t [N_DCLI-1:0] d_ar;
  logic [N_DCLI-1:0] d_r_valid;
  logic [N_DCLI-1:0] d_guard_en;
  region_t [N_DCLI-1:0][NUM_REGIONS-1:0] d_guard_win;

  // The scheduler shows the new epoch in its advance cycle, while a write
  // accepted in that cycle still belongs to the old interval.
  epoch_t epoch_q;
  epoch_t icpt_epoch;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) epoch_q <= '0;
    else epoch_q <= i_epoch;
  end

  assign icpt_epoch = i_advance ? epoch_q : i_epoch;

  // ===========================================================================
  // Write interceptor
  // ===========================================================================
  // Copier claims pause while a rollback drains. The drain waits for an idle
  // interceptor, which a running copy would otherwise hold busy with new
  // claims until it ends.
  logic claim_offer;

  assign claim_offer  = i_claim_valid && !i_claim_hold;
  assign o_claim_take = claim_ready && !i_claim_hold;

  fj_icpt #(
      .S_ID_W(S_ID_W)
  ) u_icpt (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_s_axi_awvalid   (i_s_axi_awvalid),
      .o_s_axi_awready   (o_s_axi_awready),
      .i_s_axi_awid      (i_s_axi_awid),
      .i_s_axi_awaddr    (i_s_axi_awaddr),
      .i_s_axi_awlen     (i_s_axi_awlen),
      .i_s_axi_awsize    (i_s_axi_awsize),
      .i_s_axi_awburst   (i_s_axi_awburst),
      .i_s_axi_wvalid    (i_s_axi_wvalid),
      .o_s_axi_wready    (o_s_axi_wready),
      .i_s_axi_wdata     (i_s_axi_wdata),
      .i_s_axi_wstrb     (i_s_axi_wstrb),
      .i_s_axi_wlast     (i_s_axi_wlast),
      .o_s_axi_bvalid    (o_s_axi_bvalid),
      .i_s_axi_bready    (i_s_axi_bready),
      .o_s_axi_bid       (o_s_axi_bid),
      .o_s_axi_bresp     (o_s_axi_bresp),
      .i_s_axi_arvalid   (i_s_axi_arvalid),
      .o_s_axi_arready   (o_s_axi_arready),
      .i_s_axi_arid      (i_s_axi_arid),
      .i_s_axi_araddr    (i_s_axi_araddr),
      .i_s_axi_arlen     (i_s_axi_arlen),
      .i_s_axi_arsize    (i_s_axi_arsize),
      .i_s_axi_arburst   (i_s_axi_arburst),
      .o_s_axi_rvalid    (o_s_axi_rvalid),
      .i_s_axi_rready    (i_s_axi_rready),
      .o_s_axi_rid       (o_s_axi_rid),
      .o_s_axi_rdata     (o_s_axi_rdata),
      .o_s_axi_rresp     (o_s_axi_rresp),
      .o_s_axi_rlast     (o_s_axi_rlast),
      .i_hint_valid      (i_hint_valid),
      .o_hint_ready      (o_hint_ready),
      .i_hint_addr       (i_hint_addr),
      .i_claim_valid     (claim_offer),
      .o_claim_ready     (claim_ready),
      .i_claim_tag       (i_claim_tag),
      .i_claim_line      (i_claim_line),
      .o_claim_granted   (o_claim_granted),
      .i_claim_drop_valid(i_claim_drop_valid),
      .i_claim_drop_tag  (i_claim_drop_tag),
      .i_cfg             (i_cfg),
      .i_enable          (i_enable),
      .i_block           (i_block),
      .i_epoch           (icpt_epoch),
      .i_advance         (i_advance),
      .o_dec_valid       (dec_valid),
      .i_dec_ready       (dec_ready),
      .o_dec             (dec),
      .o_mark_pend       (o_mark_pend),
      .i_rel_flt_valid   (rel_flt_valid),
      .i_rel_flt_ent     (rel_flt_ent),
      .i_rel_trie_valid  (rel_trie_valid),
      .i_rel_trie_ent    (rel_trie_ent),
      .i_rel_undo_valid  (rel_undo_valid),
      .i_rel_undo_ent    (rel_undo_ent),
      .i_read_open       (undo_read_open),
      .o_dram_aw_valid   (d_aw_valid[DSRC_L2]),
      .i_dram_aw_ready   (d_aw_ready[DSRC_L2]),
      .o_dram_aw         (d_aw[DSRC_L2]),
      .o_dram_w_valid    (d_w_valid[DSRC_L2]),
      .i_dram_w_ready    (d_w_ready[DSRC_L2]),
      .o_dram_w          (d_w[DSRC_L2]),
      .i_dram_b_valid    (d_b_valid[DSRC_L2]),
      .i_dram_b          (o_dram_b),
      .o_dram_ar_valid   (d_ar_valid[DSRC_L2]),
      .i_dram_ar_ready   (d_ar_ready[DSRC_L2]),
      .o_dram_ar         (d_ar[DSRC_L2]),
      .i_dram_r_valid    (d_r_valid[DSRC_L2]),
      .i_dram_r          (o_dram_r),
      .o_idle            (o_icpt_idle),
      .o_line_free       (line_free),
      .o_cnt_write       (o_cnt_write),
      .o_cnt_hint        (o_cnt_hint),
      .i_scrub_tick      (i_scrub_tick),
      .o_ecc_corr        (o_icpt_ecc_corr),
      .o_ecc_uncorr      (o_icpt_ecc_uncorr)
  );

  // ===========================================================================
  // First-write filter
  // ===========================================================================
  fj_filter u_filter (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_dec_valid (dec_valid),
      .o_dec_ready (dec_ready),
      .i_dec       (dec),
      .o_rel_valid (rel_flt_valid),
      .o_rel_ent   (rel_flt_ent),
      .o_miss_valid(miss_valid),
      .i_miss_ready(miss_ready),
      .o_miss      (miss),
      .i_fill_valid(fill_valid),
      .i_fill      (fill),
      .i_clear     (i_unit_start || (i_redo_boundary && i_tracking_lost)),
      .o_busy      (o_filter_busy),
      .o_cnt_hit   (o_cnt_hit),
      .i_scrub_tick(i_scrub_tick),
      .o_ecc_corr  (o_flt_ecc_corr),
      .o_ecc_uncorr(o_flt_ecc_uncorr)
  );

  // ===========================================================================
  // Trie walker
  // ===========================================================================
  // Traffic classes at the DRAM port
  logic              trie_aw_bg;
  logic              d_bg_hold;
  logic [N_DCLI-1:0] d_aw_bg;
  logic [N_DCLI-1:0] d_aw_sel;
  logic [N_DCLI-1:0] d_ar_bg;

  assign d_bg_hold = i_s_axi_awvalid || d_aw_valid[DSRC_L2] || d_w_valid[DSRC_L2];

  always_comb begin
    d_aw_bg            = '0;
    d_aw_bg[DSRC_TRIE] = trie_aw_bg;
  end

  fj_trie #(
      .REDO_EN(REDO_EN)
  ) u_trie (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (i_cfg),
      .i_enable          (i_enable),
      .i_start           (i_unit_start),
      .o_start_done      (o_trie_start_done),
      .o_slot_ready      (o_slot_ready),
      .i_boundary_wait   (i_boundary_wait),
      .i_op_valid        (miss_valid),
      .o_op_ready        (miss_ready),
      .i_op              (miss),
      .o_rel_valid       (rel_trie_valid),
      .o_rel_ent         (rel_trie_ent),
      .o_fill_valid      (fill_valid),
      .o_fill            (fill),
      .o_log_valid       (log_valid),
      .i_log_ready       (log_ready && log_free),
      .o_log             (log_req),
      .i_abort           (i_alloc_reset),
      .o_fwd_valid       (fwd_dec_valid),
      .o_fwd_ent         (fwd_dec_ent),
      .o_fwd             (fwd_dec),
      .o_fwd_ptr         (fwd_dec_ptr),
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
      .o_cur_slot        (cur_slot),
      .o_prev_slot       (o_prev_slot),
      .o_prev_valid      (o_prev_valid),
      .o_prev_gen        (o_prev_gen),
      .o_prev_int_count  (o_prev_int_count),
      .o_prev_leaf_count (o_prev_leaf_count),
      .o_prev_synced     (o_prev_synced),
      .o_prev_flushed    (o_prev_flushed),
      .i_prev_drop       (i_prev_drop),
      .o_dram_aw_valid   (d_aw_valid[DSRC_TRIE]),
      .i_dram_aw_ready   (d_aw_ready[DSRC_TRIE]),
      .o_dram_aw         (d_aw[DSRC_TRIE]),
      .o_dram_aw_bg      (trie_aw_bg),
      .i_dram_aw_sel     (d_aw_sel[DSRC_TRIE]),
      .o_dram_w_valid    (d_w_valid[DSRC_TRIE]),
      .i_dram_w_ready    (d_w_ready[DSRC_TRIE]),
      .o_dram_w          (d_w[DSRC_TRIE]),
      .i_dram_b_valid    (d_b_valid[DSRC_TRIE]),
      .i_dram_b          (o_dram_b),
      .o_dram_ar_valid   (d_ar_valid[DSRC_TRIE]),
      .i_dram_ar_ready   (d_ar_ready[DSRC_TRIE]),
      .o_dram_ar         (d_ar[DSRC_TRIE]),
      .i_dram_r_valid    (d_r_valid[DSRC_TRIE]),
      .i_dram_r          (o_dram_r),
      .o_trie_lost       (o_trie_lost),
      .o_lost            (o_trie_lost_level),
      .o_lost_addr       (o_lost_addr),
      .o_idle            (o_trie_idle),
      .o_cnt_trie_hit    (o_cnt_trie_hit),
      .i_scrub_tick      (i_scrub_tick),
      .o_ecc_corr        (o_trie_ecc_corr),
      .o_ecc_uncorr      (o_trie_ecc_uncorr)
  );

  // The current slot is only read inside the walker
  logic unused_slot;
  assign unused_slot    = ^cur_slot;

  // ===========================================================================
  // Undo-log writer
  // ===========================================================================
  // The writer sees every miss the trie takes and reads the old line once
  // every older write on the line has its DRAM B response. A log request
  // waits for the same condition, because records leave in ring order and a
  // buffer taken ahead of an older write on its line would wait for that
  // write's record. Older entries never wait for younger ones, so holding the
  // stream here cannot deadlock.
  assign log_free       = (log_req.kind == DEC_MARK) || line_free[log_req.ent];
  assign log_valid_free = log_valid && log_free;

  // The writer opens its first segment with the epoch the scheduler takes at
  // the same start pulse.
  always_comb begin
    start_epoch       = i_epoch;
    start_epoch.gin   = i_epoch.gin + 1'b1;
    start_epoch.stamp = '0;
    start_epoch.gen   = i_epoch.gen + 1'b1;
  end

  fj_undo_wr u_undo_wr (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (i_cfg),
      .i_enable        (i_enable),
      .i_start         (i_unit_start),
      .i_start_epoch   (start_epoch),
      .i_miss_valid    (miss_valid && miss_ready),
      .i_miss          (miss),
      .i_line_free     (line_free),
      .i_drop_valid    (rel_trie_valid),
      .i_drop_ent      (rel_trie_ent),
      .o_read_open     (undo_read_open),
      .i_log_valid     (log_valid_free),
      .o_log_ready     (log_ready),
      .i_log           (log_req),
      .o_rel_valid     (rel_undo_valid),
      .o_rel_ent       (rel_undo_ent),
      .o_dram_aw_valid (d_aw_valid[DSRC_UNDO]),
      .i_dram_aw_ready (d_aw_ready[DSRC_UNDO]),
      .o_dram_aw       (d_aw[DSRC_UNDO]),
      .o_dram_w_valid  (d_w_valid[DSRC_UNDO]),
      .i_dram_w_ready  (d_w_ready[DSRC_UNDO]),
      .o_dram_w        (d_w[DSRC_UNDO]),
      .i_dram_b_valid  (d_b_valid[DSRC_UNDO]),
      .i_dram_b        (o_dram_b),
      .o_dram_ar_valid (d_ar_valid[DSRC_UNDO]),
      .i_dram_ar_ready (d_ar_ready[DSRC_UNDO]),
      .o_dram_ar       (d_ar[DSRC_UNDO]),
      .i_dram_r_valid  (d_r_valid[DSRC_UNDO]),
      .i_dram_r        (o_dram_r),
      .o_mram_aw_valid (o_fwd_aw_valid),
      .i_mram_aw_ready (i_fwd_aw_ready),
      .o_mram_aw       (o_fwd_aw),
      .o_mram_w_valid  (o_fwd_w_valid),
      .i_mram_w_ready  (i_fwd_w_ready),
      .o_mram_w        (o_fwd_w),
      .i_mram_b_valid  (i_fwd_b_valid),
      .i_mram_b        (i_mram_b),
      .o_mram_ar_valid (o_fwd_ar_valid),
      .i_mram_ar_ready (i_fwd_ar_ready),
      .o_mram_ar       (o_fwd_ar),
      .i_mram_r_valid  (i_fwd_r_valid),
      .i_mram_r        (i_mram_r),
      .i_fwd_valid     (fwd_dec_valid),
      .i_fwd_ent       (fwd_dec_ent),
      .i_fwd           (fwd_dec),
      .i_fwd_ptr       (fwd_dec_ptr),
      .o_seg           (seg_list),
      .o_seg_count     (o_seg_count),
      .o_wr_pos        (o_wr_pos),
      .o_next_seq      (o_next_seq),
      .i_truncate_valid(i_truncate_valid),
      .i_truncate_depth(i_truncate_depth),
      .i_seg_abort     (o_trie_lost),
      .o_abort         (o_undo_abort),
      .o_discard_error (o_undo_discard_error),
      .o_abort_cause   (o_undo_abort_cause),
      .o_abort_addr    (o_undo_abort_addr),
      .o_aborted       (o_undo_aborted),
      .o_dropped       (o_undo_dropped),
      .o_fwd_error     (o_undo_fwd_error),
      .o_fwd_idle      (o_undo_fwd_idle),
      .o_idle          (o_undo_idle),
      .o_cnt_record    (o_cnt_record),
      .o_cnt_fwd       (o_cnt_fwd)
  );

  for (genvar s = 0; s < RETAINED; s++) begin : g_seg
    assign o_seg_table[s] = seg_list[s];
  end

  // ===========================================================================
  // DRAM master
  // ===========================================================================
  // Guard windows: the ring for the writer, the three build slots for the
  // trie walker and the protected regions for recovery.
  always_comb begin
    d_guard_en                      = '0;
    d_guard_win                     = '0;
    d_guard_en[DSRC_UNDO]           = 1'b1;
    d_guard_win[DSRC_UNDO][0].base  = i_cfg.ring_base;
    d_guard_win[DSRC_UNDO][0].pages = i_cfg.ring_pages;
    d_guard_en[DSRC_TRIE]           = 1'b1;
    d_guard_win[DSRC_TRIE][0].base  = i_cfg.meta_base;
    d_guard_win[DSRC_TRIE][0].pages = i_cfg.meta_slot_pages + (i_cfg.meta_slot_pages << 1);
    d_guard_en[DSRC_RECOV]          = 1'b1;
    d_guard_win[DSRC_RECOV]         = i_cfg.region;
  end

  // Recovery source, writes and responses
  assign d_aw_valid[DSRC_RECOV] = i_recov_aw_valid;
  assign d_aw[DSRC_RECOV]       = i_recov_aw;
  assign d_w_valid[DSRC_RECOV]  = i_recov_w_valid;
  assign d_w[DSRC_RECOV]        = i_recov_w;
  assign o_recov_aw_ready       = d_aw_ready[DSRC_RECOV];
  assign o_recov_w_ready        = d_w_ready[DSRC_RECOV];
  assign o_recov_b_valid        = d_b_valid[DSRC_RECOV];
  assign o_recov_r_valid        = d_r_valid[DSRC_RECOV];

  fj_mem_port #(
      .N_CLIENTS(N_DCLI),
      .ADDR_W   (PA_W)
  ) u_dram_port (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_c_aw_valid  (d_aw_valid),
      .o_c_aw_ready  (d_aw_ready),
      .i_c_aw        (d_aw),
      .i_c_aw_bg     (d_aw_bg),
      .o_c_aw_sel    (d_aw_sel),
      .i_c_w_valid   (d_w_valid),
      .o_c_w_ready   (d_w_ready),
      .i_c_w         (d_w),
      .o_c_b_valid   (d_b_valid),
      .o_c_b         (o_dram_b),
      .i_c_ar_valid  (d_ar_valid),
      .o_c_ar_ready  (d_ar_ready),
      .i_c_ar        (d_ar),
      .i_c_ar_bg     (d_ar_bg),
      .o_c_r_valid   (d_r_valid),
      .o_c_r         (o_dram_r),
      .i_bg_aw_hold  (d_bg_hold),
      .o_m_awvalid   (o_m_dram_axi_awvalid),
      .i_m_awready   (i_m_dram_axi_awready),
      .o_m_awid      (o_m_dram_axi_awid),
      .o_m_awaddr    (o_m_dram_axi_awaddr),
      .o_m_awlen     (o_m_dram_axi_awlen),
      .o_m_awsize    (o_m_dram_axi_awsize),
      .o_m_awburst   (o_m_dram_axi_awburst),
      .o_m_wvalid    (o_m_dram_axi_wvalid),
      .i_m_wready    (i_m_dram_axi_wready),
      .o_m_wdata     (o_m_dram_axi_wdata),
      .o_m_wstrb     (o_m_dram_axi_wstrb),
      .o_m_wlast     (o_m_dram_axi_wlast),
      .i_m_bvalid    (i_m_dram_axi_bvalid),
      .o_m_bready    (o_m_dram_axi_bready),
      .i_m_bid       (i_m_dram_axi_bid),
      .i_m_bresp     (i_m_dram_axi_bresp),
      .o_m_arvalid   (o_m_dram_axi_arvalid),
      .i_m_arready   (i_m_dram_axi_arready),
      .o_m_arid      (o_m_dram_axi_arid),
      .o_m_araddr    (o_m_dram_axi_araddr),
      .o_m_arlen     (o_m_dram_axi_arlen),
      .o_m_arsize    (o_m_dram_axi_arsize),
      .o_m_arburst   (o_m_dram_axi_arburst),
      .i_m_rvalid    (i_m_dram_axi_rvalid),
      .o_m_rready    (o_m_dram_axi_rready),
      .i_m_rid       (i_m_dram_axi_rid),
      .i_m_rdata     (i_m_dram_axi_rdata),
      .i_m_rresp     (i_m_dram_axi_rresp),
      .i_m_rlast     (i_m_dram_axi_rlast),
      .i_guard_en    (d_guard_en),
      .i_guard_win   (d_guard_win),
      .o_guard_hit   (o_dram_guard_hit),
      .o_guard_client(o_dram_guard_client),
      .o_guard_addr  (o_dram_guard_addr)
  );

  // ===========================================================================
  // Recovery and redo reads
  // ===========================================================================
  // The recovery source on the DRAM port is shared: recovery reads and writes
  // with IID[5] clear, and the copier and committer only read, with IID[5]
  // set.
  logic grant_redo_r;
  logic grant_redo;
  logic ar_wait_r;

  always_comb begin
    if (ar_wait_r) grant_redo = grant_redo_r;
    else if (i_recov_ar_valid && i_redo_ar_valid) grant_redo = !grant_redo_r;
    else grant_redo = i_redo_ar_valid;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grant_redo_r <= 1'b0;
      ar_wait_r    <= 1'b0;
    end else begin
      if (d_ar_valid[DSRC_RECOV]) grant_redo_r <= grant_redo;
      ar_wait_r <= d_ar_valid[DSRC_RECOV] && !d_ar_ready[DSRC_RECOV];
    end
  end

  assign d_ar_valid[DSRC_RECOV] = grant_redo ? i_redo_ar_valid : i_recov_ar_valid;
  assign d_ar[DSRC_RECOV]       = grant_redo ? i_redo_ar : i_recov_ar;
  assign o_recov_ar_ready       = d_ar_ready[DSRC_RECOV] && !grant_redo;
  assign o_redo_ar_ready        = d_ar_ready[DSRC_RECOV] && grant_redo;

  // Redo reads are background
  always_comb begin
    d_ar_bg             = '0;
    d_ar_bg[DSRC_RECOV] = grant_redo;
  end

endmodule
