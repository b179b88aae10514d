// =============================================================================
// fj_icpt.sv : write interceptor between the L2 and DRAM
// =============================================================================

module fj_icpt
  import fj_cpr_pkg::*;
  import fj_icpt_pkg::*;
#(
    parameter int unsigned S_ID_W = 6
) (
    input logic i_clk,
    input logic i_rst_n,

    // L2 AXI4 slave
    input  logic              i_s_axi_awvalid,
    output logic              o_s_axi_awready,
    input  logic [S_ID_W-1:0] i_s_axi_awid,
    input  logic [      35:0] i_s_axi_awaddr,
    input  logic [       7:0] i_s_axi_awlen,
    input  logic [       2:0] i_s_axi_awsize,
    input  logic [       1:0] i_s_axi_awburst,
    input  logic              i_s_axi_wvalid,
    output logic              o_s_axi_wready,
    input  logic [     127:0] i_s_axi_wdata,
    input  logic [      15:0] i_s_axi_wstrb,
    input  logic              i_s_axi_wlast,
    output logic              o_s_axi_bvalid,
    input  logic              i_s_axi_bready,
    output logic [S_ID_W-1:0] o_s_axi_bid,
    output logic [       1:0] o_s_axi_bresp,
    input  logic              i_s_axi_arvalid,
    output logic              o_s_axi_arready,
    input  logic [S_ID_W-1:0] i_s_axi_arid,
    input  logic [      35:0] i_s_axi_araddr,
    input  logic [       7:0] i_s_axi_arlen,
    input  logic [       2:0] i_s_axi_arsize,
    input  logic [       1:0] i_s_axi_arburst,
    output logic              o_s_axi_rvalid,
    input  logic              i_s_axi_rready,
    output logic [S_ID_W-1:0] o_s_axi_rid,
    output logic [     127:0] o_s_axi_rdata,
    output logic [       1:0] o_s_axi_rresp,
    output logic              o_s_axi_rlast,

    // Ownership hint
    input  logic i_hint_valid,
    output logic o_hint_ready,
    input  pa_t  i_hint_addr,

    // Copier claims
    input  logic                      i_claim_valid,
    output logic                      o_claim_ready,
    input  logic  [  CLAIM_IDX_W-1:0] i_claim_tag,
    input  line_t                     i_claim_line,
    output logic  [CLAIM_ENTRIES-1:0] o_claim_granted,
    input  logic                      i_claim_drop_valid,
    input  logic  [  CLAIM_IDX_W-1:0] i_claim_drop_tag,

    // Control
    // Only the protected regions of the configuration are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t   i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic   i_enable,
    input logic   i_block,
    input epoch_t i_epoch,
    input logic   i_advance,

    // Decisions and releases
    output logic     o_dec_valid,
    input  logic     i_dec_ready,
    output dec_req_t o_dec,
    output logic     o_mark_pend,
    input  logic     i_rel_flt_valid,
    input  ent_t     i_rel_flt_ent,
    input  logic     i_rel_trie_valid,
    input  ent_t     i_rel_trie_ent,
    input  logic     i_rel_undo_valid,
    input  ent_t     i_rel_undo_ent,

    // Entries whose old-line read is still returning
    input logic [WR_ENTRIES+HINT_ENTRIES-1:0] i_read_open,

    // DRAM client
    output logic   o_dram_aw_valid,
    input  logic   i_dram_aw_ready,
    output mem_a_t o_dram_aw,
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

    // Status
    output logic                               o_idle,
    output logic [WR_ENTRIES+HINT_ENTRIES-1:0] o_line_free,
    output logic                               o_cnt_write,
    output logic                               o_cnt_hint,
    input  logic                               i_scrub_tick,
    output logic                               o_ecc_corr,
    output logic                               o_ecc_uncorr
);

  localparam int unsigned REL_ENTRIES = WR_ENTRIES + HINT_ENTRIES;

  typedef logic [WR_ENTRIES-1:0] wr_vec_t;
  typedef logic [HINT_ENTRIES-1:0] hint_vec_t;
  typedef logic [CLAIM_ENTRIES-1:0] claim_vec_t;
  typedef logic [RD_ENTRIES-1:0] rd_vec_t;
  typedef logic [REL_ENTRIES-1:0] rel_vec_t;

  // ---------------------------------------------------------------------------
  // Unit wiring
  // ---------------------------------------------------------------------------
  logic       wbuf_init_done;
  logic       rd_init_done;
  logic       init_done;
  logic       accept_ok;
  logic       mark_pending_r;

  wr_vec_t    cam_wr_alloc;
  hint_vec_t  cam_hint_alloc;
  claim_vec_t cam_claim_alloc;
  rd_vec_t    cam_rd_alloc;
  wr_vec_t    wr_retire;
  hint_vec_t  hint_retire;
  claim_vec_t claim_retire;
  rd_vec_t    rd_retire;
  wr_vec_t    wr_clear;
  wr_vec_t    wr_go;
  hint_vec_t  hint_clear;
  claim_vec_t claim_clear;
  rd_vec_t    rd_clear;
  line_t      wr_line         [WR_ENTRIES];
  line_t      rd_line         [RD_ENTRIES];
  line_t      rd_alloc_line;
  wr_vec_t    cam_wr_valid;
  hint_vec_t  hint_valid;
  claim_vec_t claim_valid;
  rd_vec_t    cam_rd_valid;

  assign init_done = wbuf_init_done && rd_init_done;
  assign accept_ok = init_done && !i_block && !mark_pending_r;

  // ---------------------------------------------------------------------------
  // Protected regions
  // ---------------------------------------------------------------------------
  // The end page of each region is registered, so a page is checked by two
  // compares side by side. The configuration is written only while logging
  // is disabled, at least one cycle before it is enabled.
  typedef logic [PAGE_W:0] page_end_t;
  typedef page_end_t [NUM_REGIONS-1:0] region_ends_t;

  region_ends_t region_end_r;

  for (genvar r = 0; r < NUM_REGIONS; r++) begin : g_region_end
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) region_end_r[r] <= '0;
      else region_end_r[r] <= {1'b0, i_cfg.region[r].base} + page_end_t'(i_cfg.region[r].pages);
    end
  end

  function automatic logic page_protected(page_t page, region_t [NUM_REGIONS-1:0] regions,
                                          region_ends_t ends);
    logic hit;
    hit = 1'b0;
    for (int r = 0; r < NUM_REGIONS; r++) begin
      if (page >= regions[r].base && {1'b0, page} < ends[r]) hit = 1'b1;
    end
    return hit;
  endfunction

  // ---------------------------------------------------------------------------
  // AW acceptance and decision
  // ---------------------------------------------------------------------------
  line_t                aw_line;
  logic                 aw_wrap;
  logic                 aw_legal;
  logic                 aw_decide;
  logic                 aw_fire;
  logic                 wr_free_any;
  logic  [WR_IDX_W-1:0] wr_free_idx;

  assign aw_line = pa_line(i_s_axi_awaddr);
  assign aw_wrap = (i_s_axi_awburst == AXI_WRAP);
  assign aw_legal = burst_legal(
      i_s_axi_awaddr[5:0], i_s_axi_awlen, i_s_axi_awsize, i_s_axi_awburst
  );
  assign aw_decide = i_enable && aw_legal && page_protected(
      line_page(aw_line), i_cfg.region, region_end_r
  );

  // While logging is enabled every AW waits for the decision stream, so that
  // the ready does not depend on the address through the region compare.
  assign o_s_axi_awready = accept_ok && wr_free_any && (!i_enable || i_dec_ready);
  assign aw_fire = i_s_axi_awvalid && o_s_axi_awready;

  always_comb begin
    cam_wr_alloc = '0;
    cam_wr_alloc[wr_free_idx] = aw_fire && aw_legal;
  end

  // ---------------------------------------------------------------------------
  // Hints
  // ---------------------------------------------------------------------------
  // A protected hint takes the decision stream only in a cycle with no
  // protected AW, and is otherwise taken and dropped at once.
  line_t                      hint_line;
  logic                       hint_decide;
  logic                       hint_free_any;
  logic      [HINT_IDX_W-1:0] hint_free_idx;
  logic                       hint_fire;
  logic                       hint_take;
  hint_vec_t                  hint_released_r;
  hint_vec_t                  hint_release;

  assign hint_line = pa_line(i_hint_addr);
  assign hint_decide = i_enable && page_protected(line_page(hint_line), i_cfg.region, region_end_r);

  always_comb begin
    hint_free_any = 1'b0;
    hint_free_idx = '0;
    for (int h = HINT_ENTRIES - 1; h >= 0; h--) begin
      if (!hint_valid[h]) begin
        hint_free_any = 1'b1;
        hint_free_idx = HINT_IDX_W'(h);
      end
    end
  end

  assign o_hint_ready = accept_ok &&
      (!hint_decide || (i_dec_ready && hint_free_any && !(aw_fire && aw_decide)));
  assign hint_fire = i_hint_valid && o_hint_ready;
  assign hint_take = hint_fire && hint_decide;

  always_comb begin
    cam_hint_alloc = '0;
    cam_hint_alloc[hint_free_idx] = hint_take;
  end

  // A released entry waits for its own old-line read, which the writer may
  // have issued before the trie found the line logged. Its write then never
  // meets that read at the DRAM, and the entry is never reused with the read
  // still open.
  assign wr_go = wr_clear & ~i_read_open[WR_ENTRIES-1:0];
  assign hint_retire = hint_valid & (hint_released_r | hint_release) & hint_clear &
      ~i_read_open[REL_ENTRIES-1:WR_ENTRIES];

  // An entry's old-line read may go once nothing older is left on its line
  assign o_line_free = {hint_clear, wr_clear};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hint_released_r <= '0;
    end else begin
      hint_released_r <= (hint_released_r | hint_release) & ~cam_hint_alloc & ~hint_retire;
    end
  end

  // ---------------------------------------------------------------------------
  // Claims
  // ---------------------------------------------------------------------------
  logic claim_fire;

  assign o_claim_ready   = init_done && !claim_valid[i_claim_tag];
  assign claim_fire      = i_claim_valid && o_claim_ready;
  assign o_claim_granted = claim_valid & claim_clear;

  always_comb begin
    cam_claim_alloc = '0;
    cam_claim_alloc[i_claim_tag] = claim_fire;
    claim_retire = '0;
    claim_retire[i_claim_drop_tag] = i_claim_drop_valid;
    claim_retire = claim_retire & claim_valid;
  end

  // ---------------------------------------------------------------------------
  // Decision stream
  // ---------------------------------------------------------------------------
  // The mark is presented from the cycle after the advance and holds off
  // every AW and hint until the filter takes it, so it splits the stream
  // exactly at the advance cycle.
  logic dec_fire;

  always_comb begin
    o_dec_valid = 1'b0;
    o_dec       = '0;
    o_dec.epoch = i_epoch;
    if (mark_pending_r) begin
      o_dec_valid = init_done;
      o_dec.kind  = DEC_MARK;
    end else if (aw_fire && aw_decide) begin
      o_dec_valid = 1'b1;
      o_dec.kind  = DEC_WRITE;
      o_dec.ent   = ent_t'(wr_free_idx);
      o_dec.line  = aw_line;
    end else if (hint_take) begin
      o_dec_valid = 1'b1;
      o_dec.kind  = DEC_HINT;
      o_dec.ent   = ENT_HINT0 + ent_t'(hint_free_idx);
      o_dec.line  = hint_line;
    end
  end

  assign dec_fire    = o_dec_valid && i_dec_ready;
  assign o_mark_pend = mark_pending_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mark_pending_r <= 1'b0;
    end else if (!i_enable) begin
      mark_pending_r <= 1'b0;
    end else if (i_advance) begin
      mark_pending_r <= 1'b1;
    end else if (dec_fire && mark_pending_r) begin
      mark_pending_r <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Releases
  // ---------------------------------------------------------------------------
  // The three ports are registered as they arrive, because the filter drives
  // its port late in the cycle from its tag compare.
  logic     rel_flt_valid_r;
  logic     rel_trie_valid_r;
  logic     rel_undo_valid_r;
  ent_t     rel_flt_ent_r;
  ent_t     rel_trie_ent_r;
  ent_t     rel_undo_ent_r;
  rel_vec_t release_vec;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rel_flt_valid_r  <= 1'b0;
      rel_trie_valid_r <= 1'b0;
      rel_undo_valid_r <= 1'b0;
      rel_flt_ent_r    <= '0;
      rel_trie_ent_r   <= '0;
      rel_undo_ent_r   <= '0;
    end else begin
      rel_flt_valid_r  <= i_rel_flt_valid;
      rel_trie_valid_r <= i_rel_trie_valid;
      rel_undo_valid_r <= i_rel_undo_valid;
      rel_flt_ent_r    <= i_rel_flt_ent;
      rel_trie_ent_r   <= i_rel_trie_ent;
      rel_undo_ent_r   <= i_rel_undo_ent;
    end
  end

  always_comb begin
    release_vec = '0;
    for (int e = 0; e < REL_ENTRIES; e++) begin
      release_vec[e] = (rel_flt_valid_r && rel_flt_ent_r == ent_t'(e)) ||
          (rel_trie_valid_r && rel_trie_ent_r == ent_t'(e)) ||
          (rel_undo_valid_r && rel_undo_ent_r == ent_t'(e));
    end
  end

  assign hint_release = release_vec[REL_ENTRIES-1:WR_ENTRIES];

  // ---------------------------------------------------------------------------
  // Hazard CAM
  // ---------------------------------------------------------------------------
  fj_icpt_cam u_cam (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_wr_alloc    (cam_wr_alloc),
      .i_wr_line     (aw_line),
      .i_hint_alloc  (cam_hint_alloc),
      .i_hint_line   (hint_line),
      .i_claim_alloc (cam_claim_alloc),
      .i_claim_line  (i_claim_line),
      .i_rd_alloc    (cam_rd_alloc),
      .i_rd_line     (rd_alloc_line),
      .i_wr_retire   (wr_retire),
      .i_hint_retire (hint_retire),
      .i_claim_retire(claim_retire),
      .i_rd_retire   (rd_retire),
      .o_wr_clear    (wr_clear),
      .o_hint_clear  (hint_clear),
      .o_claim_clear (claim_clear),
      .o_rd_clear    (rd_clear),
      .o_wr_line     (wr_line),
      .o_rd_line     (rd_line),
      .o_wr_valid    (cam_wr_valid),
      .o_hint_valid  (hint_valid),
      .o_claim_valid (claim_valid),
      .o_rd_valid    (cam_rd_valid)
  );

  // ---------------------------------------------------------------------------
  // Write table and data buffer
  // ---------------------------------------------------------------------------
  wr_vec_t                wr_full;
  wr_vec_t                wr_held;
  logic                   drain_valid;
  logic    [WR_IDX_W-1:0] drain_idx;
  logic                   uncorr_valid;
  logic    [WR_IDX_W-1:0] uncorr_idx;
  logic                   pick_valid;
  logic    [WR_IDX_W-1:0] pick_idx;
  logic                   wbuf_corr;
  logic                   wbuf_uncorr;

  fj_icpt_wr #(
      .S_ID_W(S_ID_W)
  ) u_wr (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .o_free_any     (wr_free_any),
      .o_free_idx     (wr_free_idx),
      .i_aw_fire      (aw_fire),
      .i_aw_id        (i_s_axi_awid),
      .i_aw_start     (i_s_axi_awaddr[5:4]),
      .i_aw_len       (i_s_axi_awlen[BEAT_W-1:0]),
      .i_aw_wrap      (aw_wrap),
      .i_aw_legal     (aw_legal),
      .i_aw_released  (!aw_decide),
      .i_release      (release_vec[WR_ENTRIES-1:0]),
      .i_clear        (wr_go),
      .i_line         (wr_line),
      .i_full         (wr_full),
      .i_drain_valid  (drain_valid),
      .i_drain_idx    (drain_idx),
      .i_uncorr_valid (uncorr_valid),
      .i_uncorr_idx   (uncorr_idx),
      .o_retire       (wr_retire),
      .o_held         (wr_held),
      .o_dram_aw_valid(o_dram_aw_valid),
      .i_dram_aw_ready(i_dram_aw_ready),
      .o_dram_aw      (o_dram_aw),
      .o_pick_valid   (pick_valid),
      .o_pick_idx     (pick_idx),
      .i_dram_b_valid (i_dram_b_valid),
      .i_dram_b       (i_dram_b),
      .o_bvalid       (o_s_axi_bvalid),
      .i_bready       (i_s_axi_bready),
      .o_bid          (o_s_axi_bid),
      .o_bresp        (o_s_axi_bresp)
  );

  fj_icpt_wbuf u_wbuf (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_aw_fire     (aw_fire),
      .i_aw_idx      (wr_free_idx),
      .i_aw_start    (i_s_axi_awaddr[5:4]),
      .i_aw_len      (i_s_axi_awlen),
      .i_aw_wrap     (aw_wrap),
      .i_aw_legal    (aw_legal),
      .i_wvalid      (i_s_axi_wvalid),
      .o_wready      (o_s_axi_wready),
      .i_wdata       (i_s_axi_wdata),
      .i_wstrb       (i_s_axi_wstrb),
      .i_wlast       (i_s_axi_wlast),
      .o_full        (wr_full),
      .o_drain_valid (drain_valid),
      .o_drain_idx   (drain_idx),
      .i_pick_valid  (pick_valid),
      .i_pick_idx    (pick_idx),
      .o_dram_w_valid(o_dram_w_valid),
      .i_dram_w_ready(i_dram_w_ready),
      .o_dram_w      (o_dram_w),
      .o_uncorr_valid(uncorr_valid),
      .o_uncorr_idx  (uncorr_idx),
      .o_init_done   (wbuf_init_done),
      .i_scrub_tick  (i_scrub_tick),
      .o_ecc_corr    (wbuf_corr),
      .o_ecc_uncorr  (wbuf_uncorr)
  );

  // ---------------------------------------------------------------------------
  // Read table and slots
  // ---------------------------------------------------------------------------
  logic rd_corr;
  logic rd_uncorr;

  fj_icpt_rd #(
      .S_ID_W(S_ID_W)
  ) u_rd (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_accept       (accept_ok),
      .i_arvalid      (i_s_axi_arvalid),
      .o_arready      (o_s_axi_arready),
      .i_arid         (i_s_axi_arid),
      .i_araddr       (i_s_axi_araddr),
      .i_arlen        (i_s_axi_arlen),
      .i_arsize       (i_s_axi_arsize),
      .i_arburst      (i_s_axi_arburst),
      .o_rvalid       (o_s_axi_rvalid),
      .i_rready       (i_s_axi_rready),
      .o_rid          (o_s_axi_rid),
      .o_rdata        (o_s_axi_rdata),
      .o_rresp        (o_s_axi_rresp),
      .o_rlast        (o_s_axi_rlast),
      .o_alloc        (cam_rd_alloc),
      .o_line         (rd_alloc_line),
      .i_clear        (rd_clear),
      .i_line         (rd_line),
      .o_retire       (rd_retire),
      .o_dram_ar_valid(o_dram_ar_valid),
      .i_dram_ar_ready(i_dram_ar_ready),
      .o_dram_ar      (o_dram_ar),
      .i_dram_r_valid (i_dram_r_valid),
      .i_dram_r       (i_dram_r),
      .o_init_done    (rd_init_done),
      .i_scrub_tick   (i_scrub_tick),
      .o_ecc_corr     (rd_corr),
      .o_ecc_uncorr   (rd_uncorr)
  );

  // ---------------------------------------------------------------------------
  // Status and counters
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_idle       <= 1'b0;
      o_cnt_write  <= 1'b0;
      o_cnt_hint   <= 1'b0;
      o_ecc_corr   <= 1'b0;
      o_ecc_uncorr <= 1'b0;
    end else begin
      o_idle       <= (wr_held == '0) && (hint_valid == '0) && (claim_valid == '0) && !aw_fire &&
          !hint_take && !claim_fire;
      o_cnt_write <= aw_fire && aw_decide;
      o_cnt_hint <= hint_take;
      o_ecc_corr <= wbuf_corr || rd_corr;
      o_ecc_uncorr <= wbuf_uncorr || rd_uncorr;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FJ_ASSERT
  logic      dec_stall_r;
  dec_req_t  dec_prev_r;
  hint_vec_t rel_port;
  hint_vec_t hint_waiting;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_stall_r <= 1'b0;
      dec_prev_r  <= '0;
    end else begin
      dec_stall_r <= o_dec_valid && !i_dec_ready;
      dec_prev_r  <= o_dec;
    end
  end

  // A decision can only stall while it is a mark, and a stalled mark holds
  a_dec_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !dec_stall_r || !i_enable || (o_dec_valid && o_dec.kind == DEC_MARK && o_dec == dec_prev_r))
  else $error("fj_icpt: decision changed while stalled");

  a_one_mark :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_advance && i_enable && mark_pending_r))
  else $error("fj_icpt: advance while the previous mark is pending");

  a_dec_only_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_dec_valid || i_dec_ready || o_dec.kind == DEC_MARK)
  else $error("fj_icpt: write or hint decision without ready");

  // Each hint release names a hint that was decided and is not yet released
  assign hint_waiting = hint_valid & ~hint_released_r & ~hint_release;

  always_comb begin
    for (int h = 0; h < HINT_ENTRIES; h++) begin
      rel_port[h] = (i_rel_flt_valid && i_rel_flt_ent == ENT_HINT0 + ent_t'(h)) ||
          (i_rel_trie_valid && i_rel_trie_ent == ENT_HINT0 + ent_t'(h)) ||
          (i_rel_undo_valid && i_rel_undo_ent == ENT_HINT0 + ent_t'(h));
    end
  end

  a_release_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (rel_port & ~hint_waiting) == '0)
  else $error("fj_icpt: release for an entry that is not waiting for one");

  a_release_ent_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!i_rel_flt_valid || i_rel_flt_ent < ent_t'(REL_ENTRIES)) &&
      (!i_rel_trie_valid || i_rel_trie_ent < ent_t'(REL_ENTRIES)) &&
      (!i_rel_undo_valid || i_rel_undo_ent < ent_t'(REL_ENTRIES)))
  else $error("fj_icpt: release names no table entry");

  a_no_ready_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      init_done || !(o_s_axi_awready || o_s_axi_wready || o_s_axi_arready || o_hint_ready ||
      o_claim_ready || o_dec_valid || o_dram_aw_valid || o_dram_w_valid || o_dram_ar_valid ||
      o_s_axi_bvalid || o_s_axi_rvalid))
  else $error("fj_icpt: handshake before RAM init");

  a_table_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((cam_wr_valid & ~wr_held) == '0) && ($countones(
      cam_rd_valid
  ) <= RD_ENTRIES) && ($countones(
      wr_held
  ) <= WR_ENTRIES) && ($countones(
      hint_valid
  ) <= HINT_ENTRIES))
  else $error("fj_icpt: table count out of bounds");
`endif

  // CAM valid bits are only read by the checks above
  logic unused_cam_valid;
  assign unused_cam_valid = ^{cam_wr_valid, cam_rd_valid};

endmodule
