// =============================================================================
// tb_sched.sv : unit testbench for the interval scheduler
// =============================================================================

`timescale 1ns / 1ps

module tb_sched;
  import fj_cpr_pkg::*;

  localparam int WATCHDOG = 400_000;
  localparam int PERIOD = 60;

  // ---------------------------------------------------------------------------
  // Clock, reset and random numbers
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  int cyc;
  int errors;
  logic [31:0] rng_state;

  initial clk = 1'b0;
  always #5 clk = !clk;

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > WATCHDOG) begin
      $display("FAIL: watchdog at cycle %0d", cyc);
      $fatal(1);
    end
  end

  function automatic logic [31:0] rnd();
    logic [31:0] x;
    x = rng_state;
    x = x ^ (x << 13);
    x = x ^ (x >> 17);
    x = x ^ (x << 5);
    rng_state = x;
    return x;
  endfunction

  task automatic fail(input string msg);
    errors = errors + 1;
    $display("ERROR @%0d: %s", cyc, msg);
    if (errors > 20) begin
      $display("FAIL: too many errors");
      $fatal(1);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  cfg_t   cfg;
  logic   enable;
  logic   start;
  logic   start_done;
  epoch_t epoch;
  logic   advance;
  logic   qreq;
  qmode_e qmode;
  logic   qack;
  logic   sw_ckpt;
  logic   force_ckpt;
  logic   rb_req;
  logic   rb_quiesced;
  logic   rb_done;
  logic   freeze;
  logic   slot_ready;
  logic   redo_hold;
  logic   hold_commit;
  logic   force_redo;
  logic   force_lost;
  logic   restart;
  gen_t   restart_gen;
  logic   mid;
  logic   overrun;
  logic   boundary;
  logic   boundary_wait;
  logic   timeout;
  logic   quiescing;
  logic   mark_pend;

  fj_sched u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_cfg          (cfg),
      .i_enable       (enable),
      .i_start        (start),
      .i_start_done   (start_done),
      .o_epoch        (epoch),
      .o_advance      (advance),
      .o_quiesce_req  (qreq),
      .o_quiesce_mode (qmode),
      .i_quiesce_ack  (qack),
      .i_sw_ckpt      (sw_ckpt),
      .i_force_ckpt   (force_ckpt),
      .i_rb_req       (rb_req),
      .o_rb_quiesced  (rb_quiesced),
      .i_rb_done      (rb_done),
      .i_freeze       (freeze),
      .i_mark_pend    (mark_pend),
      .i_slot_ready   (slot_ready),
      .i_redo_hold    (redo_hold),
      .i_hold_commit  (hold_commit),
      .i_force_redo   (force_redo),
      .i_force_lost   (force_lost),
      .i_restart      (restart),
      .i_restart_gen  (restart_gen),
      .o_redo_boundary(boundary),
      .o_boundary_wait(boundary_wait),
      .o_mid          (mid),
      .o_overrun      (overrun),
      .o_timeout      (timeout),
      .o_quiescing    (quiescing)
  );

  // ---------------------------------------------------------------------------
  // L2 model: four-phase acknowledge after a programmable delay
  // ---------------------------------------------------------------------------
  int ack_delay;
  int ack_count;
  int rise_cycle;
  int fall_mode;
  int falls;
  int fall_rollback;

  always @(posedge clk) begin
    if (!rst_n) begin
      qack      <= 1'b0;
      ack_count <= 0;
    end else if (qreq && !qack) begin
      if (ack_count >= ack_delay) qack <= 1'b1;
      ack_count <= ack_count + 1;
    end else if (!qreq && qack) begin
      if (ack_count >= 2) begin
        qack      <= 1'b0;
        ack_count <= 0;
      end else begin
        ack_count <= ack_count + 1;
      end
    end else if (!qreq) begin
      ack_count <= 0;
    end else begin
      ack_count <= 0;
    end
  end

  // ---------------------------------------------------------------------------
  // Interceptor model: each mark is taken mark_hold cycles after it appears
  // ---------------------------------------------------------------------------
  int mark_hold;
  int mark_left;

  always @(posedge clk) begin
    if (!rst_n || !enable) begin
      mark_pend <= 1'b0;
      mark_left <= 0;
    end else if (advance) begin
      if (mark_pend) fail("advance while the previous mark is pending");
      mark_pend <= 1'b1;
      mark_left <= mark_hold;
    end else if (mark_pend) begin
      if (mark_left == 0) mark_pend <= 1'b0;
      else mark_left <= mark_left - 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Reference epoch and monitors
  // ---------------------------------------------------------------------------
  epoch_t ref_epoch;
  logic   prev_slot_ready;
  logic   prev_redo_hold;
  logic   prev_hold_commit;
  logic   ref_force;
  logic   ref_lost;
  logic   ref_restart;
  gen_t   ref_restart_gen;
  logic   ref_overrun_sent;
  logic   mid_due;
  int     mids;
  int     overruns;
  logic   prev_start;
  logic   prev_qreq;
  logic   prev_qack;
  int     last_adv;
  int     advances;
  int     boundaries;
  int     ck_advances;
  int     rb_advances;
  int     adv_in_quiesce;
  int     timeouts;
  int     timeout_cycle;
  int     req_rises;
  int     rb_rises;
  int     waits_seen;

  always @(posedge clk) begin
    logic due;
    logic allowed;
    logic new_gen;
    logic restart_adv;
    if (!rst_n) begin
      ref_epoch       = '0;
      prev_slot_ready = 1'b0;
      prev_redo_hold  = 1'b0;
      prev_hold_commit = 1'b0;
      ref_force       = 1'b0;
      ref_lost        = 1'b0;
      ref_restart     = 1'b0;
      ref_restart_gen = '0;
      ref_overrun_sent = 1'b0;
      mid_due         = 1'b0;
      prev_start      = 1'b0;
      prev_qreq       = 1'b0;
      prev_qack       = 1'b0;
      adv_in_quiesce  = 0;
    end else begin
      if (prev_start) begin
        ref_epoch.gin   = ref_epoch.gin + 1;
        ref_epoch.stamp = '0;
        ref_epoch.gen   = ref_epoch.gen + 1;
      end
      if (mid && !advance) fail("o_mid without an advance");
      if (overrun) begin
        overruns = overruns + 1;
        if (ref_overrun_sent) fail("second overrun pulse in one generation");
        if (ref_epoch.stamp != 7'd127) fail("overrun below stamp 127");
        ref_overrun_sent = 1'b1;
      end
      if (advance) begin
        due     = (({1'b0, ref_epoch.stamp} + 8'd1) >= {1'b0, cfg.redo_ratio}) ||
            ref_force || ref_lost;
        allowed = prev_slot_ready && !prev_redo_hold && !prev_hold_commit;
        if (ref_lost && !allowed && qmode != QMODE_ROLLBACK)
          fail("forced boundary of a lost trie taken as a plain advance");
        if (ref_force && !allowed && qmode != QMODE_ROLLBACK)
          fail("forced boundary of a redo abort taken as a plain advance");
        if (qmode == QMODE_ROLLBACK) begin
          new_gen = (ref_epoch.stamp == 7'd127) || (due && allowed);
          rb_advances = rb_advances + 1;
        end else begin
          new_gen = due && allowed;
          if (ref_epoch.stamp == 7'd127 && !new_gen && !ref_restart)
            fail("checkpoint advanced past stamp 127");
          ck_advances = ck_advances + 1;
        end
        restart_adv = ref_restart;
        if (ref_restart) new_gen = 1'b1;
        ref_epoch.gin = ref_epoch.gin + 1;
        if (restart_adv && ref_restart_gen > ref_epoch.gen) ref_epoch.gen = ref_restart_gen;
        if (new_gen) begin
          ref_epoch.stamp = '0;
          ref_epoch.gen   = ref_epoch.gen + 1;
          ref_force       = 1'b0;
          ref_lost        = 1'b0;
          ref_restart     = 1'b0;
          ref_overrun_sent = 1'b0;
        end else begin
          ref_epoch.stamp = ref_epoch.stamp + 1;
        end
        mid_due = (ref_epoch.stamp == 7'(cfg.redo_ratio >> 1));
        if (mid != mid_due) fail("o_mid differs from the reference");
        if (mid_due) mids = mids + 1;
        if (boundary != (new_gen && !restart_adv)) fail("redo boundary pulse differs from the reference");
        // A postponed boundary is flagged as waiting until it is taken
        if (boundary_wait != (due && !new_gen && !restart_adv))
          fail($sformatf("boundary wait %0d at an advance with due %0d, new generation %0d", boundary_wait, due,
                         new_gen));
        if (boundary_wait) waits_seen = waits_seen + 1;
        if (!qreq || !qack) fail("advance outside an acknowledged quiesce");
        last_adv = cyc;
        advances = advances + 1;
        if (new_gen && !restart_adv) boundaries = boundaries + 1;
        adv_in_quiesce = adv_in_quiesce + 1;
        if (adv_in_quiesce > 1) fail("two advances in one quiesce");
      end else if (boundary) begin
        fail("redo boundary without an advance");
      end
      if (epoch != ref_epoch) begin
        fail($sformatf(
             "epoch %0d/%0d/%0d, reference %0d/%0d/%0d",
             epoch.gin,
             epoch.stamp,
             epoch.gen,
             ref_epoch.gin,
             ref_epoch.stamp,
             ref_epoch.gen
             ));
        ref_epoch = epoch;
      end
      if (qreq && !prev_qreq) begin
        if (qack) fail("request raised while the acknowledge is high");
        rise_cycle = cyc;
        req_rises  = req_rises + 1;
        if (qmode == QMODE_ROLLBACK) rb_rises = rb_rises + 1;
        adv_in_quiesce = 0;
      end
      if (!qreq && prev_qreq) begin
        falls = falls + 1;
        if (qmode == QMODE_ROLLBACK) fall_rollback = fall_rollback + 1;
      end
      if (timeout) begin
        timeouts = timeouts + 1;
        timeout_cycle = cyc;
      end
      if (quiescing != (qreq || prev_qack)) fail("o_quiescing wrong");
      prev_qack = qack;
      prev_slot_ready = slot_ready;
      prev_redo_hold  = redo_hold;
      prev_hold_commit = hold_commit;
      if (force_redo) ref_force = 1'b1;
      if (restart) begin
        ref_restart     = 1'b1;
        ref_restart_gen = restart_gen;
      end
      if (force_lost) ref_lost = 1'b1;
      if (prev_start) begin
        ref_force        = 1'b0;
        ref_lost         = 1'b0;
        ref_restart      = 1'b0;
        ref_overrun_sent = 1'b0;
      end
      prev_start      = start;
      prev_qreq       = qreq;
    end
  end

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  task automatic cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic pulse_start();
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    cycles(3);
    start_done <= 1'b1;
    @(posedge clk);
    start_done <= 1'b0;
  endtask

  task automatic wait_advances(input int n, input int limit);
    int target;
    int t;
    target = advances + n;
    t = 0;
    while (advances < target) begin
      @(posedge clk);
      t = t + 1;
      if (t > limit) begin
        fail($sformatf("expected %0d advances, saw %0d", n, n - (target - advances)));
        return;
      end
    end
  endtask

  task automatic wait_quiet();
    int t;
    t = 0;
    while (qreq || qack) begin
      @(posedge clk);
      t = t + 1;
      if (t > 5000) begin
        fail("quiesce did not finish");
        return;
      end
    end
    @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin
    int a0;
    int n;
    int r0;
    int gap;
    epoch_t g0;
    rng_state           = 32'hCAFE_0001;
    cyc                 = 0;
    errors              = 0;
    rst_n               = 1'b0;
    cfg                 = '0;
    cfg.undo_period     = PERIOD;
    cfg.redo_ratio      = 7'd3;
    cfg.quiesce_timeout = 32'd50;
    enable              = 1'b0;
    start               = 1'b0;
    start_done          = 1'b0;
    sw_ckpt             = 1'b0;
    force_ckpt          = 1'b0;
    hold_commit         = 1'b0;
    force_redo          = 1'b0;
    force_lost          = 1'b0;
    restart             = 1'b0;
    restart_gen         = '0;
    mids                = 0;
    overruns            = 0;
    rb_req              = 1'b0;
    rb_done             = 1'b0;
    freeze              = 1'b0;
    slot_ready          = 1'b1;
    redo_hold           = 1'b0;
    ack_delay           = 3;
    mark_hold           = 0;
    last_adv            = 0;
    advances            = 0;
    boundaries          = 0;
    ck_advances         = 0;
    rb_advances         = 0;
    timeouts            = 0;
    timeout_cycle       = 0;
    req_rises           = 0;
    rb_rises            = 0;
    waits_seen          = 0;
    falls               = 0;
    fall_rollback       = 0;
    rise_cycle          = 0;

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    if (epoch != '0) fail("epoch not zero after reset");

    // Idle without start
    cycles(3 * PERIOD);
    if (req_rises != 0) fail("quiesce before start");

    // Period
    $display("[1] period");
    enable <= 1'b1;
    pulse_start();
    cycles(2);
    if (epoch.gin != 1 || epoch.gen != 1 || epoch.stamp != 0) fail("epoch after start");
    a0 = cyc;
    wait_advances(1, 4 * PERIOD);
    for (int i = 0; i < 8; i++) begin
      ack_delay = int'(rnd() % 10);
      a0 = last_adv;
      n = req_rises;
      wait_advances(1, 4 * PERIOD);
      if (req_rises != n + 1) fail("period checkpoint without one request");
      if (rise_cycle - a0 != PERIOD) begin
        fail($sformatf("request %0d cycles after the advance, expected %0d", rise_cycle - a0, PERIOD
             ));
      end
    end
    $display("  advances %0d, boundaries %0d", advances, boundaries);
    if (boundaries < 2) fail("no redo boundary at ratio 3");

    // Software and forced checkpoints
    $display("[2] software and forced checkpoints");
    wait_quiet();
    cfg.undo_period <= 32'd100_000;
    @(posedge clk);
    n = advances;
    sw_ckpt <= 1'b1;
    @(posedge clk);
    sw_ckpt <= 1'b0;
    wait_advances(1, 200);
    wait_quiet();
    force_ckpt <= 1'b1;
    @(posedge clk);
    force_ckpt <= 1'b0;
    cycles(2);
    if (!qreq) fail("forced checkpoint did not raise the request");
    wait_advances(1, 200);
    sw_ckpt <= 1'b1;
    @(posedge clk);
    sw_ckpt <= 1'b0;
    wait_quiet();
    wait_advances(1, 200);
    wait_quiet();
    if (advances != n + 3) fail("request during a checkpoint was not remembered");
    cycles(50);
    if (advances != n + 3) fail("extra checkpoint");

    // Redo boundary postponement
    $display("[3] boundary postponement");
    cfg.undo_period <= PERIOD;
    slot_ready <= 1'b0;
    wait_advances(6, 20 * PERIOD);
    if (epoch.stamp < 3) fail("stamp did not keep counting while postponed");
    n = boundaries;
    slot_ready <= 1'b1;
    wait_advances(1, 4 * PERIOD);
    if (boundaries != n + 1) fail("postponed boundary did not happen at the next advance");
    redo_hold <= 1'b1;
    wait_advances(4, 10 * PERIOD);
    redo_hold <= 1'b0;
    n = boundaries;
    wait_advances(1, 4 * PERIOD);
    if (boundaries != n + 1) fail("boundary after redo hold");

    // Stamp 127
    $display("[4] lengthened interval at stamp 127");
    cfg.redo_ratio <= 7'd127;
    wait_quiet();
    slot_ready <= 1'b0;
    while (epoch.stamp != 7'd127) wait_advances(1, 4 * PERIOD);
    wait_quiet();
    n = req_rises;
    cycles(5 * PERIOD);
    if (req_rises != n) fail("checkpoint started at stamp 127 without a slot");
    sw_ckpt <= 1'b1;
    @(posedge clk);
    sw_ckpt <= 1'b0;
    cycles(PERIOD);
    if (req_rises != n) fail("software checkpoint started at stamp 127 without a slot");
    n = boundaries;
    slot_ready <= 1'b1;
    wait_advances(1, 4 * PERIOD);
    if (boundaries != n + 1 || epoch.stamp != 0) fail("no new generation after stamp 127");
    wait_quiet();
    cfg.redo_ratio <= 7'd3;

    // Timeout
    $display("[5] acknowledge timeout");
    ack_delay = 200;
    n = timeouts;
    wait_advances(1, 8 * PERIOD);
    if (timeouts != n + 1) fail("timeout did not pulse exactly once");
    else if (timeout_cycle - rise_cycle != 50) begin
      fail($sformatf("timeout %0d cycles after the request, expected 50", timeout_cycle - rise_cycle
           ));
    end
    ack_delay = 3;
    wait_quiet();
    n = timeouts;
    wait_advances(2, 8 * PERIOD);
    if (timeouts != n) fail("timeout with a prompt acknowledge");

    // Rollback from idle
    $display("[6] rollback");
    wait_quiet();
    cfg.undo_period <= 32'd100_000;
    @(posedge clk);
    n  = advances;
    r0 = rb_advances;
    rb_req <= 1'b1;
    cycles(2);
    if (!qreq || qmode != QMODE_ROLLBACK) fail("rollback quiesce not raised");
    while (!rb_quiesced) @(posedge clk);
    cycles(20);
    if (advances != n) fail("advance before the rollback finished");
    rb_done <= 1'b1;
    rb_req  <= 1'b0;
    @(posedge clk);
    rb_done <= 1'b0;
    wait_quiet();
    if (rb_advances != r0 + 1 || advances != n + 1) fail("rollback did not advance once");
    if (fall_rollback == 0) fail("request did not fall in rollback mode");

    // Rollback while a checkpoint waits for its acknowledge
    $display("[7] rollback during a checkpoint quiesce");
    ack_delay = 30;
    n = advances;
    r0 = rb_advances;
    sw_ckpt <= 1'b1;
    @(posedge clk);
    sw_ckpt <= 1'b0;
    cycles(10);
    if (!qreq || qmode != QMODE_CHECKPOINT) fail("checkpoint quiesce not raised");
    rb_req <= 1'b1;
    cycles(3);
    if (qmode != QMODE_ROLLBACK) fail("mode did not switch to rollback");
    while (!rb_quiesced) @(posedge clk);
    if (advances != n) fail("cancelled checkpoint advanced");
    rb_done <= 1'b1;
    rb_req  <= 1'b0;
    @(posedge clk);
    rb_done <= 1'b0;
    wait_quiet();
    if (advances != n + 1 || rb_advances != r0 + 1) fail("mode change: wrong advances");

    // Rollback requested after the checkpoint advance
    $display("[8] rollback after a checkpoint advance");
    ack_delay = 2;
    n = advances;
    r0 = rb_advances;
    sw_ckpt <= 1'b1;
    @(posedge clk);
    sw_ckpt <= 1'b0;
    while (!advance) @(posedge clk);
    rb_req <= 1'b1;
    n = falls;
    while (falls == n) @(posedge clk);
    if (qmode != QMODE_CHECKPOINT) fail("checkpoint did not finish in its own mode");
    while (!rb_quiesced) @(posedge clk);
    rb_done <= 1'b1;
    rb_req  <= 1'b0;
    @(posedge clk);
    rb_done <= 1'b0;
    wait_quiet();
    if (rb_advances != r0 + 1) fail("rollback after checkpoint did not advance");

    // Rollback at stamp 127 forces a new generation
    $display("[9] rollback at stamp 127");
    cfg.redo_ratio <= 7'd127;
    cfg.undo_period <= PERIOD;
    slot_ready <= 1'b0;
    while (epoch.stamp != 7'd127) wait_advances(1, 4 * PERIOD);
    wait_quiet();
    cfg.undo_period <= 32'd100_000;
    n = boundaries;
    rb_req <= 1'b1;
    while (!rb_quiesced) @(posedge clk);
    rb_done <= 1'b1;
    rb_req  <= 1'b0;
    @(posedge clk);
    rb_done <= 1'b0;
    wait_quiet();
    if (epoch.stamp != 0 || boundaries != n + 1) fail("rollback at stamp 127 kept the generation");
    slot_ready <= 1'b1;
    cfg.redo_ratio <= 7'd3;

    // Freeze
    $display("[10] freeze");
    cfg.undo_period <= PERIOD;
    ack_delay = 4;
    wait_quiet();
    n = advances;
    freeze <= 1'b1;
    cycles(3);
    if (!qreq || qmode != QMODE_CHECKPOINT) fail("freeze did not raise the request");
    cycles(6 * PERIOD);
    if (!qreq || advances != n) fail("freeze did not hold the quiesce without advance");
    freeze <= 1'b0;
    cycles(2);
    if (qreq) fail("freeze release did not drop the request");
    if (advances != n) fail("advance at freeze release");
    wait_quiet();

    // Freeze during a checkpoint quiesce
    ack_delay = 20;
    cfg.undo_period <= 32'd100_000;
    n = advances;
    sw_ckpt <= 1'b1;
    @(posedge clk);
    sw_ckpt <= 1'b0;
    cycles(5);
    freeze <= 1'b1;
    cycles(100);
    if (!qreq || advances != n) fail("freeze during a checkpoint advanced");
    freeze <= 1'b0;
    wait_quiet();
    wait_advances(1, 200);
    wait_quiet();

    // Redo-path requests
    $display("[11] forced boundaries, commit hold and overrun");
    cfg.undo_period <= PERIOD;
    cfg.redo_ratio  <= 7'd6;
    ack_delay = 4;
    wait_quiet();
    while (epoch.stamp != 7'd1) wait_advances(1, 4 * PERIOD);
    n = boundaries;
    force_redo <= 1'b1;
    @(posedge clk);
    force_redo <= 1'b0;
    wait_advances(1, 4 * PERIOD);
    if (boundaries != n + 1) fail("forced redo boundary not taken at the next advance");
    wait_advances(1, 4 * PERIOD);
    hold_commit <= 1'b1;
    force_redo  <= 1'b1;
    @(posedge clk);
    force_redo <= 1'b0;
    n  = boundaries;
    a0 = advances;
    cycles(4 * PERIOD);
    if (advances != a0) fail("checkpoint advanced without the forced boundary");
    if (boundaries != n) fail("boundary taken with the commit hold high");
    hold_commit <= 1'b0;
    a0 = cyc;
    wait_advances(1, 4 * PERIOD);
    if (boundaries != n + 1) fail("held forced boundary not taken after the hold fell");
    if (last_adv - a0 > 20) fail("held forced boundary late after the hold fell");

    // Lost trie: the forced checkpoint waits for the boundary to be allowed
    wait_quiet();
    slot_ready <= 1'b0;
    n = advances;
    a0 = boundaries;
    force_lost <= 1'b1;
    @(posedge clk);
    force_lost <= 1'b0;
    cycles(3 * PERIOD);
    if (advances != n) fail("lost-trie checkpoint advanced without a slot");
    slot_ready <= 1'b1;
    wait_advances(1, 4 * PERIOD);
    if (boundaries != a0 + 1 || epoch.stamp != 0) fail("lost trie did not force a redo boundary");
    if (cyc - last_adv > PERIOD) fail("lost-trie boundary was late");

    // Overrun at stamp 127
    cfg.redo_ratio <= 7'd127;
    wait_quiet();
    hold_commit <= 1'b1;
    n = overruns;
    while (epoch.stamp != 7'd127) wait_advances(1, 4 * PERIOD);
    cycles(PERIOD - 8);
    if (overruns != n) fail("overrun at stamp 127 before an advance was wanted");
    cycles(16);
    if (overruns != n + 1) fail("no overrun pulse at stamp 127 with the commit hold");
    cycles(3 * PERIOD);
    if (overruns != n + 1) fail("overrun pulsed more than once");
    a0 = boundaries;
    hold_commit <= 1'b0;
    wait_advances(1, 4 * PERIOD);
    if (boundaries != a0 + 1) fail("no boundary after the overrun hold fell");
    wait_quiet();
    cfg.redo_ratio <= 7'd3;
    if (mids == 0) fail("o_mid never pulsed");

    // Stalled mark: a checkpoint that comes due waits until the mark is taken
    $display("[10] stalled mark");
    cfg.undo_period <= 32'd100_000;
    mark_hold = 400;
    wait_quiet();
    sw_ckpt <= 1'b1;
    @(posedge clk);
    sw_ckpt <= 1'b0;
    wait_advances(1, 200);
    a0 = last_adv;
    n = advances;
    force_ckpt <= 1'b1;
    @(posedge clk);
    force_ckpt <= 1'b0;
    cycles(300);
    if (advances != n || qreq) fail("checkpoint quiesce started with the mark pending");
    wait_advances(1, 400);
    if (last_adv - a0 <= 400) fail($sformatf("advance %0d cycles after the previous one", last_adv - a0));
    mark_hold = 0;
    cfg.undo_period <= PERIOD;
    wait_quiet();

    // Release advance after a restart, with the boundary held off
    $display("[12] restart");
    cfg.undo_period <= 32'd100_000;
    cfg.redo_ratio  <= 7'd6;
    wait_quiet();
    sw_ckpt <= 1'b1;
    @(posedge clk);
    sw_ckpt <= 1'b0;
    wait_advances(1, 1000);
    wait_quiet();
    if (epoch.stamp == '0) fail("restart phase began at stamp 0");
    hold_commit <= 1'b1;
    force_redo  <= 1'b1;
    @(posedge clk);
    force_redo <= 1'b0;
    a0 = boundaries;
    n  = advances;
    g0 = epoch;
    rb_req <= 1'b1;
    while (!rb_quiesced) @(posedge clk);
    restart <= 1'b1;
    @(posedge clk);
    restart <= 1'b0;
    cycles(10);
    rb_done <= 1'b1;
    rb_req  <= 1'b0;
    @(posedge clk);
    rb_done <= 1'b0;
    wait_quiet();
    if (advances != n + 1 || boundaries != a0) fail("restart advance not taken alone");
    if (epoch.gin != g0.gin + 1'b1 || epoch.stamp != '0 || epoch.gen != g0.gen + 1'b1)
      fail($sformatf("epoch %0d/%0d/%0d after the restart", epoch.gin, epoch.stamp, epoch.gen));
    hold_commit <= 1'b0;
    sw_ckpt <= 1'b1;
    @(posedge clk);
    sw_ckpt <= 1'b0;
    wait_advances(1, 4 * PERIOD);
    if (boundaries != a0 || epoch.stamp != 7'd1) fail("forced boundary kept past the restart");
    wait_quiet();

    // A restored point past GEN, as after a power loss
    n  = advances;
    g0 = epoch;
    rb_req <= 1'b1;
    while (!rb_quiesced) @(posedge clk);
    restart_gen <= g0.gen + 16'd9;
    restart     <= 1'b1;
    @(posedge clk);
    restart <= 1'b0;
    cycles(10);
    rb_done <= 1'b1;
    rb_req  <= 1'b0;
    @(posedge clk);
    rb_done <= 1'b0;
    wait_quiet();
    restart_gen <= '0;
    if (advances != n + 1 || boundaries != a0) fail("second restart advance not taken alone");
    if (epoch.stamp != '0 || epoch.gen != g0.gen + 16'd10)
      fail($sformatf("GEN %0d after a restart to generation %0d, expected %0d", epoch.gen, g0.gen + 16'd9,
                     g0.gen + 16'd10));
    cfg.undo_period <= PERIOD;
    cfg.redo_ratio  <= 7'd3;
    wait_quiet();

    $display("advances %0d (checkpoint %0d, rollback %0d), boundaries %0d, timeouts %0d, mids %0d, overruns %0d, %0d advances with the boundary waiting",
             advances, ck_advances, rb_advances, boundaries, timeouts, mids, overruns, waits_seen);
    if (waits_seen == 0) fail("no advance met a waiting boundary");
    if (errors == 0) begin
      $display("PASS: tb_sched");
      $finish;
    end else begin
      $display("FAIL: tb_sched, %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
