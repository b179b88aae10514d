// =============================================================================
// tb_regs.sv : unit testbench for the register block
// =============================================================================

module tb_regs;

  import fj_cpr_pkg::*;
  import fj_regs_pkg::*;

  parameter bit REDO_EN = 1'b1;
  parameter bit CONSOLIDATOR_EN = 1'b1;

  // The consolidation ratios are checked only where a consolidator is built
  localparam bit CONSOL_CHECKED = REDO_EN && CONSOLIDATOR_EN;

  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned N_EV = 3;
  localparam int unsigned COUNTERS = 16;
  localparam int unsigned IRQ_BITS = 18;

  // Check sequencer length: one cycle to sample the quiesce, one a region,
  // one for the metadata slot and one a range pair, plus the same three
  // cycles of result margin that the datasheet allows for 21 pairs
  localparam int unsigned DRAM_RANGES = 6;
  localparam int unsigned MRAM_RANGES = 6;
  localparam int unsigned PAIRS = DRAM_RANGES * (DRAM_RANGES - 1) / 2 +
      MRAM_RANGES * (MRAM_RANGES - 1) / 2;
  localparam int unsigned CHECK_CYCLES = 1 + 4 + 1 + PAIRS + 3;

  logic clk;
  logic rst_n;
  int   errors;
  int   cycle;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL: watchdog after %0d cycles", cycle);
      $fatal(1);
    end
  end

  task automatic check(input logic ok, input string what);
    if (!ok) begin
      errors++;
      if (errors < 40) $display("ERROR @%0d: %s", cycle, what);
    end
  endtask

  task automatic step();
    @(negedge clk);
  endtask

  // ===========================================================================
  // DUT
  // ===========================================================================
  logic                        psel;
  logic                        penable;
  logic                        pwrite;
  logic     [            11:0] paddr;
  logic     [            31:0] pwdata;
  logic     [             3:0] pstrb;
  logic                        pready;
  logic     [            31:0] prdata;
  logic                        pslverr;
  logic                        irq;
  cfg_t                        cfg;
  logic                        enable;
  logic                        start;
  logic                        start_done;
  logic                        start_fail;
  logic                        sw_ckpt;
  logic                        sw_rollback;
  logic     [             3:0] sw_depth;
  logic                        unfreeze;
  policy_t  [ ERR_CLASSES-1:0] policy;
  logic     [   ERR_LINES-1:0] err_mask;
  logic                        scrub_tick;
  logic                        quiescing;
  logic                        quiesce_req;
  logic                        quiesce_ack;
  logic                        rollback;
  logic                        recov_busy;
  logic                        sw_held_r;
  logic                        hold_model;
  logic                        frozen;
  logic                        tracking_lost;
  logic                        aborted;
  logic     [             3:0] retained;
  epoch_t                      epoch;
  logic     [        N_EV-1:0] ev_valid;
  log_ent_t [        N_EV-1:0] ev;
  log_ent_t                    ev_u          [N_EV];
  logic     [NUM_COUNTERS-1:0] cnt;
  logic     [       IRQ_W-1:0] irq_set;
  logic     [            15:0] redo_status;
  logic     [            63:0] sb_seq;
  logic     [            31:0] redo_gen;
  logic     [            31:0] free_places;
  logic                        redo_busy;
  logic                        sw_restore;
  logic     [             3:0] sw_position;
  logic                        start_restore;
  logic                        restore;
  rs_result_t                  rs_result;

  for (genvar k = 0; k < N_EV; k++) begin : g_ev
    assign ev[k] = ev_u[k];
  end

  fj_regs #(
      .REDO_EN        (REDO_EN),
      .CONSOLIDATOR_EN(CONSOLIDATOR_EN),
      .N_EV           (N_EV)
  ) u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_apb_psel     (psel),
      .i_apb_penable  (penable),
      .i_apb_pwrite   (pwrite),
      .i_apb_paddr    (paddr),
      .i_apb_pwdata   (pwdata),
      .i_apb_pstrb    (pstrb),
      .i_apb_pprot    (3'b000),
      .o_apb_pready   (pready),
      .o_apb_prdata   (prdata),
      .o_apb_pslverr  (pslverr),
      .o_irq          (irq),
      .o_cfg          (cfg),
      .o_enable       (enable),
      .o_start        (start),
      .i_start_done   (start_done),
      .i_start_fail   (start_fail),
      .o_sw_ckpt      (sw_ckpt),
      .o_sw_rollback  (sw_rollback),
      .o_sw_depth     (sw_depth),
      .o_unfreeze     (unfreeze),
      .o_policy       (policy),
      .o_err_mask     (err_mask),
      .o_scrub_tick   (scrub_tick),
      .i_quiescing    (quiescing),
      .i_quiesce_req  (quiesce_req),
      .i_quiesce_ack  (quiesce_ack),
      .i_rollback     (rollback),
      .i_recov_busy   (recov_busy),
      .i_frozen       (frozen),
      .i_tracking_lost(tracking_lost),
      .i_aborted      (aborted),
      .i_retained     (retained),
      .i_epoch        (epoch),
      .i_ev_valid     (ev_valid),
      .i_ev           (ev),
      .i_cnt          (cnt),
      .i_irq_set      (irq_set),
      .i_redo_status  (redo_status),
      .i_sb_seq       (sb_seq),
      .i_redo_gen     (redo_gen),
      .i_free_places  (free_places),
      .i_redo_busy    (redo_busy),
      .o_sw_restore   (sw_restore),
      .o_sw_position  (sw_position),
      .o_start_restore(start_restore),
      .i_restore      (restore),
      .i_rs_result    (rs_result)
  );

  // Where enabled, the sequencer model holds an accepted rollback or restore
  // from the cycle after its pulse
  always @(posedge clk) sw_held_r <= rst_n && (sw_rollback || sw_restore || sw_held_r);
  assign recov_busy = rollback || (hold_model && sw_held_r);

  // ===========================================================================
  // Pulse monitors
  // ===========================================================================
  int n_start;
  int n_ckpt;
  int n_rollback;
  int n_unfreeze;
  int n_scrub;
  int last_depth;
  int n_restore;
  int last_position;
  int restore_start_cycles;

  always @(posedge clk) begin
    if (start) n_start++;
    if (sw_ckpt) n_ckpt++;
    if (sw_rollback) begin
      n_rollback++;
      last_depth = int'(sw_depth);
    end
    if (unfreeze) n_unfreeze++;
    if (sw_restore) begin
      n_restore++;
      last_position = int'(sw_position);
    end
    if (start_restore) restore_start_cycles++;
    if (scrub_tick) n_scrub++;
  end

  task automatic clear_pulses();
    n_start    = 0;
    n_ckpt     = 0;
    n_rollback = 0;
    n_unfreeze = 0;
    n_scrub    = 0;
    n_restore  = 0;
    restore_start_cycles = 0;
  endtask

  // ===========================================================================
  // APB driver
  // ===========================================================================
  logic [31:0] rd;
  logic        err;
  int          waits;

  task automatic apb(input bit wr, input logic [11:0] addr, input logic [31:0] data,
                     input logic [3:0] strb);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = wr;
    paddr   = addr;
    pwdata  = data;
    pstrb   = strb;
    step();
    penable = 1'b1;
    waits   = 0;
    #1;
    while (!pready) begin
      waits++;
      step();
      #1;
      if (waits > 4) break;
    end
    rd  = prdata;
    err = pslverr;
    step();
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
  endtask

  task automatic wr32(input logic [11:0] addr, input logic [31:0] data);
    apb(1'b1, addr, data, 4'hF);
    check(!err, $sformatf("write 0x%03h got PSLVERR", addr));
    check(waits == 0, $sformatf("write 0x%03h took a wait state", addr));
  endtask

  function automatic logic [31:0] rd32_value();
    return rd;
  endfunction

  task automatic rd32(input logic [11:0] addr);
    apb(1'b0, addr, '0, 4'h0);
    check(!err, $sformatf("read 0x%03h got PSLVERR", addr));
  endtask

  task automatic expect_rd(input logic [11:0] addr, input logic [31:0] value, input string what);
    rd32(addr);
    check(rd == value, $sformatf("%s: 0x%03h reads 0x%08h, expected 0x%08h", what, addr, rd, value
          ));
  endtask

  // ===========================================================================
  // Register table of the block, written out independently of the package
  // ===========================================================================
  localparam int unsigned NREG = 72;
  logic [11:0] t_addr [NREG];
  logic [31:0] t_reset[NREG];
  logic [31:0] t_mask [NREG];  // writable bits, zero for RO/WO
  bit          t_star [NREG];

  task automatic add_reg(inout int n, input logic [11:0] addr, input logic [31:0] reset,
                         input logic [31:0] mask, input bit star);
    t_addr[n]  = addr;
    t_reset[n] = reset;
    t_mask[n]  = mask;
    t_star[n]  = star;
    n++;
  endtask

  task automatic build_table();
    int n;
    n = 0;
    add_reg(n, 12'h000, 32'h464A_4350, 0, 0);
    add_reg(n, 12'h004, {4'h0, 4'd8, 4'h0, 4'd4, 8'd1, 6'd0, CONSOLIDATOR_EN, REDO_EN}, 0, 0);
    add_reg(n, 12'h010, 0, 0, 0);
    add_reg(n, 12'h014, 0, 0, 0);
    add_reg(n, 12'h018, 0, 0, 0);
    add_reg(n, 12'h01C, 0, 0, 0);
    add_reg(n, 12'h020, 0, 0, 0);
    add_reg(n, 12'h024, 0, 32'h0003_FFFF, 0);
    add_reg(n, 12'h028, 32'd960000, 32'hFFFF_FFFF, 1);
    add_reg(n, 12'h02C, 32'd100, 32'h7F, 1);
    add_reg(n, 12'h030, 32'd65536, 32'hFFFF_FFFF, 0);
    add_reg(n, 12'h034, 32'd1024, 32'hFFFF_FFFF, 0);
    add_reg(n, 12'h03C, 32'h0000_0202, 32'hFFFF, 1);
    add_reg(n, 12'h040, 32'h1, 32'h0F07, 0);
    add_reg(n, 12'h044, 32'h1, 32'h0F07, 0);
    add_reg(n, 12'h048, 32'h1, 32'h0F07, 0);
    add_reg(n, 12'h04C, 32'h4, 32'h0F07, 0);
    add_reg(n, 12'h050, 32'hFFFF, 32'hFFFF, 0);
    add_reg(n, 12'h060, 0, 0, 0);
    add_reg(n, 12'h064, 0, 32'h3F, 0);
    for (int r = 0; r < 4; r++) begin
      add_reg(n, 12'h080 + 12'(16 * r), 0, 32'hFFFF_FFFF, 1);
      add_reg(n, 12'h084 + 12'(16 * r), 0, 32'hF, 1);
      add_reg(n, 12'h088 + 12'(16 * r), 0, 32'hFF_FFFF, 1);
    end
    add_reg(n, 12'h0C0, 0, 32'hFFFF_FFFF, 1);
    add_reg(n, 12'h0C4, 0, 32'hF, 1);
    add_reg(n, 12'h0C8, 0, 32'hFF_FFFF, 1);
    add_reg(n, 12'h0D0, 0, 32'hFFFF_FFFF, 1);
    add_reg(n, 12'h0D4, 0, 32'hF, 1);
    add_reg(n, 12'h0D8, 0, 32'hFF_FFFF, 1);
    add_reg(n, 12'h0DC, 0, 32'hFF_FFFF, 1);
    add_reg(n, 12'h0E0, 0, 32'h3FFF_FFFF, 1);
    add_reg(n, 12'h0E4, 0, 32'h3FFF_FFFF, 1);
    add_reg(n, 12'h0E8, 0, 32'h3_FFFF, 1);
    add_reg(n, 12'h0EC, 0, 32'h3FFF_FFFF, 1);
    add_reg(n, 12'h0F0, 0, 32'h3_FFFF, 1);
    add_reg(n, 12'h0F4, 0, 32'h3FFF_FFFF, 1);
    add_reg(n, 12'h0F8, 0, 32'hFF_FFFF, 1);
    add_reg(n, 12'h0FC, 0, 32'h3FFF_FFFF, 1);
    for (int c = 0; c < COUNTERS; c++) add_reg(n, 12'h100 + 12'(4 * c), 0, 0, 0);
    for (int k = 0; k < 5; k++) add_reg(n, 12'h140 + 12'(4 * k), 0, 0, 0);
    for (int k = 0; k < 3; k++) add_reg(n, 12'h160 + 12'(4 * k), 0, 0, 0);
    add_reg(n, 12'h008, 0, 0, 0);
    check(n == NREG, $sformatf("register table holds %0d entries", n));
  endtask

  // ===========================================================================
  // Helpers
  // ===========================================================================
  task automatic reset_dut();
    psel          = 1'b0;
    penable       = 1'b0;
    pwrite        = 1'b0;
    paddr         = '0;
    pwdata        = '0;
    pstrb         = '0;
    start_done    = 1'b0;
    start_fail    = 1'b0;
    quiescing     = 1'b0;
    quiesce_req   = 1'b0;
    quiesce_ack   = 1'b0;
    rollback      = 1'b0;
    frozen        = 1'b0;
    hold_model    = 1'b0;
    tracking_lost = 1'b0;
    aborted       = 1'b0;
    retained      = '0;
    epoch         = '0;
    ev_valid      = '0;
    for (int k = 0; k < N_EV; k++) ev_u[k] = '0;
    cnt         = '0;
    irq_set     = '0;
    redo_status = '0;
    sb_seq      = '0;
    redo_gen    = '0;
    free_places = '0;
    redo_busy = 1'b0;
    restore     = 1'b0;
    rs_result   = '0;
    rst_n       = 1'b0;
    repeat (3) step();
    rst_n = 1'b1;
    // The log RAM clears itself first
    repeat (70) step();
    clear_pulses();
  endtask

  // ===========================================================================
  // MRAM layout that passes, with 256 protected pages
  // ===========================================================================
  localparam int unsigned PROT_LINES = 256 * 64;
  localparam logic [31:0] MRAM_TOP = 32'h4000_0000;
  localparam logic [31:0] IMAGE_BASE = 32'h0000_2000;
  localparam logic [31:0] ARENA_BASE = 32'h0040_0000;
  localparam int unsigned ARENA_PAGES = 64;
  localparam logic [31:0] POOL_BASE = 32'h0100_0000;
  localparam int unsigned POOL_LINES = 36864;
  localparam logic [31:0] FREE_RING_BASE = 32'h0200_0000;
  localparam int unsigned FREE_RING_PAGES = 64;
  localparam logic [31:0] TAG_BASE = 32'h0300_0000;

  localparam logic [31:0] IMAGE_BYTES = 32'(2 * PROT_LINES * 64);
  localparam logic [31:0] ARENA_BYTES = 32'(8 * ARENA_PAGES * 4096);
  localparam logic [31:0] POOL_BYTES = 32'(POOL_LINES * 64);
  localparam logic [31:0] FREE_RING_BYTES = 32'(FREE_RING_PAGES * 4096);
  localparam logic [31:0] TAG_BYTES = 32'((POOL_LINES + 2 * PROT_LINES) * 16);

  task automatic good_mram();
    wr32(12'h0E0, IMAGE_BASE);
    wr32(12'h0E4, ARENA_BASE);
    wr32(12'h0E8, 32'(ARENA_PAGES));
    wr32(12'h0EC, FREE_RING_BASE);
    wr32(12'h0F0, 32'(FREE_RING_PAGES));
    wr32(12'h0F4, POOL_BASE);
    wr32(12'h0F8, 32'(POOL_LINES));
    wr32(12'h0FC, TAG_BASE);
  endtask

  // A layout that passes every check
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
    good_mram();
    wr32(12'h028, 32'd2048);
    wr32(12'h02C, 32'd4);
  endtask

  // Start and wait for the check result; returns PROG_ERR
  task automatic try_start(output logic [7:0] code);
    int n;
    wr32(12'h014, 32'h0);
    wr32(12'h008, 32'h1);
    n = 0;
    while (n_start == 0 && u_dut.u_cmd.en_state_r == 2'd1 && n < 200) begin
      step();
      n++;
    end
    check(n <= CHECK_CYCLES, $sformatf("programming checks took %0d cycles", n));
    repeat (2) step();
    rd32(12'h014);
    code = rd[7:0];
  endtask

  // Log entry readback
  logic [31:0] le[4];

  task automatic read_entry(input int index);
    wr32(12'h064, 32'(index));
    for (int k = 0; k < 4; k++) begin
      apb(1'b0, 12'h068 + 12'(4 * k), '0, 4'h0);
      check(!err, "ERRLOG_DATA read got PSLVERR");
      check(waits == 1, $sformatf("ERRLOG_DATA%0d took %0d wait states", k, waits));
      le[k] = rd;
    end
  endtask

  // Newest entry (the one just before NEXT)
  task automatic read_newest(input int back);
    int next;
    rd32(12'h060);
    next = int'(rd[13:8]);
    read_entry((next - 1 - back) & 63);
  endtask

  task automatic expect_prog_err_case(input logic [7:0] want, input string what);
    logic [7:0] code;
    wr32(12'h020, 32'h3_FFFF);
    clear_pulses();
    try_start(code);
    check(code == want, $sformatf("%s: PROG_ERR %0d, expected %0d", what, code, want));
    if (want != 0) begin
      check(n_start == 0, {what, ": started anyway"});
      expect_rd(12'h008, 32'h0, {what, ": CTRL.ENABLE"});
      rd32(12'h020);
      check(rd[6], {what, ": no PROG_ERR interrupt"});
      repeat (4) step();
      read_newest(0);
      check(le[0][7:0] == 8'h0E && le[0][31:16] == 16'(want), {what, ": no PROG_ERR log entry"});
    end else begin
      check(n_start == 1, {what, ": no start pulse"});
      expect_rd(12'h008, 32'h1, {what, ": CTRL.ENABLE"});
      expect_rd(12'h010, 32'h2, {what, ": STATUS.STARTING"});
    end
  endtask

  // A stop during the start is refused with BUSY, so the start is completed
  // before the stop
  task automatic stop_engine();
    rd32(12'h010);
    if (rd[1]) begin
      wr32(12'h008, 32'h0);
      rd32(12'h014);
      check(rd[7:0] == 8'd12, $sformatf("stop during the start: PROG_ERR %0d, expected BUSY", rd[7:0]));
      expect_rd(12'h008, 32'h1, "CTRL.ENABLE after the stop refused in the start");
      start_done = 1'b1;
      step();
      start_done = 1'b0;
      step();
    end
    wr32(12'h008, 32'h0);
    wr32(12'h014, 32'h0);
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================
  task automatic test_reset_values();
    for (int i = 0; i < NREG; i++) begin
      apb(1'b0, t_addr[i], '0, 4'h0);
      check(!err, $sformatf("reset read 0x%03h got PSLVERR", t_addr[i]));
      check(waits == 0, $sformatf("read 0x%03h took a wait state", t_addr[i]));
      check(rd == t_reset[i], $sformatf(
            "reset 0x%03h = 0x%08h, expected 0x%08h", t_addr[i], rd, t_reset[i]));
    end
  endtask

  task automatic test_rw();
    logic [31:0] v;
    for (int i = 0; i < NREG; i++) begin
      if (t_addr[i] == 12'h008 || t_addr[i] == 12'h014 || t_addr[i] == 12'h020) continue;
      v = 32'hA5C3_5A3C ^ 32'(i * 32'h0101_0101);
      wr32(t_addr[i], v);
      expect_rd(t_addr[i], (t_mask[i] == 0) ? t_reset[i] : (v & t_mask[i]), "full write");
      // Byte lanes: only lane 1 changes
      if (t_mask[i] != 0) begin
        apb(1'b1, t_addr[i], 32'hFFFF_FFFF, 4'b0010);
        expect_rd(t_addr[i], ((v & ~32'h0000_FF00) | 32'h0000_FF00) & t_mask[i], "lane write");
      end
    end
    // Back to reset values for the tests that follow
    for (int i = 0; i < NREG; i++) begin
      if (t_mask[i] != 0) wr32(t_addr[i], t_reset[i]);
    end
    // o_cfg and o_policy follow the registers
    wr32(12'h090, 32'h4567_8000);
    wr32(12'h094, 32'hB);
    wr32(12'h098, 32'h12_3456);
    check(cfg.region[1].base == 24'hB4_5678 && cfg.region[1].pages == 24'h12_3456,
          "region 1 on o_cfg");
    wr32(12'h0C0, 32'h7000_0000);
    wr32(12'h0C4, 32'h3);
    check(cfg.ring_base == 24'h37_0000, "ring base on o_cfg");
    wr32(12'h044, 32'h0000_0302);
    check(policy[1].action == ACT_UNDO && policy[1].depth == 4'd3, "policy 1 on o_policy");
    wr32(12'h050, 32'h0000_1234);
    check(err_mask == 16'h1234, "error mask output");
    wr32(12'h050, 32'h0000_FFFF);
    wr32(12'h044, 32'h1);
  endtask

  task automatic test_unmapped();
    logic [11:0] bad[14];
    bad = '{
        12'h038,
        12'h054,
        12'h058,
        12'h05C,
        12'h07C,
        12'h08C,
        12'h0BC,
        12'h0CC,
        12'h154,
        12'h15C,
        12'h200,
        12'hFFC,
        12'h001,
        12'h102
    };
    for (int i = 0; i < 14; i++) begin
      apb(1'b0, bad[i], '0, 4'h0);
      check(err && rd == 0, $sformatf("read of unmapped 0x%03h", bad[i]));
      apb(1'b1, bad[i], 32'hFFFF_FFFF, 4'hF);
      check(err, $sformatf("write of unmapped 0x%03h", bad[i]));
    end
    // Write-only registers read zero without error, RO writes are ignored
    expect_rd(12'h00C, 32'h0, "CMD read");
    expect_rd(12'h078, 32'h0, "ERRLOG_CLEAR read");
    wr32(12'h000, 32'h0);
    expect_rd(12'h000, 32'h464A_4350, "ID after a write");
  endtask

  task automatic test_status_inputs();
    quiescing   = 1'b1;
    frozen      = 1'b1;
    aborted     = 1'b1;
    retained    = 4'd5;
    epoch.gin   = 32'hDEAD_BEEF;
    epoch.gen   = 16'h1234;
    epoch.stamp = 7'h55;
    step();
    expect_rd(12'h010, 32'h0055_0554, "STATUS from inputs");
    expect_rd(12'h018, 32'hDEAD_BEEF, "GIN");
    expect_rd(12'h01C, 32'h0000_1234, "GEN");
    rollback      = 1'b1;
    tracking_lost = 1'b1;
    frozen        = 1'b0;
    step();
    expect_rd(12'h010, 32'h0055_056C, "STATUS from inputs 2");
    reset_dut();
  endtask

  // One MRAM register changed from the good layout, then put back
  task automatic mram_case(input logic [11:0] addr, input logic [31:0] value,
                           input logic [31:0] restore, input logic [7:0] want, input string what);
    wr32(addr, value);
    expect_prog_err_case(REDO_EN ? want : 8'd0, what);
    stop_engine();
    wr32(addr, restore);
  endtask

  task automatic test_mram_checks();
    // Bases with bits [11:0] set
    mram_case(12'h0E0, IMAGE_BASE | 32'h800, IMAGE_BASE, 8'd15, "image base bit 11");
    mram_case(12'h0E4, ARENA_BASE | 32'h400, ARENA_BASE, 8'd15, "arena base bit 10");
    mram_case(12'h0EC, FREE_RING_BASE | 32'h1, FREE_RING_BASE, 8'd15, "free ring base bit 0");
    mram_case(12'h0F4, POOL_BASE | 32'h40, POOL_BASE, 8'd15, "pool base bit 6");
    mram_case(12'h0FC, TAG_BASE | 32'h100, TAG_BASE, 8'd15, "tag base bit 8");
    expect_prog_err_case(8'd0, "aligned MRAM bases");
    stop_engine();

    // Neighbouring areas one page into each other, then touching
    mram_case(12'h0E0, 32'h0000_1000, IMAGE_BASE, 8'd15, "image on the superblocks");
    mram_case(12'h0E0, 32'h0000_2000, IMAGE_BASE, 8'd0, "image after the superblocks");
    mram_case(12'h0FC, 32'h0000_0000, TAG_BASE, 8'd15, "tags on the superblocks");
    mram_case(12'h0E4, IMAGE_BASE + IMAGE_BYTES - 32'h1000, ARENA_BASE, 8'd15,
              "arenas on the second image");
    mram_case(12'h0E4, IMAGE_BASE + IMAGE_BYTES, ARENA_BASE, 8'd0, "arenas after both images");
    mram_case(12'h0F4, ARENA_BASE + ARENA_BYTES - 32'h1000, POOL_BASE, 8'd15,
              "pool on the eighth arena");
    mram_case(12'h0F4, ARENA_BASE + ARENA_BYTES, POOL_BASE, 8'd0, "pool after the arenas");
    mram_case(12'h0EC, POOL_BASE + POOL_BYTES - 32'h1000, FREE_RING_BASE, 8'd15,
              "free ring on the pool");
    mram_case(12'h0EC, POOL_BASE + POOL_BYTES, FREE_RING_BASE, 8'd0, "free ring after the pool");
    mram_case(12'h0FC, FREE_RING_BASE + FREE_RING_BYTES - 32'h1000, TAG_BASE, 8'd15,
              "tags on the free ring");
    mram_case(12'h0FC, FREE_RING_BASE + FREE_RING_BYTES, TAG_BASE, 8'd0,
              "tags after the free ring");
    // The tag array covers the pool lines and both images
    mram_case(12'h0F4, TAG_BASE + TAG_BYTES - 32'h1000, POOL_BASE, 8'd15, "pool on the tags");
    mram_case(12'h0F4, TAG_BASE + TAG_BYTES, POOL_BASE, 8'd0, "pool after the tags");

    // Each area ending one page past the top, then exactly at it
    mram_case(12'h0E0, MRAM_TOP - IMAGE_BYTES + 32'h1000, IMAGE_BASE, 8'd15, "images past the top");
    mram_case(12'h0E0, MRAM_TOP - IMAGE_BYTES, IMAGE_BASE, 8'd0, "images at the top");
    mram_case(12'h0E4, MRAM_TOP - ARENA_BYTES + 32'h1000, ARENA_BASE, 8'd15, "arenas past the top");
    mram_case(12'h0E4, MRAM_TOP - ARENA_BYTES, ARENA_BASE, 8'd0, "arenas at the top");
    mram_case(12'h0EC, MRAM_TOP - FREE_RING_BYTES + 32'h1000, FREE_RING_BASE, 8'd15,
              "free ring past the top");
    mram_case(12'h0EC, MRAM_TOP - FREE_RING_BYTES, FREE_RING_BASE, 8'd0, "free ring at the top");
    mram_case(12'h0F4, MRAM_TOP - POOL_BYTES + 32'h1000, POOL_BASE, 8'd15, "pool past the top");
    mram_case(12'h0F4, MRAM_TOP - POOL_BYTES, POOL_BASE, 8'd0, "pool at the top");
    mram_case(12'h0FC, MRAM_TOP - TAG_BYTES + 32'h1000, TAG_BASE, 8'd15, "tags past the top");
    mram_case(12'h0FC, MRAM_TOP - TAG_BYTES, TAG_BASE, 8'd0, "tags at the top");

    // Pool of 2P + 1 lines
    mram_case(12'h0F8, 32'(2 * PROT_LINES), 32'(POOL_LINES), 8'd10, "pool of 2P lines");
    mram_case(12'h0F8, 32'(2 * PROT_LINES + 1), 32'(POOL_LINES), 8'd0, "pool of 2P + 1 lines");

    // Arena of META_SLOT_PAGES + ceil(N / 256) pages. 40 pages and 8 nodes
    // give N = 312, 65 and 8 give N = 512, 65 and 7 give N = 513.
    mram_case(12'h0E8, 32'd41, 32'(ARENA_PAGES), 8'd10, "arena of 41 pages for 40 + 2");
    mram_case(12'h0E8, 32'd42, 32'(ARENA_PAGES), 8'd0, "arena of 42 pages for 40 + 2");
    wr32(12'h0D8, 32'd65);
    mram_case(12'h0E8, 32'd66, 32'(ARENA_PAGES), 8'd10, "arena of 66 pages for N = 512");
    mram_case(12'h0E8, 32'd67, 32'(ARENA_PAGES), 8'd0, "arena of 67 pages for N = 512");
    wr32(12'h0DC, 32'd7);
    mram_case(12'h0E8, 32'd67, 32'(ARENA_PAGES), 8'd10, "arena of 67 pages for N = 513");
    mram_case(12'h0E8, 32'd68, 32'(ARENA_PAGES), 8'd0, "arena of 68 pages for N = 513");
    wr32(12'h0D8, 32'd40);
    wr32(12'h0DC, 32'd8);

    // Ring of 960 places a page against MRAM_POOL_LINES + P
    wr32(12'h0F0, 32'd56);
    mram_case(12'h0F8, 32'(56 * 960 - PROT_LINES + 1), 32'(POOL_LINES), 8'd10,
              "free ring one place short");
    mram_case(12'h0F8, 32'(56 * 960 - PROT_LINES), 32'(POOL_LINES), 8'd0,
              "free ring just large enough");
    mram_case(12'h0F0, 32'd55, 32'(FREE_RING_PAGES), 8'd10, "free ring of 55 pages");

    // Order: depth before layout, layout before size
    wr32(12'h0F8, 32'(2 * PROT_LINES));
    wr32(12'h0E4, ARENA_BASE | 32'h8);
    expect_prog_err_case(REDO_EN ? 8'd15 : 8'd0, "layout before size");
    stop_engine();
    wr32(12'h044, 32'h0000_0002);
    expect_prog_err_case(8'd7, "depth before layout");
    wr32(12'h044, 32'h0000_0402);
    wr32(12'h0F8, 32'(POOL_LINES));
    wr32(12'h0E4, ARENA_BASE);
  endtask

  task automatic test_checks();
    good_layout();
    // Each code by a directed case, restoring the layout in between
    quiesce_req = 1'b1;
    expect_prog_err_case(8'd8, "quiesce request high");
    quiesce_req = 1'b0;
    quiesce_ack = 1'b1;
    expect_prog_err_case(8'd8, "quiesce acknowledge high");
    quiesce_ack = 1'b0;

    wr32(12'h088, 32'd0);
    expect_prog_err_case(8'd11, "no region");
    wr32(12'h088, 32'd256);

    wr32(12'h080, 32'h0000_0800);
    expect_prog_err_case(8'd2, "unaligned region");
    wr32(12'h080, 32'h0);
    wr32(12'h0D0, 32'h0000_0010);
    expect_prog_err_case(8'd2, "unaligned metadata");
    wr32(12'h0D0, 32'h0);
    // An unused region's base is not checked
    wr32(12'h090, 32'h0000_0123);
    wr32(12'h0C0, 32'h0000_0004);
    expect_prog_err_case(8'd2, "unaligned ring");
    wr32(12'h0C0, 32'h0);

    wr32(12'h0C4, 32'h1);
    wr32(12'h0C0, 32'h000F_F000);
    expect_prog_err_case(8'd1, "ring overlapping a region");
    wr32(12'h0C0, 32'h0010_0000);
    expect_prog_err_case(8'd0, "ring just after the region");
    stop_engine();
    wr32(12'h0C4, 32'h2);
    wr32(12'h0C0, 32'h0);
    // Keep the protected total at 256 pages so that only the top is wrong
    wr32(12'h088, 32'd255);
    wr32(12'h0DC, 32'd16);
    wr32(12'h0A0, 32'hFFFF_F000);
    wr32(12'h0A4, 32'hF);
    wr32(12'h0A8, 32'd2);
    expect_prog_err_case(8'd1, "region past the top");
    wr32(12'h0A8, 32'd1);
    expect_prog_err_case(8'd0, "region at the top");
    stop_engine();
    wr32(12'h0A8, 32'd0);
    wr32(12'h088, 32'd256);
    wr32(12'h0DC, 32'd8);
    wr32(12'h0D4, 32'h2);
    wr32(12'h0D0, 32'h0000_0000);
    expect_prog_err_case(8'd1, "metadata on the ring");
    wr32(12'h0D0, 32'h0001_0000);
    expect_prog_err_case(8'd0, "metadata after the ring");
    stop_engine();
    wr32(12'h0D4, 32'h3);
    wr32(12'h0D0, 32'h0);

    wr32(12'h0C8, 32'd15);
    expect_prog_err_case(8'd4, "ring of 15 pages");
    wr32(12'h0C8, 32'd16);

    // 256 pages need 5 interior nodes and 257 leaves
    wr32(12'h0DC, 32'd4);
    expect_prog_err_case(8'd3, "too few interior nodes");
    wr32(12'h0DC, 32'd8);
    wr32(12'h0D8, 32'd34);
    expect_prog_err_case(8'd3, "too few leaves");
    wr32(12'h0D8, 32'd35);
    expect_prog_err_case(8'd0, "leaves just enough");
    stop_engine();
    wr32(12'h0D8, 32'd1);
    wr32(12'h0DC, 32'd5);
    expect_prog_err_case(8'd3, "interior nodes fill the slot");
    wr32(12'h0D8, 32'd40);
    wr32(12'h0DC, 32'd8);

    wr32(12'h028, 32'd1023);
    expect_prog_err_case(8'd5, "period 1023");
    wr32(12'h028, 32'd1024);

    wr32(12'h02C, 32'd0);
    expect_prog_err_case(8'd6, "ratio 0");
    wr32(12'h02C, 32'd4);

    // Seconds per minute and minutes per hour, 1 to 255
    wr32(12'h03C, 32'h0000_0200);
    expect_prog_err_case(CONSOL_CHECKED ? 8'd6 : 8'd0, "minute ratio 0");
    stop_engine();
    wr32(12'h03C, 32'h0000_0002);
    expect_prog_err_case(CONSOL_CHECKED ? 8'd6 : 8'd0, "hour ratio 0");
    stop_engine();
    wr32(12'h03C, 32'h0000_0000);
    wr32(12'h028, 32'd1023);
    expect_prog_err_case(8'd5, "period before the consolidation ratios");
    wr32(12'h028, 32'd1024);
    wr32(12'h03C, 32'hFFFF_0000);
    wr32(12'h044, 32'h0000_0002);
    expect_prog_err_case(CONSOL_CHECKED ? 8'd6 : 8'd7, "consolidation ratios before depth");
    wr32(12'h044, 32'h0000_0001);
    wr32(12'h03C, 32'h0000_0101);
    expect_prog_err_case(8'd0, "ratios of 1");
    stop_engine();
    wr32(12'h03C, 32'hFFFF_FFFF);
    expect_prog_err_case(8'd0, "ratios of 255");
    stop_engine();
    expect_rd(12'h03C, 32'h0000_FFFF, "reserved bits of CONSOL_RATIO");
    check(cfg.minute_ratio == 8'd255 && cfg.hour_ratio == 8'd255, "ratios on o_cfg");
    wr32(12'h03C, 32'h0000_0302);
    check(cfg.minute_ratio == 8'd2 && cfg.hour_ratio == 8'd3, "ratio fields on o_cfg");

    wr32(12'h044, 32'h0000_0002);
    expect_prog_err_case(8'd7, "UNDO depth 0");
    wr32(12'h044, 32'h0000_0902);
    expect_prog_err_case(8'd7, "UNDO depth 9");
    wr32(12'h044, 32'h0000_0502);
    expect_prog_err_case(8'd7, "UNDO depth past ratio");
    wr32(12'h044, 32'h0000_0402);
    wr32(12'h04C, 32'h0000_0003);

    test_mram_checks();

    // Order: the first failure in the list wins
    wr32(12'h0C8, 32'd15);
    wr32(12'h080, 32'h0000_0100);
    expect_prog_err_case(8'd2, "unaligned before ring size");
    wr32(12'h080, 32'h0);
    wr32(12'h028, 32'd5);
    expect_prog_err_case(8'd4, "ring size before period");
    wr32(12'h0C8, 32'd16);
    wr32(12'h028, 32'd2048);

    expect_prog_err_case(8'd0, "good layout");
  endtask

  task automatic test_enabled();
    logic [31:0] v;
    // Still STARTING from the last case: layout is locked already
    wr32(12'h028, 32'd5000);
    expect_rd(12'h028, 32'd2048, "UNDO_PERIOD while starting");
    expect_rd(12'h014, 32'd9, "PROG_ERR change while starting");
    check(!enable, "o_enable before start done");
    step();
    start_done = 1'b1;
    step();
    start_done = 1'b0;
    step();
    expect_rd(12'h010, 32'h1, "STATUS.ENABLED");
    check(enable, "o_enable after start done");
    rd32(12'h020);
    check(rd[11], "START_DONE interrupt");

    // Layout registers refuse, plain RW registers take the write
    wr32(12'h014, 32'h0);
    for (int i = 0; i < NREG; i++) begin
      if (!t_star[i]) continue;
      rd32(t_addr[i]);
      v = rd;
      wr32(12'h014, 32'h0);
      wr32(t_addr[i], ~v);
      expect_rd(t_addr[i], v, "layout write while enabled");
      expect_rd(12'h014, 32'd9, "PERR_CHANGE_ENABLED");
    end
    wr32(12'h030, 32'd777);
    expect_rd(12'h030, 32'd777, "QUIESCE_TIMEOUT while enabled");

    // Any write clears PROG_ERR
    apb(1'b1, 12'h014, 32'h0, 4'h0);
    expect_rd(12'h014, 32'd0, "PROG_ERR cleared");

    // Commands
    clear_pulses();
    wr32(12'h00C, 32'h1);
    wr32(12'h00C, 32'h8);
    wr32(12'h00C, 32'h0000_0302);
    repeat (2) step();
    check(n_ckpt == 1 && n_rollback == 1 && last_depth == 3 && n_unfreeze == 1,
          "checkpoint, rollback and unfreeze pulses");
    expect_rd(12'h014, 32'd0, "accepted commands leave PROG_ERR");

    // Busy from the cycle after an accepted rollback, before the sequencer
    // is active. An unfreeze is taken while frozen.
    hold_model = 1'b1;
    sw_held_r  = 1'b0;
    clear_pulses();
    step();
    wr32(12'h00C, 32'h0000_0102);
    wr32(12'h00C, 32'h1);
    expect_rd(12'h014, 32'd12, "checkpoint right after a rollback");
    wr32(12'h00C, 32'h8);
    expect_rd(12'h014, 32'd12, "unfreeze right after a rollback");
    frozen = 1'b1;
    wr32(12'h00C, 32'h8);
    frozen = 1'b0;
    step();
    check(n_rollback == 1 && n_ckpt == 0 && n_unfreeze == 1, $sformatf(
          "commands right after a rollback: %0d rollbacks, %0d checkpoints, %0d unfreezes",
          n_rollback, n_ckpt, n_unfreeze));
    wr32(12'h008, 32'h0);
    expect_rd(12'h014, 32'd12, "disable right after a rollback");
    check(enable, "disabled right after a rollback");
    sw_held_r = 1'b0;
    step();
    if (REDO_EN) begin
      wr32(12'h00C, 32'h0000_1004);
      wr32(12'h00C, 32'h0000_0102);
      expect_rd(12'h014, 32'd12, "rollback right after a restore");
      step();
      check(n_restore == 1 && n_rollback == 1, "rollback right after a restore pulsed");
      sw_held_r = 1'b0;
      step();
    end
    hold_model = 1'b0;
    clear_pulses();
    n_ckpt = 1;
    wr32(12'h014, 32'h0);
    wr32(12'h00C, 32'h3);
    expect_rd(12'h014, 32'd12, "two command bits");
    wr32(12'h00C, 32'h0000_0002);
    expect_rd(12'h014, 32'd7, "rollback depth 0");
    wr32(12'h00C, 32'h0000_0902);
    expect_rd(12'h014, 32'd7, "rollback depth 9");
    wr32(12'h00C, 32'h0000_0502);
    expect_rd(12'h014, 32'd7, "rollback depth past ratio");
    wr32(12'h014, 32'h0);
    wr32(12'h00C, 32'h0000_9004);
    repeat (2) step();
    sw_held_r = 1'b0;
    if (REDO_EN) begin
      expect_rd(12'h014, 32'd0, "restore accepted");
      check(n_restore == 1 && last_position == 9, "restore pulse with position 9");
    end else begin
      expect_rd(12'h014, 32'd14, "restore not built");
      check(n_restore == 0, "restore pulse in the undo-only build");
    end
    rollback = 1'b1;
    wr32(12'h00C, 32'h0000_2004);
    expect_rd(12'h014, REDO_EN ? 32'd12 : 32'd14, "restore while a rollback runs");
    wr32(12'h00C, 32'h0000_0102);
    expect_rd(12'h014, 32'd12, "rollback while one runs");
    wr32(12'h00C, 32'h1);
    expect_rd(12'h014, 32'd12, "checkpoint while a rollback runs");
    wr32(12'h008, 32'h0);
    expect_rd(12'h014, 32'd12, "disable during a rollback");
    check(enable, "disabled during a rollback");
    rollback = 1'b0;
    repeat (2) step();
    check(n_rollback == 0 && n_ckpt == 1, "refused commands pulsed");

    // Disable takes effect in the write cycle
    wr32(12'h008, 32'h0);
    check(!enable, "o_enable after disable");
    expect_rd(12'h010, 32'h0, "STATUS after disable");
    wr32(12'h014, 32'h0);
    wr32(12'h00C, 32'h1);
    expect_rd(12'h014, 32'd13, "checkpoint while disabled");
    wr32(12'h00C, 32'h0000_0102);
    expect_rd(12'h014, 32'd13, "rollback while disabled");
    check(n_restore == (REDO_EN ? 1 : 0), "refused restore pulsed");

    // Rollback while starting is busy
    wr32(12'h008, 32'h1);
    repeat (40) step();
    wr32(12'h00C, 32'h0000_0102);
    expect_rd(12'h014, 32'd12, "rollback while starting");
    wr32(12'h00C, 32'h1);
    expect_rd(12'h014, 32'd12, "checkpoint while starting");
    wr32(12'h00C, 32'h0000_1004);
    expect_rd(12'h014, REDO_EN ? 32'd12 : 32'd14, "restore while starting");
    check(n_ckpt == 1, "no checkpoint pulse while starting");
    stop_engine();
  endtask

  task automatic test_start_fail();
    reset_dut();
    good_layout();
    expect_prog_err_case(8'd0, "start that will fail");
    repeat (5) step();
    start_fail = 1'b1;
    step();
    start_fail = 1'b0;
    step();
    check(!enable, "o_enable after a failed start");
    expect_rd(12'h008, 32'h0, "CTRL.ENABLE after a failed start");
    expect_rd(12'h010, 32'h0, "STATUS after a failed start");
    expect_rd(12'h014, 32'h0, "PROG_ERR after a failed start");
    rd32(12'h020);
    check(!rd[11] && !rd[6], $sformatf("interrupts 0x%05h after a failed start", rd));

    // Off again: layout unlocked, a late start done ignored
    wr32(12'h0E8, 32'd65);
    expect_rd(12'h0E8, 32'd65, "layout write after a failed start");
    wr32(12'h0E8, 32'(ARENA_PAGES));
    start_done = 1'b1;
    step();
    start_done = 1'b0;
    repeat (2) step();
    check(!enable, "start done after a failed start");
    rd32(12'h020);
    check(!rd[11], "START_DONE from a late start done");

    // A second start completes, and a failure pulse when on is ignored
    expect_prog_err_case(8'd0, "start after a failed one");
    check(n_start == 1, "start pulse after a failed start");
    start_done = 1'b1;
    step();
    start_done = 1'b0;
    step();
    check(enable, "o_enable after the second start");
    rd32(12'h020);
    check(rd[11], "START_DONE after the second start");
    start_fail = 1'b1;
    step();
    start_fail = 1'b0;
    step();
    check(enable, "start failure while enabled");
    expect_rd(12'h010, 32'h1, "STATUS.ENABLED after a late failure");
    stop_engine();

    // Start refused while the redo path drains
    redo_busy = 1'b1;
    clear_pulses();
    expect_prog_err_case(PERR_BUSY, "start while the redo path drains");
    check(n_start == 0, "start pulse while the redo path drains");
    check(!enable, "o_enable while the redo path drains");
    redo_busy = 1'b0;
    expect_prog_err_case(8'd0, "start after the drain");
    check(n_start == 1, "start pulse after the drain");
    start_done = 1'b1;
    step();
    start_done = 1'b0;
    step();
    check(enable, "o_enable after the drain");
    stop_engine();
  endtask

  task automatic test_redo_regs();
    logic [31:0] mix;
    reset_dut();
    for (int k = 0; k < 4; k++) begin
      mix         = 32'h9E37_79B9 * 32'(k + 1);
      redo_status = mix[31:16] ^ 16'(k * 16'h1111);
      sb_seq      = {~mix, mix ^ 32'h5A5A_0F0F};
      redo_gen    = {mix[15:0], mix[31:16]};
      free_places = mix ^ 32'hFFFF_0000;
      step();
      expect_rd(12'h140, {16'b0, redo_status}, "REDO_STATUS");
      expect_rd(12'h144, sb_seq[31:0], "SB_SEQ_LO");
      expect_rd(12'h148, sb_seq[63:32], "SB_SEQ_HI");
      expect_rd(12'h14C, redo_gen, "REDO_GEN");
      expect_rd(12'h150, free_places, "FREE_PLACES");
    end

    // Read-only: writes ignored without an error or a PROG_ERR code
    for (int k = 0; k < 5; k++) wr32(12'h140 + 12'(4 * k), 32'hFFFF_FFFF);
    expect_rd(12'h140, {16'b0, redo_status}, "REDO_STATUS after a write");
    expect_rd(12'h144, sb_seq[31:0], "SB_SEQ_LO after a write");
    expect_rd(12'h148, sb_seq[63:32], "SB_SEQ_HI after a write");
    expect_rd(12'h14C, redo_gen, "REDO_GEN after a write");
    expect_rd(12'h150, free_places, "FREE_PLACES after a write");
    expect_rd(12'h014, 32'h0, "PROG_ERR after read-only writes");
  endtask

  // ---------------------------------------------------------------------------
  // Restore from a disabled engine, restore status
  // ---------------------------------------------------------------------------
  task automatic test_restore();
    logic [7:0] code;
    rs_result_t r;
    reset_dut();

    // A failing check: no start and no restore
    wr32(12'h00C, 32'h0000_3004);
    repeat (40) step();
    rd32(12'h014);
    code = rd[7:0];
    if (REDO_EN) check(code == 8'd11, $sformatf("restore from disabled, no region: code %0d", code));
    else check(code == 8'd14, "restore from disabled: not built");
    check(n_start == 0 && n_restore == 0 && !enable, "failed checks started a restore");

    // Checks pass: a start that keeps MRAM, then the restore once started
    good_layout();
    wr32(12'h014, 32'h0);
    wr32(12'h00C, 32'h0000_3004);
    repeat (40) step();
    if (REDO_EN) begin
      check(n_start == 1 && restore_start_cycles > 0 && start_restore, "restore start not kept");
      check(n_restore == 0, "restore before the start finished");
      expect_rd(12'h010, 32'h2, "STATUS.STARTING during the restore start");
      start_done = 1'b1;
      step();
      start_done = 1'b0;
      repeat (3) step();
      check(n_restore == 1 && last_position == 3, "restore after the start, position 3");
      check(enable && !start_restore, "enabled after the restore start");
      // A later plain start formats MRAM again
      stop_engine();
      clear_pulses();
      wr32(12'h008, 32'h1);
      repeat (40) step();
      check(n_start == 1 && restore_start_cycles == 0, "plain start marked as a restore start");
      start_done = 1'b1;
      step();
      start_done = 1'b0;
      step();
      check(n_restore == 0, "plain start pulsed a restore");
    end else begin
      check(n_start == 0 && n_restore == 0, "undo-only build started a restore");
    end
    stop_engine();

    // Restore status and sequence number
    r           = '0;
    r.seq       = 64'h0123_4567_89AB_CDEF;
    r.other_seq = 64'h5555_AAAA_5555_AAAA;
    r.position  = 4'd5;
    r.detail    = 3'd2;
    r.other_len = 3'd4;
    r.other     = 1'b1;
    r.valid_len = 3'd5;
    r.chain_len = 3'd6;
    r.prefix    = 3'd3;
    r.slot      = 1'b1;
    rs_result   = r;
    restore     = 1'b1;
    step();
    expect_rd(12'h160, 32'h0052_9B9D, "RESTORE_STATUS running");
    expect_rd(12'h010, 32'h80, "STATUS.RESTORE");
    restore = 1'b0;
    rs_result.ended = 1'b1;
    step();
    expect_rd(12'h160, 32'h0052_9B9F, "RESTORE_STATUS failed");
    rs_result.ok = 1'b1;
    step();
    expect_rd(12'h160, 32'h0052_9B9E, "RESTORE_STATUS done");
    expect_rd(12'h164, 32'h89AB_CDEF, "RESTORE_SEQ_LO");
    expect_rd(12'h168, 32'h0123_4567, "RESTORE_SEQ_HI");
    rs_result = '0;
    step();
    expect_rd(12'h160, 32'h0, "RESTORE_STATUS none");
  endtask

  // Events expected in the log after the queue-full run
  int kept_cycle [$];
  int kept_source[$];

  task automatic test_log();
    int next;
    int n_src0;
    int n_perr;
    int perr_detail[2];
    int queued;
    int taken;
    int pop;
    int room;
    logic [15:0] serial0;
    reset_dut();
    // Three sources in one cycle, logged in source order
    for (int s = 0; s < N_EV; s++) begin
      ev_u[s] = {
        event_e'(8'h01 + 8'(s)),
        4'(s + 3),
        2'(s),
        16'hA000 + 16'(s),
        32'h1000_0000 + 32'(s),
        36'hA_0000_0000 + 36'(s * 64)
      };
    end
    ev_valid = 3'b111;
    step();
    ev_valid = '0;
    repeat (10) step();
    expect_rd(12'h060, 32'h0000_0303, "ERRLOG_STATUS after three events");
    for (int i = 0; i < 3; i++) begin
      read_entry(i);
      check(le[0] == {16'hA000 + 16'(i), 2'b0, 2'(i), 4'(i + 3), 8'h01 + 8'(i)}, "DATA0");
      check(le[1] == 32'h1000_0000 + 32'(i), "DATA1 GIN");
      check(le[2] == 32'(i * 64), "DATA2 address");
      check(le[3] == {16'(i), 12'b0, 4'hA}, $sformatf("DATA3 serial %0d", i));
    end
    read_entry(5);
    check(le[0] == 0 && le[1] == 0 && le[2] == 0 && le[3] == 0, "entry not held reads zero");

    // Each source alone, eight events back to back
    for (int s = 0; s < N_EV; s++) begin
      for (int k = 0; k < 8; k++) begin
        ev_u[s]  = {EV_RECORD_BAD, 4'(s), 2'd0, 16'(s * 16 + k), 32'h1000_0000, 36'hA_0000_0000};
        ev_valid = 3'(1 << s);
        step();
      end
      ev_valid = '0;
    end
    repeat (10) step();
    for (int s = 0; s < N_EV; s++) begin
      for (int k = 0; k < 8; k++) begin
        read_entry(3 + s * 8 + k);
        check(
            le[0][31:16] == 16'(s * 16 + k) && le[0][11:8] == 4'(s) &&
                  le[3][31:16] == 16'(3 + s * 8 + k),
            $sformatf("back-to-back source %0d event %0d", s, k));
      end
    end
    expect_rd(12'h060, 32'h0000_1B1B, "27 entries, no overflow");

    // Every source back to back for five cycles: cycle order, then source order
    for (int c = 0; c < 5; c++) begin
      for (int s = 0; s < N_EV; s++) begin
        ev_u[s] = {EV_RECORD_BAD, 4'(s), 2'd0, 16'(16'h100 + c * 3 + s), 32'h0, 36'h0};
      end
      ev_valid = 3'b111;
      step();
    end
    ev_valid = '0;
    repeat (10) step();
    for (int i = 0; i < 15; i++) begin
      read_entry(27 + i);
      check(le[0][31:16] == 16'(16'h100 + i) && le[0][11:8] == 4'(i % 3), $sformatf(
            "all sources back to back, entry %0d", i));
    end
    expect_rd(12'h060, 32'h0000_2A2A, "42 entries, no overflow");

    // Start check and APB rejection events while one source posts every cycle
    wr32(12'h078, 32'h0);
    expect_rd(12'h060, 32'h0000_2A00, "cleared before the mixed run");
    fork
      begin
        for (int k = 0; k < 60; k++) begin
          ev_u[0]  = {EV_RECORD_BAD, 4'd0, 2'd0, 16'(k), 32'h0, 36'h0};
          ev_valid = 3'b001;
          step();
        end
        ev_valid = '0;
      end
      begin
        wr32(12'h008, 32'h1);
        repeat (40) step();
        apb(1'b1, 12'h00C, 32'h1, 4'hF);
      end
    join
    repeat (10) step();
    rd32(12'h014);
    perr_detail[1] = int'(rd[7:0]);
    perr_detail[0] = 11;
    expect_rd(12'h060, 32'h0000_283E, "62 entries from three sources, no overflow");
    n_src0 = 0;
    n_perr = 0;
    for (int i = 0; i < 62; i++) begin
      read_entry((42 + i) % 64);
      if (le[0][7:0] == 8'(EV_PROG_ERR)) begin
        if (n_perr < 2) begin
          check(int'(le[0][31:16]) == perr_detail[n_perr], $sformatf(
                "PROG_ERR entry %0d detail %0d", n_perr, le[0][31:16]));
        end
        n_perr++;
      end else begin
        check(le[0][31:16] == 16'(n_src0), $sformatf(
              "source 0 entry %0d holds event %0d", n_src0, le[0][31:16]));
        n_src0++;
      end
    end
    check(n_src0 == 60 && n_perr == 2, $sformatf(
          "mixed run: %0d source entries, %0d PROG_ERR entries", n_src0, n_perr));

    // Wrap over held entries: 64 more events
    for (int k = 0; k < 64; k++) begin
      ev_valid = 3'b010;
      step();
      ev_valid = '0;
      step();
    end
    repeat (10) step();
    rd32(12'h060);
    check(rd[6:0] == 7'd64 && rd[13:8] == 6'd40 && rd[16], "wrap: count 64, next 40, overflow");
    rd32(12'h020);
    check(rd[16], "LOG_OVERFLOW interrupt on wrap");

    // Clear
    wr32(12'h078, 32'h0);
    expect_rd(12'h060, 32'h0000_2800, "cleared log");
    wr32(12'h020, 32'h1_0000);

    // Every source every cycle for twelve cycles fills the 16-entry queue. The
    // queue writes one entry a cycle once it holds one, and the entry written
    // in a cycle does not free its slot for that cycle's events.
    queued = 0;
    kept_cycle.delete();
    kept_source.delete();
    for (int c = 0; c < 12; c++) begin
      pop   = (queued > 0) ? 1 : 0;
      room  = 16 - queued;
      taken = (room < N_EV) ? room : N_EV;
      for (int s = 0; s < taken; s++) begin
        kept_cycle.push_back(c);
        kept_source.push_back(s);
      end
      queued = queued - pop + taken;
    end
    for (int c = 0; c < 12; c++) begin
      for (int s = 0; s < N_EV; s++) begin
        ev_u[s] = {EV_RECORD_BAD, 4'(s), 2'd0, 16'(c * 16 + s), 32'h0, 36'h0};
      end
      ev_valid = 3'b111;
      step();
    end
    ev_valid = '0;
    repeat (20) step();
    rd32(12'h060);
    check(rd[16] && int'(rd[6:0]) == kept_cycle.size(), $sformatf(
          "queue full: %0d entries, expected %0d, OVERFLOW %0d", rd[6:0], kept_cycle.size(), rd[16]
          ));
    for (int i = 0; i < kept_cycle.size(); i++) begin
      read_entry((40 + i) % 64);
      check(le[0][31:16] == 16'(kept_cycle[i] * 16 + kept_source[i]), $sformatf(
            "queue full: entry %0d holds %h", i, le[0][31:16]));
    end
    rd32(12'h020);
    check(rd[16], "LOG_OVERFLOW interrupt on loss");

    // Serial numbers restart at start
    wr32(12'h078, 32'h0);
    good_layout();
    wr32(12'h008, 32'h1);
    repeat (60) step();
    ev_valid = 3'b100;
    step();
    ev_valid = '0;
    repeat (10) step();
    read_newest(0);
    check(le[3][31:16] == 16'd0, "serial restarts at start");
    stop_engine();
  endtask

  task automatic test_counters();
    reset_dut();
    for (int n = 0; n < COUNTERS; n++) begin
      for (int k = 0; k <= n; k++) begin
        cnt[n] = 1'b1;
        step();
        cnt[n] = 1'b0;
      end
    end
    // Every counter at once, back to back
    cnt = '1;
    repeat (5) step();
    cnt = '0;
    step();
    for (int n = 0; n < COUNTERS; n++) begin
      expect_rd(12'h100 + 12'(4 * n), 32'(n + 6), $sformatf("counter %0d", n));
    end

    // Saturation
    u_dut.u_irq.cnt_r[4] = 32'hFFFF_FFFD;
    cnt[4] = 1'b1;
    repeat (5) step();
    cnt[4] = 1'b0;
    expect_rd(12'h110, 32'hFFFF_FFFF, "saturated counter");
    u_dut.u_irq.cnt_r[15] = 32'hFFFF_FFFE;
    cnt[15] = 1'b1;
    repeat (3) step();
    cnt[15] = 1'b0;
    expect_rd(12'h13C, 32'hFFFF_FFFF, "saturated counter 15");
    expect_rd(12'h138, 32'd20, "counter 14 beside a saturated one");

    // Cleared at start
    good_layout();
    wr32(12'h008, 32'h1);
    repeat (60) step();
    for (int n = 0; n < COUNTERS; n++) expect_rd(12'h100 + 12'(4 * n), 32'h0, "cleared");
    stop_engine();
  endtask

  task automatic test_irq();
    reset_dut();
    irq_set = IRQ_W'(1) << IRQ_ROLLBACK_DONE | IRQ_W'(1) << IRQ_GUARD;
    step();
    irq_set = '0;
    repeat (3) step();
    check(!irq, "interrupt without enable");
    expect_rd(12'h020, 32'h0000_0101, "IRQ_STATUS set");
    wr32(12'h024, 32'h0000_0100);
    repeat (2) step();
    check(irq, "enabled interrupt not raised");
    wr32(12'h020, 32'h0000_0100);
    repeat (2) step();
    check(!irq, "interrupt after W1C");
    expect_rd(12'h020, 32'h0000_0001, "IRQ_STATUS after W1C");
    // Only strobed lanes clear
    apb(1'b1, 12'h020, 32'hFFFF_FFFF, 4'b0010);
    expect_rd(12'h020, 32'h0000_0001, "W1C lane 1 only");
    wr32(12'h020, 32'h1);
    expect_rd(12'h020, 32'h0, "IRQ_STATUS clear");
    // Rejected write raises PROG_ERR interrupt
    wr32(12'h024, 32'h0000_0040);
    wr32(12'h00C, 32'h1);
    repeat (2) step();
    check(irq, "PROG_ERR interrupt");

    // POINT_LOST, the top bit
    wr32(12'h020, 32'hFFFF_FFFF);
    wr32(12'h024, 32'(1) << 17);
    repeat (2) step();
    check(!irq, "interrupt with only POINT_LOST enabled");
    irq_set = IRQ_W'(1) << IRQ_POINT_LOST;
    step();
    irq_set = '0;
    repeat (2) step();
    check(irq, "POINT_LOST interrupt not raised");
    expect_rd(12'h020, 32'h0002_0000, "IRQ_STATUS.POINT_LOST");
    apb(1'b1, 12'h020, 32'hFFFF_FFFF, 4'b1011);
    expect_rd(12'h020, 32'h0002_0000, "POINT_LOST cleared by other lanes");
    apb(1'b1, 12'h020, 32'h0002_0000, 4'b0100);
    repeat (2) step();
    check(!irq, "POINT_LOST interrupt after W1C");
    expect_rd(12'h020, 32'h0, "IRQ_STATUS after POINT_LOST W1C");
    irq_set = '1;
    step();
    irq_set = '0;
    expect_rd(12'h020, 32'(2 ** IRQ_BITS - 1), "every interrupt bit");
  endtask

  task automatic test_scrub();
    reset_dut();
    wr32(12'h034, 32'd5);
    clear_pulses();
    repeat (100) step();
    check(n_scrub >= 19 && n_scrub <= 21, $sformatf("scrub ticks %0d in 100 cycles", n_scrub));
    wr32(12'h034, 32'd0);
    clear_pulses();
    repeat (100) step();
    check(n_scrub == 0, "scrub with period 0");
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    errors = 0;
    cycle  = 0;
    build_table();
    reset_dut();

    test_reset_values();
    test_rw();
    test_unmapped();
    test_status_inputs();
    test_checks();
    test_enabled();
    test_start_fail();
    test_redo_regs();
    test_restore();
    test_log();
    test_counters();
    test_irq();
    test_scrub();

    $display("tb_regs: %0d cycles", cycle);
    if (errors == 0) begin
      $display("PASS: tb_regs REDO_EN=%0d CONSOLIDATOR_EN=%0d", REDO_EN, CONSOLIDATOR_EN);
    end else begin
      $display("FAIL: tb_regs REDO_EN=%0d CONSOLIDATOR_EN=%0d, %0d errors", REDO_EN,
               CONSOLIDATOR_EN, errors);
    end
    if (errors != 0) $fatal(1);
    $finish;
  end

endmodule
