// =============================================================================
// tb_ctl.sv : control cluster testbench, start and stop
// =============================================================================

`timescale 1ns / 1ps

module tb_ctl;
  import fj_cpr_pkg::*;

  localparam int unsigned SEG_CNT_W = $clog2(RETAINED + 1);
  localparam int unsigned WATCHDOG = 200_000;

  // Start lengths of the unit models, in cycles from the unit start
  localparam int unsigned TRIE_START = 400;
  localparam int unsigned REDO_START = 250;
  localparam int unsigned FILTER_START = 60;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                          clk;
  logic                          rst_n;
  logic                          quiesce_req;
  logic                          quiesce_mode;
  logic                          quiesce_ack;
  logic [  ERR_LINES-1:0]        err_valid;
  logic [2*ERR_LINES-1:0]        err_class;
  logic                          apb_psel;
  logic                          apb_penable;
  logic                          apb_pwrite;
  logic [11:0]                   apb_paddr;
  logic [31:0]                   apb_pwdata;
  logic [ 3:0]                   apb_pstrb;
  logic [ 2:0]                   apb_pprot;
  logic                          apb_pready;
  logic [31:0]                   apb_prdata;
  logic                          apb_pslverr;
  logic                          irq;
  cfg_t                          cfg;
  logic                          enable;
  logic                          unit_start;
  logic                          scrub_tick;
  gen_t                          epoch_gen;
  logic                          redo_boundary;
  epoch_t                        epoch;
  logic                          advance;
  logic                          trie_lost;
  logic                          trie_start_done;
  logic                          slot_ready;
  logic                          mark_pend;
  pa_t                           lost_addr;
  logic                          trie_idle;
  logic                          icpt_idle;
  logic                          claim_hold;
  logic                          restore_active;
  rs_result_t                    rs_result;
  gen_t                          rs_gen;
  logic                          rs_start;
  logic [3:0]                    rs_position;
  logic                          rs_abandon;
  logic                          rs_busy;
  logic                          rs_done;
  logic                          rs_aw_valid;
  logic                          rs_aw_ready;
  mem_a_t                        rs_aw;
  logic                          rs_w_valid;
  logic                          rs_w_ready;
  mem_w_t                        rs_w;
  logic                          rs_b_valid;
  logic                          rs_ev_valid;
  log_ent_t                      rs_ev;
  logic                          start_fail;
  logic                          redo_start_done;
  logic                          redo_hold_commit;
  logic                          redo_hold_job;
  logic                          redo_force;
  logic                          sched_mid;
  logic                          sched_overrun;
  logic                          redo_ev_valid;
  log_ent_t                      redo_ev;
  logic                          redo_irq_commit;
  logic                          redo_irq_abort;
  logic                          redo_irq_point_lost;
  logic                          cnt_commit;
  logic                          cnt_redo_abort;
  logic                          cnt_ring_bad;
  logic                          cnt_copied;
  logic                          redo_idle;
  logic                          redo_busy;
  logic                          redo_start;
  logic [15:0]                   redo_status;
  logic [63:0]                   sb_seq;
  logic [31:0]                   redo_gen;
  logic [31:0]                   free_places;
  logic                          redo_on;
  logic                          rb_cross;
  logic                          rb_cross_done;
  logic                          rb_folded;
  logic                          recov_r_valid;
  mem_b_t                        dram_b;
  mem_r_t                        dram_r;
  logic                          mram_guard_hit;
  logic [SRC_W-1:0]              mram_guard_client;
  pa_t                           mram_guard_addr;
  logic                          filter_busy;
  seg_t [RETAINED-1:0]           seg_table;
  logic [SEG_CNT_W-1:0]          seg_count;
  ring_pos_t                     wr_pos;
  seq_t                          next_seq;
  logic                          undo_abort;
  logic                          undo_discard_error;
  fj_undo_wr_pkg::undo_abort_e   undo_abort_cause;
  pa_t                           undo_abort_addr;
  logic                          undo_aborted;
  logic                          undo_dropped;
  logic                          cnt_fwd;
  logic                          undo_idle;
  logic                          truncate_valid;
  logic [3:0]                    truncate_depth;
  logic                          block;
  logic                          tracking_lost;
  logic                          recov_aw_valid;
  logic                          recov_aw_ready;
  mem_a_t                        recov_aw;
  logic                          recov_w_valid;
  logic                          recov_w_ready;
  mem_w_t                        recov_w;
  logic                          recov_b_valid;
  logic                          recov_ar_valid;
  logic                          recov_ar_ready;
  mem_a_t                        recov_ar;
  logic                          icpt_ecc_corr;
  logic                          icpt_ecc_uncorr;
  logic                          flt_ecc_corr;
  logic                          flt_ecc_uncorr;
  logic                          trie_ecc_corr;
  logic                          trie_ecc_uncorr;
  logic                          cnt_write;
  logic                          cnt_hint;
  logic                          cnt_hit;
  logic                          cnt_trie_hit;
  logic                          cnt_record;
  logic                          dram_guard_hit;
  logic [SRC_W-1:0]              dram_guard_client;
  pa_t                           dram_guard_addr;

  fj_cpr_ctl u_dut (
      .i_clk                 (clk),
      .i_rst_n               (rst_n),
      .o_quiesce_req         (quiesce_req),
      .o_quiesce_mode        (quiesce_mode),
      .i_quiesce_ack         (quiesce_ack),
      .i_err_valid           (err_valid),
      .i_err_class           (err_class),
      .i_apb_psel            (apb_psel),
      .i_apb_penable         (apb_penable),
      .i_apb_pwrite          (apb_pwrite),
      .i_apb_paddr           (apb_paddr),
      .i_apb_pwdata          (apb_pwdata),
      .i_apb_pstrb           (apb_pstrb),
      .i_apb_pprot           (apb_pprot),
      .o_apb_pready          (apb_pready),
      .o_apb_prdata          (apb_prdata),
      .o_apb_pslverr         (apb_pslverr),
      .o_irq                 (irq),
      .o_cfg                 (cfg),
      .o_enable              (enable),
      .o_unit_start          (unit_start),
      .o_scrub_tick          (scrub_tick),
      .o_epoch_gen           (epoch_gen),
      .o_redo_boundary       (redo_boundary),
      .o_epoch               (epoch),
      .o_advance             (advance),
      .i_trie_lost           (trie_lost),
      .i_trie_start_done     (trie_start_done),
      .i_slot_ready          (slot_ready),
      .i_mark_pend           (mark_pend),
      .i_lost_addr           (lost_addr),
      .i_trie_idle           (trie_idle),
      .i_icpt_idle           (icpt_idle),
      .o_claim_hold          (claim_hold),
      .o_restore_active      (restore_active),
      .i_rs_result           (rs_result),
      .i_rs_gen              (rs_gen),
      .o_rs_start            (rs_start),
      .o_rs_position         (rs_position),
      .o_rs_abandon          (rs_abandon),
      .i_rs_busy             (rs_busy),
      .i_rs_done             (rs_done),
      .i_rs_aw_valid         (rs_aw_valid),
      .o_rs_aw_ready         (rs_aw_ready),
      .i_rs_aw               (rs_aw),
      .i_rs_w_valid          (rs_w_valid),
      .o_rs_w_ready          (rs_w_ready),
      .i_rs_w                (rs_w),
      .o_rs_b_valid          (rs_b_valid),
      .i_rs_ev_valid         (rs_ev_valid),
      .i_rs_ev               (rs_ev),
      .i_start_fail          (start_fail),
      .i_redo_start_done     (redo_start_done),
      .i_redo_hold_commit    (redo_hold_commit),
      .i_redo_hold_job       (redo_hold_job),
      .i_redo_force          (redo_force),
      .o_sched_mid           (sched_mid),
      .o_sched_overrun       (sched_overrun),
      .i_redo_ev_valid       (redo_ev_valid),
      .i_redo_ev             (redo_ev),
      .i_redo_irq_commit     (redo_irq_commit),
      .i_redo_irq_abort      (redo_irq_abort),
      .i_redo_irq_point_lost (redo_irq_point_lost),
      .i_cnt_commit          (cnt_commit),
      .i_cnt_redo_abort      (cnt_redo_abort),
      .i_cnt_ring_bad        (cnt_ring_bad),
      .i_cnt_copied          (cnt_copied),
      .i_redo_idle           (redo_idle),
      .i_redo_busy           (redo_busy),
      .o_redo_start          (redo_start),
      .i_redo_status         (redo_status),
      .i_sb_seq              (sb_seq),
      .i_redo_gen            (redo_gen),
      .i_free_places         (free_places),
      .o_redo_on             (redo_on),
      .o_rb_cross            (rb_cross),
      .i_rb_cross_done       (rb_cross_done),
      .o_rb_folded           (rb_folded),
      .i_recov_r_valid       (recov_r_valid),
      .i_dram_b              (dram_b),
      .i_dram_r              (dram_r),
      .i_mram_guard_hit      (mram_guard_hit),
      .i_mram_guard_client   (mram_guard_client),
      .i_mram_guard_addr     (mram_guard_addr),
      .i_filter_busy         (filter_busy),
      .i_seg_table           (seg_table),
      .i_seg_count           (seg_count),
      .i_wr_pos              (wr_pos),
      .i_next_seq            (next_seq),
      .i_undo_abort          (undo_abort),
      .i_undo_discard_error  (undo_discard_error),
      .i_undo_abort_cause    (undo_abort_cause),
      .i_undo_abort_addr     (undo_abort_addr),
      .i_undo_aborted        (undo_aborted),
      .i_undo_dropped        (undo_dropped),
      .i_cnt_fwd             (cnt_fwd),
      .i_undo_idle           (undo_idle),
      .o_truncate_valid      (truncate_valid),
      .o_truncate_depth      (truncate_depth),
      .o_block               (block),
      .o_tracking_lost       (tracking_lost),
      .o_recov_aw_valid      (recov_aw_valid),
      .i_recov_aw_ready      (recov_aw_ready),
      .o_recov_aw            (recov_aw),
      .o_recov_w_valid       (recov_w_valid),
      .i_recov_w_ready       (recov_w_ready),
      .o_recov_w             (recov_w),
      .i_recov_b_valid       (recov_b_valid),
      .o_recov_ar_valid      (recov_ar_valid),
      .i_recov_ar_ready      (recov_ar_ready),
      .o_recov_ar            (recov_ar),
      .i_icpt_ecc_corr       (icpt_ecc_corr),
      .i_icpt_ecc_uncorr     (icpt_ecc_uncorr),
      .i_flt_ecc_corr        (flt_ecc_corr),
      .i_flt_ecc_uncorr      (flt_ecc_uncorr),
      .i_trie_ecc_corr       (trie_ecc_corr),
      .i_trie_ecc_uncorr     (trie_ecc_uncorr),
      .i_cnt_write           (cnt_write),
      .i_cnt_hint            (cnt_hint),
      .i_cnt_hit             (cnt_hit),
      .i_cnt_trie_hit        (cnt_trie_hit),
      .i_cnt_record          (cnt_record),
      .i_dram_guard_hit      (dram_guard_hit),
      .i_dram_guard_client   (dram_guard_client),
      .i_dram_guard_addr     (dram_guard_addr)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int errors = 0;
  int cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  task automatic check(input logic ok, input string what);
    if (!ok) begin
      errors++;
      if (errors < 30) $display("ERROR @%0d: %s", cycle, what);
    end
  endtask

  task automatic step();
    @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Unit models
  // ---------------------------------------------------------------------------
  // Each unit ends its start a fixed time after the pulse that began it,
  // whether or not the engine was stopped in between, as the trie formatter
  // and the committer do
  int trie_left = 0;
  int redo_left = 0;
  int filter_left = 0;
  int n_unit_start = 0;
  int n_redo_start = 0;

  always @(posedge clk) begin
    trie_start_done   <= 1'b0;
    redo_start_done   <= 1'b0;
    if (rst_n) begin
      if (unit_start) begin
        n_unit_start++;
        trie_left   = TRIE_START;
        filter_left = FILTER_START;
      end else begin
        if (trie_left > 0) begin
          trie_left--;
          if (trie_left == 0) trie_start_done <= 1'b1;
        end
        if (filter_left > 0) filter_left--;
      end
      if (redo_start) begin
        n_redo_start++;
        redo_left = REDO_START;
      end else if (redo_left > 0) begin
        redo_left--;
        if (redo_left == 0) redo_start_done <= 1'b1;
      end
    end
    filter_busy <= (filter_left > 0);
  end

  // ---------------------------------------------------------------------------
  // APB driver
  // ---------------------------------------------------------------------------
  logic [31:0] rd;
  logic        err;
  int          access_cycle;

  task automatic apb(input bit wr, input logic [11:0] addr, input logic [31:0] data);
    apb_psel    = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite  = wr;
    apb_paddr   = addr;
    apb_pwdata  = data;
    apb_pstrb   = wr ? 4'hF : 4'h0;
    step();
    apb_penable = 1'b1;
    #1;
    while (!apb_pready) begin
      step();
      #1;
    end
    access_cycle = cycle;
    rd  = apb_prdata;
    err = apb_pslverr;
    step();
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite  = 1'b0;
  endtask

  task automatic wr32(input logic [11:0] addr, input logic [31:0] data);
    apb(1'b1, addr, data);
    check(!err, $sformatf("write 0x%03h got PSLVERR", addr));
  endtask

  task automatic rd32(input logic [11:0] addr);
    apb(1'b0, addr, '0);
    check(!err, $sformatf("read 0x%03h got PSLVERR", addr));
  endtask

  // A layout that passes the programming checks
  task automatic good_layout();
    wr32(12'h080, 32'h0000_0000);
    wr32(12'h084, 32'h1);
    wr32(12'h088, 32'd256);
    wr32(12'h0C0, 32'h0000_0000);
    wr32(12'h0C4, 32'h2);
    wr32(12'h0C8, 32'd16);
    wr32(12'h0D0, 32'h0000_0000);
    wr32(12'h0D4, 32'h3);
    wr32(12'h0D8, 32'd40);
    wr32(12'h0DC, 32'd8);
    wr32(12'h0E0, 32'h0000_2000);
    wr32(12'h0E4, 32'h0040_0000);
    wr32(12'h0E8, 32'd64);
    wr32(12'h0EC, 32'h0200_0000);
    wr32(12'h0F0, 32'd64);
    wr32(12'h0F4, 32'h0100_0000);
    wr32(12'h0F8, 32'd36864);
    wr32(12'h0FC, 32'h0300_0000);
    wr32(12'h028, 32'd2048);
    wr32(12'h02C, 32'd4);
  endtask

  task automatic reset_dut();
    quiesce_ack = '0;
    err_valid = '0;
    err_class = '0;
    apb_psel = '0;
    apb_penable = '0;
    apb_pwrite = '0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    apb_pprot = '0;
    trie_lost = '0;
    slot_ready = '0;
    mark_pend = '0;
    lost_addr = '0;
    trie_idle = 1'b1;
    icpt_idle = 1'b1;
    rs_result = '0;
    rs_gen = '0;
    rs_busy = '0;
    rs_done = '0;
    rs_aw_valid = '0;
    rs_aw = '0;
    rs_w_valid = '0;
    rs_w = '0;
    rs_ev_valid = '0;
    rs_ev = '0;
    start_fail = '0;
    redo_hold_commit = '0;
    redo_hold_job = '0;
    redo_force = '0;
    redo_ev_valid = '0;
    redo_ev = '0;
    redo_irq_commit = '0;
    redo_irq_abort = '0;
    redo_irq_point_lost = '0;
    cnt_commit = '0;
    cnt_redo_abort = '0;
    cnt_ring_bad = '0;
    cnt_copied = '0;
    redo_idle = 1'b1;
    redo_busy = '0;
    redo_status = '0;
    sb_seq = '0;
    redo_gen = '0;
    free_places = '0;
    rb_cross_done = '0;
    recov_r_valid = '0;
    dram_b = '0;
    dram_r = '0;
    mram_guard_hit = '0;
    mram_guard_client = '0;
    mram_guard_addr = '0;
    seg_table = '0;
    seg_count = '0;
    wr_pos = '0;
    next_seq = '0;
    undo_abort = '0;
    undo_discard_error = '0;
    undo_abort_cause = fj_undo_wr_pkg::UABORT_OVERFLOW;
    undo_abort_addr = '0;
    undo_aborted = '0;
    undo_dropped = '0;
    cnt_fwd = '0;
    undo_idle = 1'b1;
    recov_aw_ready = 1'b1;
    recov_w_ready = 1'b1;
    recov_b_valid = '0;
    recov_ar_ready = 1'b1;
    icpt_ecc_corr = '0;
    icpt_ecc_uncorr = '0;
    flt_ecc_corr = '0;
    flt_ecc_uncorr = '0;
    trie_ecc_corr = '0;
    trie_ecc_uncorr = '0;
    cnt_write = '0;
    cnt_hint = '0;
    cnt_hit = '0;
    cnt_trie_hit = '0;
    cnt_record = '0;
    dram_guard_hit = '0;
    dram_guard_client = '0;
    dram_guard_addr = '0;
    rst_n = 1'b0;
    repeat (3) step();
    rst_n = 1'b1;
    // The log RAM clears itself first
    repeat (70) step();
  endtask

  // ---------------------------------------------------------------------------
  // Stop during a start
  // ---------------------------------------------------------------------------
  // CTRL.ENABLE = 0 written while the units still start is refused with BUSY,
  // and the start runs on with its own units. A stop after the start turns
  // the redo cluster off.
  task automatic test_stop_in_start();
    int stop_cycle;
    int redo_on_after;
    epoch_t epoch_start;

    reset_dut();
    good_layout();
    epoch_start = epoch;
    wr32(12'h008, 32'h1);
    while (n_unit_start == 0 && cycle < WATCHDOG) step();
    check(n_redo_start == 1, "no committer start with the unit start");
    repeat (20) step();
    check(redo_on, "redo cluster off during the start");
    rd32(12'h010);
    check(rd[1:0] == 2'b10, $sformatf("STATUS 0x%08h during the start", rd));

    wr32(12'h008, 32'h0);
    rd32(12'h014);
    check(rd[7:0] == 8'd12, $sformatf("stop during the start: PROG_ERR %0d, expected BUSY", rd[7:0]));
    rd32(12'h008);
    check(rd[0], "CTRL.ENABLE cleared by a stop during the start");
    while (trie_left > 0 || redo_left > 0 || filter_busy) begin
      check(redo_on, "redo cluster off during the start after the refused stop");
      step();
    end
    repeat (4) step();
    rd32(12'h010);
    check(rd[1:0] == 2'b01, $sformatf("STATUS 0x%08h after the start", rd));
    rd32(12'h020);
    check(rd[IRQ_START_DONE], "no START_DONE after the refused stop");
    check(epoch != epoch_start, "interval number not moved by the start");
    check(n_unit_start == 1 && n_redo_start == 1, "second start pulse");
    check(redo_on, "redo cluster off while enabled");

    // A stop after the start is taken
    wr32(12'h008, 32'h0);
    stop_cycle = access_cycle;
    redo_on_after = -1;
    repeat (20) begin
      if (redo_on && cycle >= stop_cycle + 2 && redo_on_after < 0) redo_on_after = cycle - stop_cycle;
      step();
    end
    check(redo_on_after < 0, $sformatf("redo cluster on %0d cycles after the stop", redo_on_after));
    rd32(12'h010);
    check(rd[1:0] == 2'b00, $sformatf("STATUS 0x%08h after the stop", rd));
    $display("stop in a start: refused with BUSY, start done, later stop taken");
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    rst_n = 1'b0;
    test_stop_in_start();
    if (errors == 0) $display("PASS tb_ctl, %0d cycles", cycle);
    else $display("FAIL tb_ctl: %0d errors", errors);
    $finish;
  end

endmodule
