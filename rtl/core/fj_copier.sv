// =============================================================================
// fj_copier.sv : redo copier of the previous trie
// =============================================================================

module fj_copier
  import fj_cpr_pkg::*;
  import fj_copier_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,

    // Job from the commit controller
    input  logic       i_job_valid,
    output logic       o_job_ready,
    input  copy_job_t  i_job,
    output logic       o_job_done,
    output copy_stat_e o_job_status,
    input  logic       i_abort,
    input  logic       i_halt,

    // Interceptor claims
    output logic                           o_claim_valid,
    input  logic                           i_claim_ready,
    output claim_tag_t                     o_claim_tag,
    output line_t                          o_claim_line,
    input  logic       [CLAIM_ENTRIES-1:0] i_claim_granted,
    output logic                           o_claim_drop_valid,
    output claim_tag_t                     o_claim_drop_tag,

    // Walker previous-trie claims
    output logic       o_pclaim_valid,
    input  logic       i_pclaim_ready,
    output line_t      o_pclaim_line,
    output claim_tag_t o_pclaim_tag,
    input  logic       i_pclaim_rsp_valid,
    input  claim_rsp_t i_pclaim_rsp,

    // Walker leaf scans, answered on the claim answer port
    output logic      o_scan_valid,
    input  logic      i_scan_ready,
    output scan_req_t o_scan,

    // Folds into the current trie
    output logic      o_fold_valid,
    input  logic      i_fold_ready,
    output fold_req_t o_fold,

    // Pointer returns
    output logic  o_ret_valid,
    input  logic  i_ret_ready,
    output mptr_t o_ret_ptr,

    // DRAM read client
    output logic   o_dram_ar_valid,
    input  logic   i_dram_ar_ready,
    output mem_a_t o_dram_ar,
    input  logic   i_dram_r_valid,
    input  mem_r_t i_dram_r,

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

    // Status
    output logic o_idle,
    output logic o_cnt_copied
);

  typedef enum logic [2:0] {
    ST_IDLE    = 3'd0,
    ST_BASE    = 3'd1,
    ST_START   = 3'd2,
    ST_WALK    = 3'd3,
    ST_CAPTURE = 3'd4,
    ST_FINISH  = 3'd5
  } state_e;

  // ---------------------------------------------------------------------------
  // Unit wiring
  // ---------------------------------------------------------------------------
  state_e                      state_r;
  copy_mode_e                  mode_r;
  node_t                       int_count_r;
  node_t                       leaf_count_r;
  page_t                       slot_page_r;
  pa_t                         leaf_base_r;
  logic                        stop_r;
  logic                        abort_seen_r;
  logic                        fail_seen_r;
  logic                        bad_seen_r;
  logic                        mram_err_seen_r;

  logic                        walk_start;
  logic                        walk_bad;
  logic                        walk_idle;
  logic                        walk_ar_valid;
  logic                        walk_ar_take;
  mem_a_t                      walk_ar;
  logic                        leaf_valid;
  logic                        leaf_ready;
  leaf_item_t                  leaf;
  logic                        walk_scan_valid;
  logic                        walk_scan_take;
  page_t                       walk_scan_page;

  logic                        cand_valid;
  logic                        cand_ready;
  line_t                       cand_line;
  logic                        line_ar_valid;
  logic                        line_ar_take;
  mem_a_t                      line_ar;
  logic                        claim_fail;
  logic                        scan_fail;
  logic                        line_fail;
  logic                        line_rd_err;
  logic                        line_init_done;
  logic                        line_idle;

  logic                        done_valid;
  logic                        done_ready;
  line_done_t                  done;
  logic                        buf_rd_en;
  logic       [BUF_SLOT_W+1:0] buf_rd_addr;
  beat_t                       buf_rdata;
  logic                        slot_free;
  buf_slot_t                   slot_free_idx;
  logic                        mwr_err;
  logic                        mwr_idle;

  logic                        job_take;
  logic                        copying;
  logic                        node_bad;

  assign o_job_ready = (state_r == ST_IDLE) && line_init_done && !i_halt;
  assign job_take    = i_job_valid && o_job_ready;
  assign copying     = (mode_r == JOB_COPY);
  assign walk_start  = (state_r == ST_START) && (mode_r != JOB_CAPTURE);

  // The walk keeps its bad flag until its next start
  assign node_bad    = ((state_r == ST_WALK) && walk_bad) || line_rd_err;

  // ---------------------------------------------------------------------------
  // Trie walk
  // ---------------------------------------------------------------------------
  fj_copier_walk u_walk (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (walk_start),
      .i_int_base  ({slot_page_r, 12'h000}),
      .i_leaf_base (leaf_base_r),
      .i_int_count (int_count_r),
      .i_leaf_count(leaf_count_r),
      .i_scan_mode (copying),
      .i_stop      (stop_r),
      .o_bad       (walk_bad),
      .o_idle      (walk_idle),
      .o_ar_valid  (walk_ar_valid),
      .i_ar_take   (walk_ar_take),
      .o_ar        (walk_ar),
      .i_r_valid   (i_dram_r_valid && !i_dram_r.id[3]),
      .i_r         (i_dram_r),
      .o_leaf_valid(leaf_valid),
      .i_leaf_ready(leaf_ready),
      .o_leaf      (leaf),
      .o_scan_valid(walk_scan_valid),
      .i_scan_take (walk_scan_take),
      .o_scan_page (walk_scan_page)
  );

  // ---------------------------------------------------------------------------
  // Leaf scans
  // ---------------------------------------------------------------------------
  // A copy takes its lines from the walker, which scans each leaf in its own
  // cache and answers every sector that holds a valid line with pointer 0.
  // Each scan has a buffer with a mask of the leaf's lines, and the buffers
  // are used in walk order, so the lines leave in address order. Answers of
  // one scan come in sector order, so a line can be claimed before its scan
  // has ended.
  localparam int unsigned SCAN_W = $clog2(SCAN_ENTRIES);

  logic      [  SCAN_ENTRIES-1:0] sb_busy_r;
  logic      [  SCAN_ENTRIES-1:0] sb_done_r;
  page_t                          sb_page_r     [SCAN_ENTRIES];
  logic      [  LEAF_ENTRIES-1:0] sb_mask_r     [SCAN_ENTRIES];
  logic      [        SCAN_W-1:0] sb_wr_r;
  logic      [        SCAN_W-1:0] sb_rd_r;
  logic      [  LEAF_ENTRIES-1:0] sb_head;
  logic      [               5:0] sb_pick;
  logic                           sb_free;
  logic                           scan_valid_r;
  scan_req_t                      scan_r;
  logic                           scan_load;
  logic                           scan_rsp;
  // The reserved bits are zero
  /* verilator lint_off UNUSEDSIGNAL */
  scan_ans_t                      scan_ans;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [        SCAN_W-1:0] scan_id;
  logic      [  LEAF_ENTRIES-1:0] scan_bits;
  logic                           cand_take;

  assign scan_load      = !scan_valid_r || i_scan_ready;
  assign walk_scan_take = scan_load && walk_scan_valid && !sb_busy_r[sb_wr_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) scan_valid_r <= 1'b0;
    else if (scan_load) scan_valid_r <= walk_scan_take;
  end

  always_ff @(posedge i_clk) begin
    if (walk_scan_take) begin
      scan_r.page <= walk_scan_page;
      scan_r.tag  <= claim_tag_t'(sb_wr_r);
    end
  end

  assign o_scan_valid = scan_valid_r;
  assign o_scan       = scan_r;

  // Answers
  assign scan_rsp  = i_pclaim_rsp_valid && (i_pclaim_rsp.rsp == CLAIM_SCAN);
  assign scan_ans  = scan_ans_t'(i_pclaim_rsp.ptr);
  assign scan_id   = i_pclaim_rsp.tag[SCAN_W-1:0];
  assign scan_fail = scan_rsp && scan_ans.fail;
  assign scan_bits = LEAF_ENTRIES'(scan_ans.mask) << {scan_ans.sector, 1'b0};

  // Lowest line of the oldest buffer
  assign sb_head = sb_mask_r[sb_rd_r];

  always_comb begin
    sb_pick = '0;
    for (int i = LEAF_ENTRIES - 1; i >= 0; i--) begin
      if (sb_head[i]) sb_pick = 6'(i);
    end
  end

  assign cand_valid = copying && sb_busy_r[sb_rd_r] && (sb_head != '0) && !stop_r;
  assign cand_line  = {sb_page_r[sb_rd_r], sb_pick};
  assign cand_take  = cand_valid && cand_ready;

  // A stopped copy drops the lines of a buffer once its scan has ended
  assign sb_free = sb_busy_r[sb_rd_r] && sb_done_r[sb_rd_r] && ((sb_head == '0) || stop_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sb_busy_r <= '0;
      sb_done_r <= '0;
      sb_wr_r   <= '0;
      sb_rd_r   <= '0;
      for (int unsigned b = 0; b < SCAN_ENTRIES; b++) sb_mask_r[b] <= '0;
    end else begin
      for (int unsigned b = 0; b < SCAN_ENTRIES; b++) begin
        if (scan_rsp && (scan_id == SCAN_W'(b))) begin
          sb_mask_r[b] <= sb_mask_r[b] | scan_bits;
          if (scan_ans.last) sb_done_r[b] <= 1'b1;
        end
      end
      if (cand_take) sb_mask_r[sb_rd_r][sb_pick] <= 1'b0;
      if (sb_free) begin
        sb_busy_r[sb_rd_r] <= 1'b0;
        sb_done_r[sb_rd_r] <= 1'b0;
        sb_mask_r[sb_rd_r] <= '0;
        sb_rd_r            <= sb_rd_r + 1'b1;
      end
      if (walk_scan_take) begin
        sb_busy_r[sb_wr_r] <= 1'b1;
        sb_page_r[sb_wr_r] <= walk_scan_page;
        sb_wr_r            <= sb_wr_r + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Leaf actions
  // ---------------------------------------------------------------------------
  // Bit 0 and 1 return the pointer of the even and odd line (FOLD_FREE), bit 2
  // is the fold of the sector. A copy takes its lines from the scans.
  logic             act_valid_r;
  leaf_item_t       act_r;
  logic       [2:0] act_pend_r;
  logic       [2:0] new_pend;
  logic       [2:0] act_pick;
  logic       [2:0] act_left;
  logic             act_fire;
  logic             act_to_ret;
  logic             act_to_fold;
  logic             fold_free;
  logic             ret_free;
  logic             act_side;

  always_comb begin
    new_pend = '0;
    case (mode_r)
      JOB_FOLD: new_pend[2] = (leaf.valid != '0);
      JOB_FOLD_FREE: begin
        new_pend[0] = (leaf.ptr[0] != '0);
        new_pend[1] = (leaf.ptr[1] != '0);
        new_pend[2] = (leaf.valid != '0);
      end
      default:  new_pend = '0;
    endcase
  end

  // Fold first, then the even line, then the odd line
  always_comb begin
    act_pick = '0;
    if (act_pend_r[2]) act_pick[2] = 1'b1;
    else if (act_pend_r[0]) act_pick[0] = 1'b1;
    else if (act_pend_r[1]) act_pick[1] = 1'b1;
  end

  assign act_side = act_pick[1];
  assign act_to_fold = act_valid_r && act_pick[2];
  assign act_to_ret = act_valid_r && !act_pick[2] && (act_pick != '0);

  assign act_fire = (act_to_fold && fold_free) || (act_to_ret && ret_free);
  assign act_left = act_fire ? (act_pend_r & ~act_pick) : act_pend_r;
  assign leaf_ready = !act_valid_r || (act_left == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      act_valid_r <= 1'b0;
      act_pend_r  <= '0;
    end else if (leaf_ready) begin
      act_valid_r <= leaf_valid && (new_pend != '0);
      act_pend_r  <= new_pend;
    end else begin
      act_pend_r <= act_left;
    end
  end

  always_ff @(posedge i_clk) begin
    if (leaf_ready && leaf_valid) act_r <= leaf;
  end

  // ---------------------------------------------------------------------------
  // Capture generator
  // ---------------------------------------------------------------------------
  logic                      cap_active_r;
  logic    [            1:0] cap_region_r;
  logic    [           23:0] cap_page_r;
  logic    [            4:0] cap_sector_r;
  region_t                   cap_region;
  logic                      cap_skip;
  logic                      cap_emit;
  logic                      cap_page_end;
  logic                      cap_region_end;

  region_t [NUM_REGIONS-1:0] cfg_region;

  assign cfg_region = i_cfg.region;
  assign cap_region = cfg_region[cap_region_r];
  assign cap_skip = cap_active_r && (cap_region.pages == '0);
  assign cap_emit = cap_active_r && !cap_skip && fold_free;
  assign cap_page_end = (cap_sector_r == 5'd31);
  assign cap_region_end = cap_skip || (cap_emit && cap_page_end &&
      (cap_page_r == cap_region.pages - 1'b1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cap_active_r <= 1'b0;
      cap_region_r <= '0;
      cap_page_r   <= '0;
      cap_sector_r <= '0;
    end else if ((state_r == ST_START && mode_r == JOB_CAPTURE) ||
                 (state_r == ST_WALK && walk_idle && !act_valid_r && walk_bad && !copying)) begin
      cap_active_r <= 1'b1;
      cap_region_r <= '0;
      cap_page_r   <= '0;
      cap_sector_r <= '0;
    end else if (cap_region_end) begin
      cap_region_r <= cap_region_r + 1'b1;
      cap_page_r   <= '0;
      cap_sector_r <= '0;
      if (cap_region_r == 2'(NUM_REGIONS - 1)) cap_active_r <= 1'b0;
    end else if (cap_emit) begin
      cap_sector_r <= cap_sector_r + 1'b1;
      if (cap_page_end) cap_page_r <= cap_page_r + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Fold and return outputs
  // ---------------------------------------------------------------------------
  logic      fold_valid_r;
  fold_req_t fold_r;
  logic      ret_valid_r;
  mptr_t     ret_ptr_r;

  assign fold_free = !fold_valid_r || i_fold_ready;
  assign ret_free  = !ret_valid_r || i_ret_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fold_valid_r <= 1'b0;
      ret_valid_r  <= 1'b0;
    end else begin
      if (fold_free) fold_valid_r <= act_to_fold || cap_emit;
      if (ret_free) ret_valid_r <= act_to_ret;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fold_free && act_to_fold) begin
      fold_r <= {act_r.page, act_r.sector, act_r.valid};
    end else if (cap_emit) begin
      fold_r <= {page_t'(cap_region.base + cap_page_r), cap_sector_r, 2'b11};
    end
    if (ret_free && act_to_ret) ret_ptr_r <= act_side ? act_r.ptr[1] : act_r.ptr[0];
  end

  assign o_fold_valid = fold_valid_r;
  assign o_fold       = fold_r;
  assign o_ret_valid  = ret_valid_r;
  assign o_ret_ptr    = ret_ptr_r;

  // ---------------------------------------------------------------------------
  // Claims and line reads
  // ---------------------------------------------------------------------------
  fj_copier_line u_line (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_stop            (stop_r),
      .i_cand_valid      (cand_valid),
      .o_cand_ready      (cand_ready),
      .i_cand_line       (cand_line),
      .o_claim_valid     (o_claim_valid),
      .i_claim_ready     (i_claim_ready),
      .o_claim_tag       (o_claim_tag),
      .o_claim_line      (o_claim_line),
      .i_claim_granted   (i_claim_granted),
      .o_claim_drop_valid(o_claim_drop_valid),
      .o_claim_drop_tag  (o_claim_drop_tag),
      .o_pclaim_valid    (o_pclaim_valid),
      .i_pclaim_ready    (i_pclaim_ready),
      .o_pclaim_line     (o_pclaim_line),
      .o_pclaim_tag      (o_pclaim_tag),
      .i_pclaim_rsp_valid(i_pclaim_rsp_valid && !scan_rsp),
      .i_pclaim_rsp      (i_pclaim_rsp),
      .o_ar_valid        (line_ar_valid),
      .i_ar_take         (line_ar_take),
      .o_ar              (line_ar),
      .i_r_valid         (i_dram_r_valid && i_dram_r.id[3]),
      .i_r               (i_dram_r),
      .o_done_valid      (done_valid),
      .i_done_ready      (done_ready),
      .o_done            (done),
      .i_buf_rd_en       (buf_rd_en),
      .i_buf_rd_addr     (buf_rd_addr),
      .o_buf_rdata       (buf_rdata),
      .i_slot_free       (slot_free),
      .i_slot_free_idx   (slot_free_idx),
      .o_fail            (claim_fail),
      .o_rd_err          (line_rd_err),
      .o_init_done       (line_init_done),
      .o_idle            (line_idle)
  );

  // A scan fails only when the walker has no previous trie to walk, as a
  // claim does
  assign line_fail = claim_fail || scan_fail;

  // ---------------------------------------------------------------------------
  // DRAM reads
  // ---------------------------------------------------------------------------
  // Line reads go first because each one holds an interceptor claim.
  logic   ar_valid_r;
  mem_a_t ar_r;
  logic   ar_load;

  assign ar_load      = !ar_valid_r || i_dram_ar_ready;
  assign line_ar_take = ar_load && line_ar_valid;
  assign walk_ar_take = ar_load && !line_ar_valid && walk_ar_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) ar_valid_r <= 1'b0;
    else if (ar_load) ar_valid_r <= line_ar_valid || walk_ar_valid;
  end

  always_ff @(posedge i_clk) begin
    if (line_ar_take) ar_r <= line_ar;
    else if (walk_ar_take) ar_r <= walk_ar;
  end

  assign o_dram_ar_valid = ar_valid_r;
  assign o_dram_ar       = ar_r;

  // ---------------------------------------------------------------------------
  // MRAM writes
  // ---------------------------------------------------------------------------
  fj_copier_mwr u_mwr (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_pool_base    (i_cfg.mram_pool_base),
      .i_tag_base     (i_cfg.mram_tag_base),
      .i_done_valid   (done_valid),
      .o_done_ready   (done_ready),
      .i_done         (done),
      .o_buf_rd_en    (buf_rd_en),
      .o_buf_rd_addr  (buf_rd_addr),
      .i_buf_rdata    (buf_rdata),
      .o_slot_free    (slot_free),
      .o_slot_free_idx(slot_free_idx),
      .o_aw_valid     (o_mram_aw_valid),
      .i_aw_ready     (i_mram_aw_ready),
      .o_aw           (o_mram_aw),
      .o_w_valid      (o_mram_w_valid),
      .i_w_ready      (i_mram_w_ready),
      .o_w            (o_mram_w),
      .i_b_valid      (i_mram_b_valid),
      .i_b            (i_mram_b),
      .o_err          (mwr_err),
      .o_cnt_copied   (o_cnt_copied),
      .o_idle         (mwr_idle)
  );

  assign o_mram_ar_valid = 1'b0;
  assign o_mram_ar       = '0;

  // ---------------------------------------------------------------------------
  // Job sequence
  // ---------------------------------------------------------------------------
  logic all_idle;
  logic walk_end;

  assign walk_end = walk_idle && !act_valid_r;
  assign all_idle = walk_idle && !act_valid_r && !cap_active_r && !fold_valid_r && !ret_valid_r &&
      line_idle && mwr_idle && !scan_valid_r && (sb_busy_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r         <= ST_IDLE;
      mode_r          <= JOB_COPY;
      stop_r          <= 1'b0;
      abort_seen_r    <= 1'b0;
      fail_seen_r     <= 1'b0;
      bad_seen_r      <= 1'b0;
      mram_err_seen_r <= 1'b0;
      o_job_done      <= 1'b0;
      o_job_status    <= COPY_OK;
    end else begin
      o_job_done <= 1'b0;

      // Stop causes of a COPY job
      if (state_r != ST_IDLE) begin
        if (copying && i_abort) abort_seen_r <= 1'b1;
        if (line_fail) fail_seen_r <= 1'b1;
        if (node_bad) bad_seen_r <= 1'b1;
        if (mwr_err) mram_err_seen_r <= 1'b1;
        if (copying && (i_abort || line_fail || node_bad || mwr_err)) begin
          stop_r <= 1'b1;
        end
        if (i_halt) stop_r <= 1'b1;
      end

      case (state_r)
        ST_IDLE: begin
          if (job_take) begin
            state_r         <= ST_BASE;
            mode_r          <= i_job.mode;
            stop_r          <= 1'b0;
            abort_seen_r    <= 1'b0;
            fail_seen_r     <= 1'b0;
            bad_seen_r      <= 1'b0;
            mram_err_seen_r <= 1'b0;
          end
        end
        ST_BASE:    state_r <= ST_START;
        ST_START: begin
          if (mode_r == JOB_CAPTURE) state_r <= ST_CAPTURE;
          else state_r <= ST_WALK;
        end
        ST_WALK: begin
          if (walk_end && walk_bad && !copying) state_r <= ST_CAPTURE;
          else if (walk_end) state_r <= ST_FINISH;
        end
        ST_CAPTURE: if (!cap_active_r) state_r <= ST_FINISH;
        ST_FINISH: begin
          if (all_idle) begin
            state_r    <= ST_IDLE;
            o_job_done <= 1'b1;
            if (mram_err_seen_r) o_job_status <= COPY_MRAM_ERR;
            else if (bad_seen_r) o_job_status <= COPY_NODE_BAD;
            else if (fail_seen_r) o_job_status <= COPY_EXHAUSTED;
            else if (abort_seen_r) o_job_status <= COPY_ABORTED;
            else o_job_status <= COPY_OK;
          end
        end
        default: state_r <= ST_IDLE;
      endcase
    end
  end

  // Slot and leaf bases, one adder per cycle
  always_ff @(posedge i_clk) begin
    if (job_take) begin
      int_count_r <= i_job.int_count;
      leaf_count_r <= i_job.leaf_count;
      slot_page_r  <= i_cfg.meta_base + (i_job.slot[1] ? {i_cfg.meta_slot_pages[22:0], 1'b0} : '0) +
          (i_job.slot[0] ? i_cfg.meta_slot_pages : '0);
    end
    if (state_r == ST_BASE) begin
      leaf_base_r <= {slot_page_r, 12'h000} + PA_W'({i_cfg.meta_int_nodes, 10'h000});
    end
  end

  assign o_idle = (state_r == ST_IDLE);

  logic unused_inputs;
  assign unused_inputs = ^{i_mram_ar_ready, i_mram_r_valid, i_mram_r, i_cfg};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FJ_ASSERT
  a_fold_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_fold_valid && !i_fold_ready) |=> (o_fold_valid && $stable(
      o_fold
  )))
  else $error("fj_copier: fold changed before its handshake");

  a_ret_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_ret_valid && !i_ret_ready) |=> (o_ret_valid && $stable(
      o_ret_ptr
  )))
  else $error("fj_copier: return changed before its handshake");

  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_dram_ar_valid && !i_dram_ar_ready) |=> (o_dram_ar_valid && $stable(
      o_dram_ar
  )))
  else $error("fj_copier: DRAM AR changed before its handshake");

  a_job_done_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_job_done && !line_idle))
  else $error("fj_copier: job done with lines in flight");

  a_sources_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(act_to_fold && cap_active_r))
  else $error("fj_copier: walk fold during a capture");

  a_scan_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_scan_valid && !i_scan_ready) |=> (o_scan_valid && $stable(
      o_scan
  )))
  else $error("fj_copier: scan changed before its handshake");

  a_scan_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(scan_rsp && (!sb_busy_r[scan_id] || sb_done_r[scan_id])))
  else $error("fj_copier: scan answer for no open scan");
`endif

endmodule
