// =============================================================================
// fj_regs.sv : APB4 register block, interrupts and counters
// =============================================================================

module fj_regs
  import fj_cpr_pkg::*;
  import fj_regs_pkg::*;
#(
    parameter  bit          REDO_EN         = 1'b1,
    parameter  bit          CONSOLIDATOR_EN = 1'b1,
    parameter  int unsigned N_EV            = 8,
    localparam int unsigned SEG_CNT_W       = $clog2(RETAINED + 1)
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_apb_psel,
    input  logic                          i_apb_penable,
    input  logic                          i_apb_pwrite,
    input  logic       [            11:0] i_apb_paddr,
    input  logic       [            31:0] i_apb_pwdata,
    input  logic       [             3:0] i_apb_pstrb,
    // verilator lint_off UNUSEDSIGNAL
    // Protection attributes are accepted and ignored.
    input  logic       [             2:0] i_apb_pprot,
    // verilator lint_on UNUSEDSIGNAL
    output logic                          o_apb_pready,
    output logic       [            31:0] o_apb_prdata,
    output logic                          o_apb_pslverr,
    output logic                          o_irq,
    output cfg_t                          o_cfg,
    output logic                          o_enable,
    output logic                          o_start,
    input  logic                          i_start_done,
    input  logic                          i_start_fail,
    output logic                          o_sw_ckpt,
    output logic                          o_sw_rollback,
    output logic       [             3:0] o_sw_depth,
    output logic                          o_sw_restore,
    output logic       [             3:0] o_sw_position,
    output logic                          o_start_restore,
    output logic                          o_unfreeze,
    output policy_t    [ ERR_CLASSES-1:0] o_policy,
    output logic       [   ERR_LINES-1:0] o_err_mask,
    output logic                          o_scrub_tick,
    input  logic                          i_quiescing,
    input  logic                          i_quiesce_req,
    input  logic                          i_quiesce_ack,
    input  logic                          i_rollback,
    input  logic                          i_recov_busy,
    input  logic                          i_frozen,
    input  logic                          i_tracking_lost,
    input  logic                          i_aborted,
    input  logic       [   SEG_CNT_W-1:0] i_retained,
    input  epoch_t                        i_epoch,
    input  logic       [        N_EV-1:0] i_ev_valid,
    input  log_ent_t   [        N_EV-1:0] i_ev,
    input  logic       [NUM_COUNTERS-1:0] i_cnt,
    input  logic       [       IRQ_W-1:0] i_irq_set,
    input  logic       [            15:0] i_redo_status,
    input  logic       [            63:0] i_sb_seq,
    input  logic       [            31:0] i_redo_gen,
    input  logic       [            31:0] i_free_places,
    input  logic                          i_redo_busy,
    input  logic                          i_restore,
    input  rs_result_t                    i_rs_result
);

  localparam int unsigned N_SRC = N_EV + 2;
  localparam int unsigned MAP_WORDS = int'(REG_RESTORE_SEQ_HI[11:2]) + 1;
  localparam bit CONSOL_BUILT = REDO_EN && CONSOLIDATOR_EN;
  localparam int unsigned LOG_IDX_W = $clog2(ERRLOG_DEPTH);
  localparam int unsigned LOG_COUNT_W = $clog2(ERRLOG_DEPTH + 1);
  localparam logic [31:0] BUILD_VALUE = {
    4'b0, 4'(RETAINED), 4'b0, 4'(NUM_REGIONS), VERSION, 6'b0, CONSOLIDATOR_EN, REDO_EN
  };

  // Reset values
  localparam logic [31:0] UNDO_PERIOD_RESET = 32'd960000;
  localparam logic [6:0] REDO_RATIO_RESET = 7'd100;
  localparam logic [7:0] MINUTE_RATIO_RESET = 8'd2;
  localparam logic [7:0] HOUR_RATIO_RESET = 8'd2;
  localparam logic [31:0] QUIESCE_TIMEOUT_RESET = 32'd65536;
  localparam logic [31:0] SCRUB_PERIOD_RESET = 32'd1024;
  localparam logic [15:0] ERR_MASK_RESET = 16'hFFFF;

  function automatic int unsigned word(logic [11:0] addr);
    return int'(addr) >> 2;
  endfunction

  function automatic policy_t merge_policy(policy_t old, logic [2:0] action, logic [3:0] depth,
                                           logic [1:0] lanes);
    policy_t result;
    result = old;
    if (lanes[0]) result.action = action_e'(action);
    if (lanes[1]) result.depth = depth;
    return result;
  endfunction

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
    logic [31:0] result;
    for (int b = 0; b < 4; b++) result[8*b+:8] = strb[b] ? data[8*b+:8] : old[8*b+:8];
    return result;
  endfunction

  // ===========================================================================
  // Address decode
  // ===========================================================================
  // The address is decoded in the setup phase and the selects are registered,
  // so that the access phase starts from flops. APB holds PADDR and PWRITE
  // from the setup phase to the end of the access.
  logic                 setup;
  logic                 access;
  logic                 write;
  logic [          3:0] strb;
  logic [          1:0] index;
  logic [          3:0] counter;
  logic                 is_region;
  logic                 is_policy;
  logic                 is_counter;
  logic                 is_log_data;
  logic                 is_rw_star;
  logic                 mapped;
  logic [MAP_WORDS-1:0] word_sel;
  // verilator lint_off UNUSEDSIGNAL
  // Read-only words have a select that no write uses
  logic [MAP_WORDS-1:0] sel_r;
  // verilator lint_on UNUSEDSIGNAL
  logic                 rw_star_r;
  logic                 mapped_r;
  logic                 log_read_r;
  logic [          1:0] log_sel_r;

  assign setup = i_apb_psel && !i_apb_penable;
  assign access = i_apb_psel && i_apb_penable;
  assign strb = i_apb_pstrb;
  assign index = i_apb_paddr[5:4];
  assign counter = 4'(i_apb_paddr[5:2]);

  fj_regs_dec u_dec (
      .i_paddr     (i_apb_paddr),
      .o_is_region (is_region),
      .o_is_policy (is_policy),
      .o_is_counter(is_counter),
      .o_is_log    (is_log_data),
      .o_is_rw_star(is_rw_star),
      .o_mapped    (mapped),
      .o_word_sel  (word_sel)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sel_r      <= '0;
      rw_star_r  <= 1'b0;
      mapped_r   <= 1'b0;
      log_read_r <= 1'b0;
      log_sel_r  <= '0;
    end else if (setup) begin
      sel_r      <= word_sel;
      rw_star_r  <= is_rw_star;
      mapped_r   <= mapped;
      log_read_r <= is_log_data && !i_apb_pwrite;
      log_sel_r  <= i_apb_paddr[3:2] - REG_ERRLOG_DATA0[3:2];
    end
  end

  // ===========================================================================
  // Register storage
  // ===========================================================================
  logic    [    IRQ_W-1:0] irq_status;
  logic    [    IRQ_W-1:0] irq_enable_r;
  logic    [         31:0] undo_period_r;
  logic    [          6:0] redo_ratio_r;
  logic    [          7:0] minute_ratio_r;
  logic    [          7:0] hour_ratio_r;
  logic    [         31:0] quiesce_timeout_r;
  logic    [         31:0] scrub_period_r;
  policy_t                 policy_r           [ERR_CLASSES];
  logic    [         15:0] err_mask_r;
  logic    [LOG_IDX_W-1:0] log_index_r;
  logic    [         31:0] region_lo_r        [NUM_REGIONS];
  logic    [          3:0] region_hi_r        [NUM_REGIONS];
  logic    [         23:0] region_pages_r     [NUM_REGIONS];
  logic    [         31:0] ring_lo_r;
  logic    [          3:0] ring_hi_r;
  logic    [         23:0] ring_pages_r;
  logic    [         31:0] meta_lo_r;
  logic    [          3:0] meta_hi_r;
  logic    [         23:0] meta_slot_pages_r;
  logic    [         23:0] meta_int_nodes_r;
  ma_t                     mram_base_image_r;
  ma_t                     mram_arena_base_r;
  logic    [         17:0] mram_arena_pages_r;
  ma_t                     mram_ring_base_r;
  logic    [         17:0] mram_ring_pages_r;
  ma_t                     mram_pool_base_r;
  logic    [         23:0] mram_pool_lines_r;
  ma_t                     mram_tag_base_r;

  logic    [MAP_WORDS-1:0] wsel;

  assign write = access && i_apb_pwrite;
  assign wsel  = write ? sel_r : '0;

  // ===========================================================================
  // Configuration view
  // ===========================================================================
  region_t [NUM_REGIONS-1:0] regions;

  for (genvar r = 0; r < NUM_REGIONS; r++) begin : g_region
    assign regions[r].base  = {region_hi_r[r], region_lo_r[r][31:12]};
    assign regions[r].pages = region_pages_r[r];
  end

  always_comb begin
    o_cfg                  = '0;
    o_cfg.region           = regions;
    o_cfg.ring_base        = {ring_hi_r, ring_lo_r[31:12]};
    o_cfg.ring_pages       = ring_pages_r;
    o_cfg.meta_base        = {meta_hi_r, meta_lo_r[31:12]};
    o_cfg.meta_slot_pages  = meta_slot_pages_r;
    o_cfg.meta_int_nodes   = meta_int_nodes_r;
    o_cfg.undo_period      = undo_period_r;
    o_cfg.redo_ratio       = redo_ratio_r;
    o_cfg.minute_ratio     = minute_ratio_r;
    o_cfg.hour_ratio       = hour_ratio_r;
    o_cfg.quiesce_timeout  = quiesce_timeout_r;
    o_cfg.scrub_period     = scrub_period_r;
    o_cfg.mram_base_image  = mram_base_image_r;
    o_cfg.mram_arena_base  = mram_arena_base_r;
    o_cfg.mram_arena_pages = mram_arena_pages_r;
    o_cfg.mram_ring_base   = mram_ring_base_r;
    o_cfg.mram_ring_pages  = mram_ring_pages_r;
    o_cfg.mram_pool_base   = mram_pool_base_r;
    o_cfg.mram_pool_lines  = mram_pool_lines_r;
    o_cfg.mram_tag_base    = mram_tag_base_r;
  end

  for (genvar c = 0; c < ERR_CLASSES; c++) begin : g_policy
    assign o_policy[c] = policy_r[c];
  end

  assign o_err_mask = err_mask_r;

  // ===========================================================================
  // Programming checks
  // ===========================================================================
  logic  check_start_r;
  logic  check_done;
  perr_e check_code;
  logic  unaligned;

  always_comb begin
    unaligned = (ring_lo_r[11:0] != '0) || (meta_lo_r[11:0] != '0);
    for (int r = 0; r < NUM_REGIONS; r++) begin
      if ((region_pages_r[r] != '0) && (region_lo_r[r][11:0] != '0)) unaligned = 1'b1;
    end
  end

  fj_regs_check #(
      .REDO_EN     (REDO_EN),
      .CONSOL_BUILT(CONSOL_BUILT)
  ) u_check (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (check_start_r),
      .i_quiesce_busy(i_quiesce_req || i_quiesce_ack),
      .i_unaligned   (unaligned),
      .i_cfg         (o_cfg),
      .i_policy      (o_policy),
      .o_done        (check_done),
      .o_code        (check_code)
  );

  // ===========================================================================
  // Enable state, commands and rejected writes
  // ===========================================================================
  logic        locked;
  logic        starting;
  logic        start_wait;
  logic        check_fail;
  perr_e       apb_perr;
  logic        apb_perr_valid;
  logic  [7:0] prog_err_r;

  fj_regs_cmd #(
      .REDO_EN(REDO_EN)
  ) u_cmd (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_write         (write),
      .i_rw_star       (rw_star_r),
      .i_ctrl_sel      (wsel[word(REG_CTRL)]),
      .i_cmd_sel       (wsel[word(REG_CMD)]),
      .i_prog_err_sel  (wsel[word(REG_PROG_ERR)]),
      .i_strb          (strb),
      .i_wdata         (i_apb_pwdata),
      .i_redo_ratio    (redo_ratio_r),
      .i_recov_busy    (i_recov_busy),
      .i_frozen        (i_frozen),
      .i_redo_busy     (i_redo_busy),
      .i_start_done    (i_start_done),
      .i_start_fail    (i_start_fail),
      .o_check_start   (check_start_r),
      .i_check_done    (check_done),
      .i_check_code    (check_code),
      .o_check_fail    (check_fail),
      .o_apb_perr      (apb_perr),
      .o_apb_perr_valid(apb_perr_valid),
      .o_prog_err      (prog_err_r),
      .o_locked        (locked),
      .o_starting      (starting),
      .o_start_wait    (start_wait),
      .o_enable        (o_enable),
      .o_start         (o_start),
      .o_sw_ckpt       (o_sw_ckpt),
      .o_sw_rollback   (o_sw_rollback),
      .o_sw_depth      (o_sw_depth),
      .o_sw_restore    (o_sw_restore),
      .o_sw_position   (o_sw_position),
      .o_start_restore (o_start_restore),
      .o_unfreeze      (o_unfreeze)
  );

  // ===========================================================================
  // Error log
  // ===========================================================================
  log_ent_t [      N_SRC-1:0] log_ev;
  logic     [      N_SRC-1:0] log_ev_valid;
  log_ent_t                   check_ev;
  log_ent_t                   apb_ev;
  logic                       log_rd_req;
  logic     [          127:0] log_rd_data;
  logic     [LOG_COUNT_W-1:0] log_count;
  logic     [  LOG_IDX_W-1:0] log_next;
  logic                       log_overflow;
  logic                       log_overflow_set;
  logic                       log_ready;
  logic                       log_clear;
  logic                       log_ecc_corr;
  logic                       log_ecc_uncorr;
  logic                       scrub_tick_r;
  logic     [           31:0] cnt_value;

  always_comb begin
    check_ev        = '0;
    check_ev.code   = EV_PROG_ERR;
    check_ev.detail = 16'(check_code);
    check_ev.gin    = i_epoch.gin;
    apb_ev          = check_ev;
    apb_ev.detail   = 16'(apb_perr);
  end

  assign log_ev       = {apb_ev, check_ev, i_ev};
  assign log_ev_valid = {apb_perr_valid, check_fail, i_ev_valid};
  assign log_clear    = wsel[word(REG_ERRLOG_CLEAR)];

  fj_regs_log #(
      .N_SRC(N_SRC)
  ) u_log (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_ev_valid    (log_ev_valid),
      .i_ev          (log_ev),
      .i_clear       (log_clear),
      .i_serial_clear(check_start_r),
      .i_rd_req      (log_rd_req),
      .i_rd_used     (log_read_r),
      .i_rd_index    (log_index_r),
      .o_rd_data     (log_rd_data),
      .o_count       (log_count),
      .o_next        (log_next),
      .o_overflow    (log_overflow),
      .o_overflow_set(log_overflow_set),
      .o_ready       (log_ready),
      .i_scrub_tick  (scrub_tick_r),
      .o_ecc_corr    (log_ecc_corr),
      .o_ecc_uncorr  (log_ecc_uncorr)
  );

  // ===========================================================================
  // APB access
  // ===========================================================================
  logic            wait_r;
  logic            held_r;
  logic    [ 31:0] read_r;
  logic    [127:0] log_entry_r;
  logic    [ 31:0] read_value;
  logic    [ 31:0] status_value;
  logic            index_held;
  logic    [ 31:0] log_word;
  logic            log_first;
  policy_t         policy_sel;

  assign policy_sel = policy_r[i_apb_paddr[3:2]];

  // The log RAM is read in every setup phase, whatever the address, so that
  // the port and the queue do not wait for the address decode. The entry is
  // registered in the first access cycle, which is the one wait state of
  // ERRLOG_DATA, and the word select and the empty-index zero follow the
  // register to keep the path from the macro short.
  assign log_rd_req = setup && log_ready;
  assign log_first = access && log_read_r && !wait_r;
  assign index_held = (log_count != '0) &&
      ({1'b0, LOG_IDX_W'(log_next - log_index_r - 1'b1)} < log_count);

  always_comb begin
    status_value = '0;
    status_value[ST_ENABLED] = o_enable;
    status_value[ST_STARTING] = starting;
    status_value[ST_QUIESCING] = i_quiescing;
    status_value[ST_ROLLBACK] = i_rollback;
    status_value[ST_FROZEN] = i_frozen;
    status_value[ST_TRACKING_LOST] = i_tracking_lost;
    status_value[ST_ABORTED] = i_aborted;
    status_value[ST_RESTORE] = i_restore;
    status_value[ST_RETAINED_LSB+:4] = 4'(i_retained);
    status_value[ST_STAMP_LSB+:$bits(stamp_t)] = i_epoch.stamp;
  end

  always_comb begin
    read_value = '0;
    if (is_region) begin
      unique case (i_apb_paddr[3:2])
        2'd0: read_value = region_lo_r[index];
        2'd1: read_value = 32'(region_hi_r[index]);
        default: read_value = 32'(region_pages_r[index]);
      endcase
    end else if (is_policy) begin
      read_value = {20'b0, policy_sel.depth, 5'b0, policy_sel.action};
    end else if (is_counter) begin
      read_value = cnt_value;
    end else begin
      unique case (i_apb_paddr)
        REG_ID:               read_value = ID_VALUE;
        REG_BUILD:            read_value = BUILD_VALUE;
        REG_CTRL:             read_value = 32'(locked);
        REG_STATUS:           read_value = status_value;
        REG_PROG_ERR:         read_value = 32'(prog_err_r);
        REG_GIN:              read_value = i_epoch.gin;
        REG_GEN:              read_value = 32'(i_epoch.gen);
        REG_IRQ_STATUS:       read_value = 32'(irq_status);
        REG_IRQ_ENABLE:       read_value = 32'(irq_enable_r);
        REG_UNDO_PERIOD:      read_value = undo_period_r;
        REG_REDO_RATIO:       read_value = 32'(redo_ratio_r);
        REG_CONSOL_RATIO:     read_value = {16'b0, hour_ratio_r, minute_ratio_r};
        REG_QUIESCE_TIMEOUT:  read_value = quiesce_timeout_r;
        REG_SCRUB_PERIOD:     read_value = scrub_period_r;
        REG_ERR_MASK:         read_value = 32'(err_mask_r);
        REG_ERRLOG_STATUS:    read_value = {15'b0, log_overflow, 2'b0, log_next, 1'b0, log_count};
        REG_ERRLOG_INDEX:     read_value = 32'(log_index_r);
        REG_RING_BASE_LO:     read_value = ring_lo_r;
        REG_RING_BASE_HI:     read_value = 32'(ring_hi_r);
        REG_RING_PAGES:       read_value = 32'(ring_pages_r);
        REG_META_BASE_LO:     read_value = meta_lo_r;
        REG_META_BASE_HI:     read_value = 32'(meta_hi_r);
        REG_META_SLOT_PAGES:  read_value = 32'(meta_slot_pages_r);
        REG_META_INT_NODES:   read_value = 32'(meta_int_nodes_r);
        REG_MRAM_BASE_IMAGE:  read_value = 32'(mram_base_image_r);
        REG_MRAM_ARENA_BASE:  read_value = 32'(mram_arena_base_r);
        REG_MRAM_ARENA_PAGES: read_value = 32'(mram_arena_pages_r);
        REG_MRAM_RING_BASE:   read_value = 32'(mram_ring_base_r);
        REG_MRAM_RING_PAGES:  read_value = 32'(mram_ring_pages_r);
        REG_MRAM_POOL_BASE:   read_value = 32'(mram_pool_base_r);
        REG_MRAM_POOL_LINES:  read_value = 32'(mram_pool_lines_r);
        REG_MRAM_TAG_BASE:    read_value = 32'(mram_tag_base_r);
        REG_REDO_STATUS:      read_value = 32'(i_redo_status);
        REG_SB_SEQ_LO:        read_value = i_sb_seq[31:0];
        REG_SB_SEQ_HI:        read_value = i_sb_seq[63:32];
        REG_REDO_GEN:         read_value = i_redo_gen;
        REG_FREE_PLACES:      read_value = i_free_places;
        REG_RESTORE_STATUS:   read_value = rs_status_word(i_restore, i_rs_result);
        REG_RESTORE_SEQ_LO:   read_value = i_rs_result.seq[31:0];
        REG_RESTORE_SEQ_HI:   read_value = i_rs_result.seq[63:32];
        default:              read_value = '0;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r      <= 1'b0;
      held_r      <= 1'b0;
      read_r      <= '0;
      log_entry_r <= '0;
    end else begin
      wait_r <= log_first;
      if (setup) begin
        held_r <= log_rd_req && is_log_data && !i_apb_pwrite && index_held;
        read_r <= read_value;
      end
      if (log_first) log_entry_r <= log_rd_data;
    end
  end

  assign log_word      = held_r ? log_entry_r[32*log_sel_r+:32] : '0;
  // PREADY is held low in reset like every other handshake output
  assign o_apb_pready  = i_rst_n && !log_first;
  assign o_apb_prdata  = !access ? '0 : wait_r ? log_word : read_r;
  assign o_apb_pslverr = access && o_apb_pready && !mapped_r;

  // ===========================================================================
  // Register writes
  // ===========================================================================
  logic [31:0] wdata;
  logic        rw_ok;

  assign wdata = i_apb_pwdata;
  assign rw_ok = !locked;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_enable_r      <= '0;
      undo_period_r     <= UNDO_PERIOD_RESET;
      redo_ratio_r      <= REDO_RATIO_RESET;
      minute_ratio_r    <= MINUTE_RATIO_RESET;
      hour_ratio_r      <= HOUR_RATIO_RESET;
      quiesce_timeout_r <= QUIESCE_TIMEOUT_RESET;
      scrub_period_r    <= SCRUB_PERIOD_RESET;
      for (int c = 0; c < ERR_CLASSES; c++) begin
        policy_r[c] <= (c == int'(CLASS_POWER)) ? {ACT_FREEZE, 4'd0} : {ACT_IRQ, 4'd0};
      end
      err_mask_r  <= ERR_MASK_RESET;
      log_index_r <= '0;
      for (int r = 0; r < NUM_REGIONS; r++) begin
        region_lo_r[r]    <= '0;
        region_hi_r[r]    <= '0;
        region_pages_r[r] <= '0;
      end
      ring_lo_r          <= '0;
      ring_hi_r          <= '0;
      ring_pages_r       <= '0;
      meta_lo_r          <= '0;
      meta_hi_r          <= '0;
      meta_slot_pages_r  <= '0;
      meta_int_nodes_r   <= '0;
      mram_base_image_r  <= '0;
      mram_arena_base_r  <= '0;
      mram_arena_pages_r <= '0;
      mram_ring_base_r   <= '0;
      mram_ring_pages_r  <= '0;
      mram_pool_base_r   <= '0;
      mram_pool_lines_r  <= '0;
      mram_tag_base_r    <= '0;
    end else begin
      // Plain RW
      if (wsel[word(REG_IRQ_ENABLE)]) begin
        irq_enable_r <= IRQ_W'(merge(32'(irq_enable_r), wdata, strb));
      end
      if (wsel[word(REG_QUIESCE_TIMEOUT)]) begin
        quiesce_timeout_r <= merge(quiesce_timeout_r, wdata, strb);
      end
      if (wsel[word(REG_SCRUB_PERIOD)]) scrub_period_r <= merge(scrub_period_r, wdata, strb);
      if (wsel[word(REG_ERR_MASK)]) err_mask_r <= 16'(merge(32'(err_mask_r), wdata, strb));
      if (wsel[word(REG_ERRLOG_INDEX)]) begin
        log_index_r <= LOG_IDX_W'(merge(32'(log_index_r), wdata, strb));
      end
      for (int c = 0; c < ERR_CLASSES; c++) begin
        if (wsel[word(REG_POLICY0)+c]) begin
          policy_r[c] <= merge_policy(policy_r[c], wdata[2:0], wdata[11:8], strb[1:0]);
        end
      end

      // Layout registers, only while disabled
      if (rw_ok) begin
        for (int r = 0; r < NUM_REGIONS; r++) begin
          if (wsel[word(REG_REGION0)+4*r]) begin
            region_lo_r[r] <= merge(region_lo_r[r], wdata, strb);
          end
          if (wsel[word(REG_REGION0)+4*r+1]) begin
            region_hi_r[r] <= 4'(merge(32'(region_hi_r[r]), wdata, strb));
          end
          if (wsel[word(REG_REGION0)+4*r+2]) begin
            region_pages_r[r] <= 24'(merge(32'(region_pages_r[r]), wdata, strb));
          end
        end
        if (wsel[word(REG_UNDO_PERIOD)]) undo_period_r <= merge(undo_period_r, wdata, strb);
        if (wsel[word(REG_REDO_RATIO)]) begin
          redo_ratio_r <= 7'(merge(32'(redo_ratio_r), wdata, strb));
        end
        if (wsel[word(REG_CONSOL_RATIO)]) begin
          if (strb[0]) minute_ratio_r <= wdata[CR_MINUTE_LSB+:8];
          if (strb[1]) hour_ratio_r <= wdata[CR_HOUR_LSB+:8];
        end
        if (wsel[word(REG_RING_BASE_LO)]) ring_lo_r <= merge(ring_lo_r, wdata, strb);
        if (wsel[word(REG_RING_BASE_HI)]) ring_hi_r <= 4'(merge(32'(ring_hi_r), wdata, strb));
        if (wsel[word(REG_RING_PAGES)]) begin
          ring_pages_r <= 24'(merge(32'(ring_pages_r), wdata, strb));
        end
        if (wsel[word(REG_META_BASE_LO)]) meta_lo_r <= merge(meta_lo_r, wdata, strb);
        if (wsel[word(REG_META_BASE_HI)]) meta_hi_r <= 4'(merge(32'(meta_hi_r), wdata, strb));
        if (wsel[word(REG_META_SLOT_PAGES)]) begin
          meta_slot_pages_r <= 24'(merge(32'(meta_slot_pages_r), wdata, strb));
        end
        if (wsel[word(REG_META_INT_NODES)]) begin
          meta_int_nodes_r <= 24'(merge(32'(meta_int_nodes_r), wdata, strb));
        end
        if (wsel[word(REG_MRAM_BASE_IMAGE)]) begin
          mram_base_image_r <= MA_W'(merge(32'(mram_base_image_r), wdata, strb));
        end
        if (wsel[word(REG_MRAM_ARENA_BASE)]) begin
          mram_arena_base_r <= MA_W'(merge(32'(mram_arena_base_r), wdata, strb));
        end
        if (wsel[word(REG_MRAM_ARENA_PAGES)]) begin
          mram_arena_pages_r <= 18'(merge(32'(mram_arena_pages_r), wdata, strb));
        end
        if (wsel[word(REG_MRAM_RING_BASE)]) begin
          mram_ring_base_r <= MA_W'(merge(32'(mram_ring_base_r), wdata, strb));
        end
        if (wsel[word(REG_MRAM_RING_PAGES)]) begin
          mram_ring_pages_r <= 18'(merge(32'(mram_ring_pages_r), wdata, strb));
        end
        if (wsel[word(REG_MRAM_POOL_BASE)]) begin
          mram_pool_base_r <= MA_W'(merge(32'(mram_pool_base_r), wdata, strb));
        end
        if (wsel[word(REG_MRAM_POOL_LINES)]) begin
          mram_pool_lines_r <= 24'(merge(32'(mram_pool_lines_r), wdata, strb));
        end
        if (wsel[word(REG_MRAM_TAG_BASE)]) begin
          mram_tag_base_r <= MA_W'(merge(32'(mram_tag_base_r), wdata, strb));
        end
      end
    end
  end

  // ===========================================================================
  // Interrupt set and clear
  // ===========================================================================
  logic [IRQ_W-1:0] irq_set;
  logic [IRQ_W-1:0] irq_clear;

  always_comb begin
    irq_set                   = i_irq_set;
    irq_set[IRQ_PROG_ERR]     = i_irq_set[IRQ_PROG_ERR] || check_fail || apb_perr_valid;
    irq_set[IRQ_START_DONE]   = i_irq_set[IRQ_START_DONE] || (start_wait && i_start_done);
    irq_set[IRQ_LOG_OVERFLOW] = i_irq_set[IRQ_LOG_OVERFLOW] || log_overflow_set;
    irq_set[IRQ_ECC_UNCORR]   = i_irq_set[IRQ_ECC_UNCORR] || log_ecc_uncorr;
    irq_clear                 = '0;
    if (wsel[word(REG_IRQ_STATUS)]) irq_clear = IRQ_W'(merge('0, wdata, strb));
  end

  // ===========================================================================
  // Interrupt status, counters and scrub tick
  // ===========================================================================
  fj_regs_irq u_irq (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_irq_set     (irq_set),
      .i_irq_clear   (irq_clear),
      .i_irq_enable  (irq_enable_r),
      .o_irq_status  (irq_status),
      .o_irq         (o_irq),
      .i_cnt         (i_cnt),
      .i_ecc_corr    (log_ecc_corr),
      .i_ecc_uncorr  (log_ecc_uncorr),
      .i_cnt_clear   (o_start),
      .i_cnt_index   (counter),
      .o_cnt_value   (cnt_value),
      .i_scrub_period(scrub_period_r),
      .o_scrub_tick  (scrub_tick_r)
  );

  assign o_scrub_tick = scrub_tick_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifdef FJ_ASSERT
  a_access_after_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) setup |=> access)
  else $error("fj_regs: APB setup phase not followed by an access");

  a_one_wait_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(wait_r && !o_apb_pready))
  else $error("fj_regs: more than one wait state");

  a_apb_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (access && !o_apb_pready) |=> (access && $stable(
      i_apb_paddr
  ) && $stable(
      i_apb_pwrite
  )))
  else $error("fj_regs: APB request changed during a wait state");
`endif

endmodule
