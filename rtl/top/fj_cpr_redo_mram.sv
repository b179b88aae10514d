// =============================================================================
// fj_cpr_redo_mram.sv : restore engine and MRAM master of the redo cluster
// =============================================================================

module fj_cpr_redo_mram
  import fj_cpr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Control
    input  cfg_t i_cfg,
    input  logic i_stop,
    output logic o_idle,

    // Restore engine
    input  logic                       i_rs_start,
    input  logic       [          3:0] i_rs_position,
    input  logic                       i_rs_abandon,
    output logic                       o_rs_busy,
    output logic                       o_rs_done,
    output rs_result_t                 o_rs_result,
    output gen_t                       o_rs_gen,
    output sb_t                        o_rs_new_sb,
    output logic                       o_rs_new_slot,
    output mptr_t      [RING_PTRS-1:0] o_rs_tail_words,
    output logic                       o_rs_aw_valid,
    input  logic                       i_rs_aw_ready,
    output mem_a_t                     o_rs_aw,
    output logic                       o_rs_w_valid,
    input  logic                       i_rs_w_ready,
    output mem_w_t                     o_rs_w,
    input  logic                       i_rs_b_valid,
    input  mem_b_t                     i_rs_b,
    output logic                       o_rs_ev_valid,
    output log_ent_t                   o_rs_ev,

    // Forwards of the undo-log writer
    input  logic   i_fwd_aw_valid,
    output logic   o_fwd_aw_ready,
    input  mem_a_t i_fwd_aw,
    input  logic   i_fwd_w_valid,
    output logic   o_fwd_w_ready,
    input  mem_w_t i_fwd_w,
    output logic   o_fwd_b_valid,
    input  logic   i_fwd_ar_valid,
    output logic   o_fwd_ar_ready,
    input  mem_a_t i_fwd_ar,
    output logic   o_fwd_r_valid,

    // Redo copier
    input  logic   i_copy_aw_valid,
    output logic   o_copy_aw_ready,
    input  mem_a_t i_copy_aw,
    input  logic   i_copy_w_valid,
    output logic   o_copy_w_ready,
    input  mem_w_t i_copy_w,
    output logic   o_copy_b_valid,
    input  logic   i_copy_ar_valid,
    output logic   o_copy_ar_ready,
    input  mem_a_t i_copy_ar,
    output logic   o_copy_r_valid,

    // Committer
    input  logic   i_commit_aw_valid,
    output logic   o_commit_aw_ready,
    input  mem_a_t i_commit_aw,
    input  logic   i_commit_w_valid,
    output logic   o_commit_w_ready,
    input  mem_w_t i_commit_w,
    output logic   o_commit_b_valid,
    input  logic   i_commit_ar_valid,
    output logic   o_commit_ar_ready,
    input  mem_a_t i_commit_ar,
    output logic   o_commit_r_valid,

    // Base apply engine
    input  logic   i_base_aw_valid,
    output logic   o_base_aw_ready,
    input  mem_a_t i_base_aw,
    input  logic   i_base_w_valid,
    output logic   o_base_w_ready,
    input  mem_w_t i_base_w,
    output logic   o_base_b_valid,
    input  logic   i_base_ar_valid,
    output logic   o_base_ar_ready,
    input  mem_a_t i_base_ar,
    output logic   o_base_r_valid,

    // Responses of every client
    output mem_b_t o_mram_b,
    output mem_r_t o_mram_r,

    // Guard
    output logic             o_guard_hit,
    output logic [SRC_W-1:0] o_guard_client,
    output pa_t              o_guard_addr,

    // MRAM master
    output logic              o_m_mram_axi_awvalid,
    input  logic              i_m_mram_axi_awready,
    output logic [M_ID_W-1:0] o_m_mram_axi_awid,
    output logic [  MA_W-1:0] o_m_mram_axi_awaddr,
    output logic [       7:0] o_m_mram_axi_awlen,
    output logic [       2:0] o_m_mram_axi_awsize,
    output logic [       1:0] o_m_mram_axi_awburst,
    output logic              o_m_mram_axi_wvalid,
    input  logic              i_m_mram_axi_wready,
    output logic [DATA_W-1:0] o_m_mram_axi_wdata,
    output logic [STRB_W-1:0] o_m_mram_axi_wstrb,
    output logic              o_m_mram_axi_wlast,
    input  logic              i_m_mram_axi_bvalid,
    output logic              o_m_mram_axi_bready,
    input  logic [M_ID_W-1:0] i_m_mram_axi_bid,
    input  logic [       1:0] i_m_mram_axi_bresp,
    output logic              o_m_mram_axi_arvalid,
    input  logic              i_m_mram_axi_arready,
    output logic [M_ID_W-1:0] o_m_mram_axi_arid,
    output logic [  MA_W-1:0] o_m_mram_axi_araddr,
    output logic [       7:0] o_m_mram_axi_arlen,
    output logic [       2:0] o_m_mram_axi_arsize,
    output logic [       1:0] o_m_mram_axi_arburst,
    input  logic              i_m_mram_axi_rvalid,
    output logic              o_m_mram_axi_rready,
    input  logic [M_ID_W-1:0] i_m_mram_axi_rid,
    input  logic [DATA_W-1:0] i_m_mram_axi_rdata,
    input  logic [       1:0] i_m_mram_axi_rresp,
    input  logic              i_m_mram_axi_rlast
);

  localparam int unsigned N_MCLI = 4;
  localparam int unsigned OPEN_W = 8;

  // ===========================================================================
  // Declarations
  // ===========================================================================
  // MRAM clients before and after the stop gate
  logic [N_MCLI-1:0] c_aw_valid;
  mem_a_t [N_MCLI-1:0] c_aw;
  logic [N_MCLI-1:0] c_ar_valid;
  mem_a_t [N_MCLI-1:0] c_ar;
  logic [N_MCLI-1:0] m_aw_valid;
  logic [N_MCLI-1:0] m_aw_ready;
  logic [N_MCLI-1:0] m_aw_sel;
  logic [N_MCLI-1:0] m_w_valid;
  logic [N_MCLI-1:0] m_w_ready;
  mem_w_t [N_MCLI-1:0] m_w;
  logic [N_MCLI-1:0] m_b_valid;
  mem_b_t m_b;
  logic [N_MCLI-1:0] m_ar_valid;
  logic [N_MCLI-1:0] m_ar_ready;
  logic [N_MCLI-1:0] m_r_valid;
  mem_r_t m_r;

  // Committer and restore engine on client 2
  logic rs_own;
  logic rs_m_aw_valid;
  mem_a_t rs_m_aw;
  logic rs_m_w_valid;
  mem_w_t rs_m_w;
  logic rs_m_ar_valid;
  mem_a_t rs_m_ar;

  // ===========================================================================
  // Restore engine
  // ===========================================================================
  // Line and cycle counts are read by the unit testbench only
  /* verilator lint_off PINCONNECTEMPTY */
  fj_restore u_restore (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (i_cfg),
      .i_start         (i_rs_start),
      .i_position      (i_rs_position),
      .i_abandon       (i_rs_abandon),
      .o_busy          (o_rs_busy),
      .o_done          (o_rs_done),
      .o_result        (o_rs_result),
      .o_new_sb        (o_rs_new_sb),
      .o_new_slot      (o_rs_new_slot),
      .o_point_gen     (o_rs_gen),
      .o_tail_words    (o_rs_tail_words),
      .o_lines_restored(),
      .o_apply_cycles  (),
      .o_ev_valid      (o_rs_ev_valid),
      .i_ev_ready      (1'b1),
      .o_ev            (o_rs_ev),
      .o_mram_ar_valid (rs_m_ar_valid),
      .i_mram_ar_ready (m_ar_ready[MSRC_COMMIT] && rs_own),
      .o_mram_ar       (rs_m_ar),
      .i_mram_r_valid  (m_r_valid[MSRC_COMMIT] && rs_own),
      .i_mram_r        (m_r),
      .o_mram_aw_valid (rs_m_aw_valid),
      .i_mram_aw_ready (m_aw_ready[MSRC_COMMIT] && rs_own),
      .o_mram_aw       (rs_m_aw),
      .o_mram_w_valid  (rs_m_w_valid),
      .i_mram_w_ready  (m_w_ready[MSRC_COMMIT] && rs_own),
      .o_mram_w        (rs_m_w),
      .i_mram_b_valid  (m_b_valid[MSRC_COMMIT] && rs_own),
      .i_mram_b        (m_b),
      .o_dram_aw_valid (o_rs_aw_valid),
      .i_dram_aw_ready (i_rs_aw_ready),
      .o_dram_aw       (o_rs_aw),
      .o_dram_w_valid  (o_rs_w_valid),
      .i_dram_w_ready  (i_rs_w_ready),
      .o_dram_w        (o_rs_w),
      .i_dram_b_valid  (i_rs_b_valid),
      .i_dram_b        (i_rs_b)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ===========================================================================
  // MRAM clients
  // ===========================================================================
  // Client 0 carries the forwards of the undo-log writer
  assign c_aw_valid[MSRC_FWD]  = i_fwd_aw_valid;
  assign c_aw[MSRC_FWD]        = i_fwd_aw;
  assign m_w_valid[MSRC_FWD]   = i_fwd_w_valid;
  assign m_w[MSRC_FWD]         = i_fwd_w;
  assign c_ar_valid[MSRC_FWD]  = i_fwd_ar_valid;
  assign c_ar[MSRC_FWD]        = i_fwd_ar;
  assign o_fwd_aw_ready        = m_aw_ready[MSRC_FWD];
  assign o_fwd_w_ready         = m_w_ready[MSRC_FWD];
  assign o_fwd_b_valid         = m_b_valid[MSRC_FWD];
  assign o_fwd_ar_ready        = m_ar_ready[MSRC_FWD];
  assign o_fwd_r_valid         = m_r_valid[MSRC_FWD];

  // Redo copier
  assign c_aw_valid[MSRC_COPY] = i_copy_aw_valid;
  assign c_aw[MSRC_COPY]       = i_copy_aw;
  assign m_w_valid[MSRC_COPY]  = i_copy_w_valid;
  assign m_w[MSRC_COPY]        = i_copy_w;
  assign c_ar_valid[MSRC_COPY] = i_copy_ar_valid;
  assign c_ar[MSRC_COPY]       = i_copy_ar;
  assign o_copy_aw_ready       = m_aw_ready[MSRC_COPY];
  assign o_copy_w_ready        = m_w_ready[MSRC_COPY];
  assign o_copy_b_valid        = m_b_valid[MSRC_COPY];
  assign o_copy_ar_ready       = m_ar_ready[MSRC_COPY];
  assign o_copy_r_valid        = m_r_valid[MSRC_COPY];

  // Base apply engine
  assign c_aw_valid[MSRC_BASE] = i_base_aw_valid;
  assign c_aw[MSRC_BASE]       = i_base_aw;
  assign m_w_valid[MSRC_BASE]  = i_base_w_valid;
  assign m_w[MSRC_BASE]        = i_base_w;
  assign c_ar_valid[MSRC_BASE] = i_base_ar_valid;
  assign c_ar[MSRC_BASE]       = i_base_ar;
  assign o_base_aw_ready       = m_aw_ready[MSRC_BASE];
  assign o_base_w_ready        = m_w_ready[MSRC_BASE];
  assign o_base_b_valid        = m_b_valid[MSRC_BASE];
  assign o_base_ar_ready       = m_ar_ready[MSRC_BASE];
  assign o_base_r_valid        = m_r_valid[MSRC_BASE];

  // The restore engine uses the committer's client, whose guard windows
  // hold the superblock slots. It starts only once the cluster is cleared and
  // every MRAM burst is back, so the client changes hands while idle.
  assign rs_own                = o_rs_busy || i_rs_start;

  always_comb begin
    c_aw_valid[MSRC_COMMIT] = rs_own ? rs_m_aw_valid : i_commit_aw_valid;
    c_aw[MSRC_COMMIT]       = rs_own ? rs_m_aw : i_commit_aw;
    m_w_valid[MSRC_COMMIT]  = rs_own ? rs_m_w_valid : i_commit_w_valid;
    m_w[MSRC_COMMIT]        = rs_own ? rs_m_w : i_commit_w;
    c_ar_valid[MSRC_COMMIT] = rs_own ? rs_m_ar_valid : i_commit_ar_valid;
    c_ar[MSRC_COMMIT]       = rs_own ? rs_m_ar : i_commit_ar;
  end

  assign o_commit_aw_ready = m_aw_ready[MSRC_COMMIT] && !rs_own;
  assign o_commit_w_ready = m_w_ready[MSRC_COMMIT] && !rs_own;
  assign o_commit_b_valid = m_b_valid[MSRC_COMMIT] && !rs_own;
  assign o_commit_ar_ready = m_ar_ready[MSRC_COMMIT] && !rs_own;
  assign o_commit_r_valid = m_r_valid[MSRC_COMMIT] && !rs_own;

  assign o_mram_b = m_b;
  assign o_mram_r = m_r;

  // ===========================================================================
  // Stop gate and open bursts
  // ===========================================================================
  // A request that the port has already seen must be held until it is
  // taken, so only those go on after the stop.
  logic [N_MCLI-1:0] aw_pass_r;
  logic [N_MCLI-1:0] ar_pass_r;
  logic [OPEN_W-1:0] mram_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_pass_r <= '0;
      ar_pass_r <= '0;
    end else begin
      aw_pass_r <= m_aw_valid & ~m_aw_ready;
      ar_pass_r <= m_ar_valid & ~m_ar_ready;
    end
  end

  // Stop gate of the cluster's own clients
  always_comb begin
    m_aw_valid = c_aw_valid;
    m_ar_valid = c_ar_valid;
    for (int c = 1; c < N_MCLI; c++) begin
      if (i_stop && !aw_pass_r[c]) m_aw_valid[c] = 1'b0;
      if (i_stop && !ar_pass_r[c]) m_ar_valid[c] = 1'b0;
    end
  end

  logic mram_issue;
  logic mram_end;

  assign mram_issue = |(m_aw_valid & m_aw_ready) || |(m_ar_valid & m_ar_ready);
  assign mram_end   = |m_b_valid || (|m_r_valid && m_r.last);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mram_open_r <= '0;
    end else begin
      mram_open_r <= mram_open_r + OPEN_W'(|(m_aw_valid & m_aw_ready)) +
          OPEN_W'(|(m_ar_valid & m_ar_ready)) - OPEN_W'(|m_b_valid) -
          OPEN_W'(|m_r_valid && m_r.last);
    end
  end

  assign o_idle = (mram_open_r == '0);

  // ===========================================================================
  // MRAM master
  // ===========================================================================
  // Guard windows: pool and tags for forwards and copies, superblocks,
  // arenas and the ring for the committer, base images and tags for the
  // base apply.
  region_t [N_MCLI-1:0][NUM_REGIONS-1:0] guard_win;
  logic    [      23:0]                  prot_pages_r;
  ma_t                                   base_tag_addr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prot_pages_r <= '0;
    end else begin
      prot_pages_r <= i_cfg.region[0].pages + i_cfg.region[1].pages + i_cfg.region[2].pages +
          i_cfg.region[3].pages;
    end
  end

  // Base-image tags follow the pool tags: 2P tags of 16 bytes, that is half
  // a page per protected page, plus a page for the unaligned start
  assign base_tag_addr = i_cfg.mram_tag_base + MA_W'({i_cfg.mram_pool_lines, 4'd0});

  always_comb begin
    guard_win                       = '0;
    guard_win[MSRC_FWD][0].base     = page_t'(i_cfg.mram_pool_base[MA_W-1:12]);
    guard_win[MSRC_FWD][0].pages    = (i_cfg.mram_pool_lines + 24'd63) >> 6;
    guard_win[MSRC_FWD][1].base     = page_t'(i_cfg.mram_tag_base[MA_W-1:12]);
    guard_win[MSRC_FWD][1].pages    = (i_cfg.mram_pool_lines + 24'd255) >> 8;
    guard_win[MSRC_COPY]            = guard_win[MSRC_FWD];
    guard_win[MSRC_COMMIT][0].base  = '0;
    guard_win[MSRC_COMMIT][0].pages = 24'(SB_AREA_END >> 12);
    guard_win[MSRC_COMMIT][1].base  = page_t'(i_cfg.mram_arena_base[MA_W-1:12]);
    guard_win[MSRC_COMMIT][1].pages = 24'(i_cfg.mram_arena_pages) << 3;
    guard_win[MSRC_COMMIT][2].base  = page_t'(i_cfg.mram_ring_base[MA_W-1:12]);
    guard_win[MSRC_COMMIT][2].pages = 24'(i_cfg.mram_ring_pages);
    guard_win[MSRC_BASE][0].base    = page_t'(i_cfg.mram_base_image[MA_W-1:12]);
    guard_win[MSRC_BASE][0].pages   = prot_pages_r << 1;
    guard_win[MSRC_BASE][1].base    = page_t'(base_tag_addr[MA_W-1:12]);
    guard_win[MSRC_BASE][1].pages   = (prot_pages_r >> 1) + 24'd2;
  end

  fj_mem_port #(
      .N_CLIENTS(N_MCLI),
      .ADDR_W   (MA_W)
  ) u_mram_port (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_c_aw_valid  (m_aw_valid),
      .o_c_aw_ready  (m_aw_ready),
      .i_c_aw        (c_aw),
      .i_c_aw_bg     ('0),
      .o_c_aw_sel    (m_aw_sel),
      .i_c_w_valid   (m_w_valid),
      .o_c_w_ready   (m_w_ready),
      .i_c_w         (m_w),
      .o_c_b_valid   (m_b_valid),
      .o_c_b         (m_b),
      .i_c_ar_valid  (m_ar_valid),
      .o_c_ar_ready  (m_ar_ready),
      .i_c_ar        (c_ar),
      .i_c_ar_bg     ('0),
      .o_c_r_valid   (m_r_valid),
      .o_c_r         (m_r),
      .i_bg_aw_hold  (1'b0),
      .o_m_awvalid   (o_m_mram_axi_awvalid),
      .i_m_awready   (i_m_mram_axi_awready),
      .o_m_awid      (o_m_mram_axi_awid),
      .o_m_awaddr    (o_m_mram_axi_awaddr),
      .o_m_awlen     (o_m_mram_axi_awlen),
      .o_m_awsize    (o_m_mram_axi_awsize),
      .o_m_awburst   (o_m_mram_axi_awburst),
      .o_m_wvalid    (o_m_mram_axi_wvalid),
      .i_m_wready    (i_m_mram_axi_wready),
      .o_m_wdata     (o_m_mram_axi_wdata),
      .o_m_wstrb     (o_m_mram_axi_wstrb),
      .o_m_wlast     (o_m_mram_axi_wlast),
      .i_m_bvalid    (i_m_mram_axi_bvalid),
      .o_m_bready    (o_m_mram_axi_bready),
      .i_m_bid       (i_m_mram_axi_bid),
      .i_m_bresp     (i_m_mram_axi_bresp),
      .o_m_arvalid   (o_m_mram_axi_arvalid),
      .i_m_arready   (i_m_mram_axi_arready),
      .o_m_arid      (o_m_mram_axi_arid),
      .o_m_araddr    (o_m_mram_axi_araddr),
      .o_m_arlen     (o_m_mram_axi_arlen),
      .o_m_arsize    (o_m_mram_axi_arsize),
      .o_m_arburst   (o_m_mram_axi_arburst),
      .i_m_rvalid    (i_m_mram_axi_rvalid),
      .o_m_rready    (o_m_mram_axi_rready),
      .i_m_rid       (i_m_mram_axi_rid),
      .i_m_rdata     (i_m_mram_axi_rdata),
      .i_m_rresp     (i_m_mram_axi_rresp),
      .i_m_rlast     (i_m_mram_axi_rlast),
      .i_guard_en    ('1),
      .i_guard_win   (guard_win),
      .o_guard_hit   (o_guard_hit),
      .o_guard_client(o_guard_client),
      .o_guard_addr  (o_guard_addr)
  );

  // Status that only the assertions use
  logic unused;
  assign unused = ^{base_tag_addr[11:0], mram_issue, mram_end, m_aw_sel};

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifdef FJ_ASSERT
  a_open_bounds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(mram_end && (mram_open_r == '0) && !mram_issue))
  else $error("fj_cpr_redo_mram: MRAM response with no open burst");
`endif

endmodule
