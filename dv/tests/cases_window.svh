// =============================================================================
// cases_window.svh : requests swept across the end of a start, rollback or restore
// =============================================================================

// -----------------------------------------------------------------------------
// Cycle marks
// -----------------------------------------------------------------------------
longint cw_ctrl_cycle;
int     cw_ctrl_n;
longint cw_cmd_cycle;
longint cw_irq_rise;
longint cw_recov_ar;
longint cw_err_seen;
longint cw_sb_aw;
longint cw_sbb      [8];
int     cw_sbb_n;
int     cw_sbw_done;
bit     cw_irq_prev;
bit     cw_arm;
int     cw_next_depth;
longint cw_lead;

initial begin
  cw_ctrl_cycle = -1;
  cw_ctrl_n     = 0;
  cw_cmd_cycle  = -1;
  cw_irq_rise   = -1;
  cw_recov_ar   = -1;
  cw_err_seen   = -1;
  cw_sb_aw      = -1;
  cw_sbb_n      = 0;
  cw_sbw_done   = 0;
  cw_irq_prev   = 0;
  cw_arm        = 0;
  cw_next_depth = 0;
end

always @(posedge clk) begin
  if (psel && penable && pready && pwrite && paddr == R_CTRL) begin
    cw_ctrl_cycle = cycle;
    cw_ctrl_n++;
  end
  if (psel && penable && pready && pwrite && paddr == R_CMD) cw_cmd_cycle = cycle;
  if (irq === 1'b1 && !cw_irq_prev && cw_irq_rise < 0) cw_irq_rise = cycle;
  cw_irq_prev = irq === 1'b1;
  if (cw_arm) begin
    if (d_arvalid && d_arready && d_arid[7:6] == 2'd3 && cw_recov_ar < 0) cw_recov_ar = cycle;
    if (err_valid != 0 && cw_err_seen < 0) cw_err_seen = cycle;
    if (REDO_EN != 0 && m_awvalid && m_awready_dut && m_awaddr < 30'(MR_SB_END) && cw_sb_aw < 0)
      cw_sb_aw = cycle;
  end
  if (sbw_done != cw_sbw_done) begin
    cw_sbw_done = sbw_done;
    if (cw_arm && cw_sbb_n < 8) begin
      cw_sbb[cw_sbb_n] = sbw_last_b_cycle;
      cw_sbb_n++;
    end
  end
end

// A deeper rollback served after the release of the first one gets its depth
// once the model has ended the first one
initial begin : cw_depth_feed
  forever begin
    @(u_ref.rb_done);
    if (cw_next_depth > 0) begin
      u_ref.rb_depth = cw_next_depth;
      cw_next_depth = 0;
    end
  end
end

task automatic cw_marks_clear();
  cw_irq_rise = -1;
  cw_recov_ar = -1;
  cw_err_seen = -1;
  cw_sb_aw    = -1;
  cw_sbb_n    = 0;
  cw_arm      = 1;
endtask

// CTRL write and the cycle of its access phase. The marking process and the
// APB task resume at the same edge in either order, so the count is awaited.
task automatic cw_ctrl_write(input logic [31:0] data, output longint at);
  int n0;
  n0 = cw_ctrl_n;
  reg_write(R_CTRL, data);
  while (cw_ctrl_n == n0) @(posedge clk);
  at = cw_ctrl_cycle;
endtask

// Error line seen high by the design in cycle target
task automatic cw_pulse_at(input longint target, input int line, input int cls);
  while (cycle < target - 2) @(posedge clk);
  u_err.pulse(line, cls);
endtask

// Until the quiesce request has been low for quiet cycles
task automatic cw_settle(input int quiet, input int limit, input string what);
  int n, low;
  n = 0;
  low = 0;
  while (low < quiet && n < limit) begin
    if (quiesce_req === 1'b1) low = 0;
    else low++;
    @(posedge clk);
    n++;
  end
  check(low >= quiet, $sformatf("%s: quiesce request still high after %0d cycles", what, n));
endtask

// Entries of one code and detail (< 0 any) in the log read by rs_log_read
function automatic int cw_count(input int code, input int detail);
  int n;
  n = 0;
  for (int i = 0; i < rs_log_n; i++)
  if (int'(rs_log_d0[i][7:0]) == code && (detail < 0 || int'(rs_log_d0[i][31:16]) == detail)) n++;
  return n;
endfunction

// =============================================================================
// stop_while_starting
// =============================================================================
localparam int SW_PAGES = 4;
localparam int SW_EARLY_END = 60;
localparam int SW_EARLY_STEP = 3;
localparam int SW_LATE_STEPS = 14;
localparam int SW_START_LIMIT = 200000;

int sw_refused;
int sw_taken;
int sw_finished;

// Programming of a start, with the MRAM expectations of 10.4
task automatic sw_program(output longint s_before, output int w_before);
  prog_layout(SW_PAGES, 32);
  s_before = 0;
  w_before = 0;
  if (REDO_EN != 0) begin
    prog_ratio(2);
    prog_mram_sized(0, 0, 0);
    mck_on = 1;
    one_gen_done = -1;
    for (int i = 0; i < 64; i++) bnd_gen[i] = -1;
    sw_mram_before(s_before, w_before);
  end
  reg_write(R_IRQ_ENABLE, 32'(1) << IRQ_START_DONE);
  irq_clear_all();
  reg_write(R_ERRLOG_CLEAR, 0);
  reg_write(R_PROG_ERR, 0);
endtask

task automatic sw_mram_before(output longint s_before, output int w_before);
  sb_decode_both();
  s_before = sb_max_valid();
  mck_start_slot = sb_max_slot();
  w_before = sbw_n;
  sbw_start = sbw_n;
  mck_check_older = 0;
  mck_in_start = 1;
endtask

// Start running: STATUS.STARTING, then ENABLED with START_DONE (3.1)
task automatic sw_wait_start(input longint t_start, input string what, output longint took);
  int n;
  logic [31:0] st;
  n = 0;
  while (cw_irq_rise < 0 && n < SW_START_LIMIT) begin
    @(posedge clk);
    n++;
  end
  check(cw_irq_rise >= 0, $sformatf("%s: no START_DONE within %0d cycles", what, SW_START_LIMIT));
  if (cw_irq_rise < 0) finish_test();
  took = cw_irq_rise - t_start;
  wait_cycles(4);
  reg_expect(R_STATUS, 32'h0000_0001, 32'h0000_0003, {what, ": STATUS after START_DONE"});
  reg_expect(R_CTRL, 1, 32'h1, {what, ": CTRL.ENABLE after START_DONE"});
endtask

// Models take the new start. A start abandoned before it may have used an
// interval number of its own, so the new one is only required to be higher.
task automatic sw_adopt_start(input int gin0, input bit exact, input longint s_before, input int w_before,
                              input string what);
  logic [31:0] g, gen;
  reg_read(R_GIN, g);
  if (exact) check(int'(g) == gin0 + 1, $sformatf("%s: GIN %0d after the start, expected %0d", what, g, gin0 + 1));
  else check(int'(g) > gin0, $sformatf("%s: GIN %0d after the start, %0d before it", what, g, gin0));
  u_ref.cur_gin = int'(g) - 1;
  u_ref.started();
  reg_read(R_GEN, gen);
  u_ref.gen = int'(gen[15:0]);
  irq_clear_all();
  if (REDO_EN != 0) begin
    mck_last_gen = int'(gen[15:0]);
    mck_watch_seen = u_ref.adv_count;
    check_start_mram(s_before, w_before);
    mck_check_older = 1;
    mck_in_start = 0;
    guard_refresh();
  end
endtask

// The same lines every time, so that a trie entry left from an earlier run
// would hide a record the model owes
task automatic sw_traffic_and_commit(input string what);
  int g;
  for (int j = 0; j < 64; j++) write_rand_line(j % 16, {prot_line((j * 4) % (SW_PAGES * 64)), 6'd0});
  l2_idle();
  if (REDO_EN != 0) begin
    next_boundary({what, ": boundary"}, g);
    wait_commits(1, 300000, {what, ": commit of the capture"});
    l2_idle();
    wait_redo_quiet(200000, {what, ": after the commit"});
    mram_check({what, ": after the commit"}, 1);
    expect_no_event(EV_REDO_ABORT, what);
    expect_no_event(EV_TRIE_LOST, what);
  end else begin
    checkpoint();
    for (int j = 0; j < 32; j++) write_rand_line(j % 16, {prot_line((j * 8) % (SW_PAGES * 64)), 6'd0});
    l2_idle();
    rollback(2, 1);
    expect_no_event(EV_TRIE_LOST, what);
  end
  compare_dram(what);
endtask

// Stop of a running engine before the next case
task automatic sw_stop_clean(input string what);
  if (REDO_EN != 0) wait_redo_quiet(200000, {what, ": before the stop"});
  reg_write(R_CTRL, 32'd0);
  u_ref.stopped();
  if (REDO_EN != 0) wait_redo_quiet(200000, {what, ": after the stop"});
  wait_cycles(50);
endtask

// After a stop that was taken: a new start, at once or once the MRAM port is
// quiet, refused with BUSY only while REDO_STATUS[11:6] is up, which it must
// be while an MRAM burst is open. No MRAM AW or AR from the third cycle after
// the stop up to the new start (7.2).
task automatic sw_after_stop(input int late0, input bit settle, input string what, output longint s_before,
                             output int w_before, output longint t_start);
  logic [31:0] st, c, pe;
  int n, open_reads, open_before, tries;
  bit taken;
  open_reads = 0;
  u_ref.stopped();
  taken = 0;
  tries = 0;
  s_before = 0;
  w_before = 0;
  if (settle) begin
    n = 0;
    do begin
      open_before = mp_wr_open + mp_rd_open;
      reg_read(R_REDO_STATUS, st);
      if (st[11:6] == 0 && open_before > 0 && mp_wr_open + mp_rd_open > 0) open_reads++;
      n++;
    end while ((st[11:6] != 0 || mp_wr_open + mp_rd_open != 0) && n < 20000);
    check(st[11:6] == 0 && mp_wr_open + mp_rd_open == 0, $sformatf(
          "%s: REDO_STATUS %h and %0d MRAM bursts open long after the stop", what, st, mp_wr_open + mp_rd_open));
    wait_cycles(200);
    reg_expect(R_CTRL, 0, 32'h1, {what, ": CTRL.ENABLE after the stop"});
    reg_expect(R_STATUS, 0, 32'h0000_0003, {what, ": STATUS after the stop"});
  end
  while (!taken && tries < 8) begin
    open_before = mp_wr_open + mp_rd_open;
    reg_read(R_REDO_STATUS, st);
    if (REDO_EN != 0 && st[11:6] == 0 && open_before > 0 && mp_wr_open + mp_rd_open > 0) open_reads++;
    irq_clear_all();
    cw_marks_clear();
    cw_ctrl_write(32'd1, t_start);
    reg_read(R_CTRL, c);
    taken = c[0];
    if (taken) begin
      sf_armed = 0;
      sf_stop = -1;
      if (REDO_EN != 0) sw_mram_before(s_before, w_before);
    end else begin
      reg_read(R_PROG_ERR, pe);
      check(st[11:6] != 0 && pe[7:0] == PE_BUSY, $sformatf(
            "%s: start after the stop refused with PROG_ERR %0d, REDO_STATUS %h before it", what, pe[7:0], st));
      n = 0;
      do begin
        open_before = mp_wr_open + mp_rd_open;
        reg_read(R_REDO_STATUS, st);
        if (st[11:6] == 0 && open_before > 0 && mp_wr_open + mp_rd_open > 0) open_reads++;
        n++;
      end while (st[11:6] != 0 && n < 20000);
      check(st[11:6] == 0, $sformatf("%s: REDO_STATUS %h long after the stop", what, st));
      reg_expect(R_CTRL, 0, 32'h1, {what, ": CTRL.ENABLE after the stop"});
      reg_expect(R_STATUS, 0, 32'h0000_0003, {what, ": STATUS after the stop"});
      reg_write(R_PROG_ERR, 0);
    end
    tries++;
  end
  check(sf_late == late0, $sformatf("%s: %0d MRAM bursts started from the third cycle after the stop", what,
        sf_late - late0));
  check(open_reads == 0, $sformatf("%s: REDO_STATUS[11:6] read 0 %0d times with an MRAM burst open", what,
        open_reads));
  check(taken, {what, ": start after the stop never taken"});
  if (!taken) finish_test();
  reg_expect(R_STATUS, 32'h0000_0002, 32'h0000_0003, {what, ": STATUS.STARTING after the start"});
endtask

// One start with a stop written delay cycles after its access phase
task automatic sw_case(input int delay, input bit settle, input string what);
  longint s_before, t_start, t_stop, took;
  int w_before, gin0, late0, actual;
  logic [31:0] g, pe, c, iq;
  bit refused;
  sw_program(s_before, w_before);
  reg_read(R_GIN, g);
  gin0 = int'(g);
  cw_marks_clear();
  cw_ctrl_write(32'd1, t_start);
  while (cycle < t_start + delay - 3) @(posedge clk);
  late0 = sf_late;
  sf_stop = -1;
  sf_armed = 1;
  cw_ctrl_write(32'd0, t_stop);
  reg_read(R_PROG_ERR, pe);
  reg_read(R_CTRL, c);
  actual = int'(t_stop - t_start);

  // The start had already finished: an ordinary stop
  if (cw_irq_rise >= 0 && cw_irq_rise <= t_stop) begin
    sw_finished++;
    $display("[%0d] %s: stop %0d cycles after the start, which had finished", cycle, what, actual);
    sf_armed = 0;
    sf_stop = -1;
    u_ref.stopped();
    if (REDO_EN != 0) wait_redo_quiet(200000, what);
    return;
  end

  // Refused with BUSY during a start (section 4), and the start goes on
  refused = pe[7:0] == PE_BUSY && c[0];
  $display("[%0d] %s: stop %0d cycles after the start: %s (PROG_ERR %0d, CTRL %0d)", cycle, what, actual,
           refused ? "refused" : "taken", pe[7:0], c[0]);
  if (refused) begin
    sw_refused++;
    sf_armed = 0;
    sf_stop = -1;
    wait_cycles(16);
    reg_read(R_IRQ_STATUS, iq);
    check(iq[IRQ_PROG_ERR], $sformatf("%s: IRQ_STATUS %h after the refused stop", what, iq));
    expect_event(EV_PROG_ERR, PE_BUSY, what);
    sw_wait_start(t_start, what, took);
    sw_adopt_start(gin0, 1, s_before, w_before, what);
  end else begin
    sw_taken++;
    check(!c[0], $sformatf("%s: stop answered with PROG_ERR %0d and CTRL.ENABLE %0d", what, pe[7:0], c[0]));
    sw_after_stop(late0, settle, what, s_before, w_before, t_start);
    sw_wait_start(t_start, {what, ": start after the stop"}, took);
    expect_no_event(EV_REDO_ABORT, what);
    expect_no_event(EV_REDO_COMMIT, what);
    sw_adopt_start(gin0, 0, s_before, w_before, {what, ": start after the stop"});
  end
  if (errors != 0) return;
  sw_traffic_and_commit(what);
  sw_stop_clean(what);
endtask

task automatic t_stop_while_starting();
  longint s_before, t_start, took;
  int w_before, gin0, span, step, delay, e_loop, k;
  logic [31:0] g;
  sw_refused = 0;
  sw_taken = 0;
  sw_finished = 0;

  // Two starts left alone. The second gives the span of STATUS.STARTING,
  // because the first after reset also formats slots that no case needs again.
  for (int n = 0; n < 2 && errors == 0; n++) begin
    sw_program(s_before, w_before);
    reg_read(R_GIN, g);
    gin0 = int'(g);
    cw_marks_clear();
    cw_ctrl_write(32'd1, t_start);
    sw_wait_start(t_start, $sformatf("start %0d", n + 1), took);
    sw_adopt_start(gin0, 1, s_before, w_before, $sformatf("start %0d", n + 1));
    span = int'(took);
    $display("[%0d] stop_while_starting: START_DONE %0d cycles after the access phase of CTRL.ENABLE = 1", cycle,
             span);
    sw_traffic_and_commit($sformatf("start %0d", n + 1));
    sw_stop_clean($sformatf("start %0d", n + 1));
  end
  if (errors != 0) return;

  // Every few cycles through the checks, then across the rest of the start.
  // Every other case starts again only once the MRAM port is quiet.
  k = 0;
  for (delay = 4; delay < SW_EARLY_END && delay < span && errors == 0; delay += SW_EARLY_STEP) begin
    sw_case(delay, k % 2, $sformatf("stop at +%0d, %s", delay, k % 2 ? "start when quiet" : "start at once"));
    k++;
  end
  step = (span - SW_EARLY_END) / SW_LATE_STEPS;
  if (step < 1) step = 1;
  for (delay = SW_EARLY_END; delay < span - 8 && errors == 0; delay += step) begin
    sw_case(delay, k % 2, $sformatf("stop at +%0d, %s", delay, k % 2 ? "start when quiet" : "start at once"));
    k++;
  end
  $display("stop_while_starting: %0d stops refused, %0d taken, %0d after the start had finished", sw_refused,
           sw_taken, sw_finished);
  e_loop = errors;
  check(sw_taken == 0, $sformatf(
        "CTRL.ENABLE = 0 taken in %0d of %0d cases while STATUS.STARTING was set, expected refused with BUSY",
        sw_taken, sw_taken + sw_refused));
  if (e_loop != 0) return;

  // Last start, commit and the end checks
  sw_program(s_before, w_before);
  reg_read(R_GIN, g);
  gin0 = int'(g);
  cw_marks_clear();
  cw_ctrl_write(32'd1, t_start);
  sw_wait_start(t_start, "last start", took);
  sw_adopt_start(gin0, 1, s_before, w_before, "last start");
  sw_traffic_and_commit("last start");
  if (REDO_EN != 0) redo_end("stop_while_starting");
  else end_checks();
endtask

// =============================================================================
// deeper_undo_at_replay_end
// =============================================================================
localparam int DU_LINE = 3;
localparam int DU_CLASS = 1;
localparam int DU_HELD = 5;
localparam int DU_DEEP = 3;
localparam int DU_RECORDS = 32;
localparam int DU_BEFORE = 40;
localparam int DU_AFTER = 24;
localparam int DU_PER_START = 16;

int du_same;
int du_after;
int du_refused;
int du_lost;
int du_round;

task automatic du_start();
  if (u_ref.enabled) begin
    if (REDO_EN != 0) wait_redo_quiet(200000, "restart");
    reg_write(R_CTRL, 32'd0);
    u_ref.stopped();
    if (REDO_EN != 0) wait_redo_quiet(200000, "restart");
  end
  prog_layout(16, 32);
  for (int c = 0; c < 4; c++) reg_write(R_POLICY0 + 12'(4 * c), 32'(ACT_LOG));
  reg_write(R_POLICY0 + 12'(4 * DU_CLASS), 32'(ACT_UNDO) | (32'(DU_DEEP) << 8));
  enable_engine();
  wait_trie_idle(300);
  reg_write(R_IRQ_ENABLE, 32'(1) << IRQ_ROLLBACK_DONE);
endtask

// DU_HELD intervals, the newest with DU_RECORDS first writes
task automatic du_setup();
  int first;
  while (u_ref.retained() < DU_HELD) begin
    for (int i = 0; i < 8; i++) write_rand_line(i % 16, DATA_BASE + 36'(urand(1024) * 64));
    l2_idle();
    checkpoint();
  end
  first = urand(1024 - DU_RECORDS);
  for (int i = 0; i < DU_RECORDS; i++) write_rand_line(i % 16, DATA_BASE + 36'((first + i) * 64));
  l2_idle();
  wait_trie_idle(300);
  expect_retained("before the rollback");
  irq_clear_all();
  reg_write(R_ERRLOG_CLEAR, 0);
endtask

// Depth-1 rollback by command, the UNDO event at offset from its first replay
// read (offset < 0 sends none). Gives ROLLBACK_DONE and the release relative
// to that read.
task automatic du_case(input int offset, input longint cal_done, input string what, output longint done_at,
                       output longint release_at);
  int rb0, rises0, cnt5, cnt10, n_intake, n_deep, n_one, n_abandon, n_refused, n_done, quiesces, i, n;
  longint first_rd, fall0;
  logic [31:0] iq, d;
  bit served;
  string outcome;
  du_setup();
  cnt_read(5, cnt5);
  cnt_read(10, cnt10);
  rb0 = u_ref.rb_done;
  rises0 = q_rises;
  fall0 = q_fall_cycle;
  u_ref.rb_depth = 1;
  cw_next_depth = offset >= 0 ? DU_DEEP : 0;
  cw_marks_clear();
  reg_write(R_CMD, 32'h102);
  n = 0;
  while (cw_recov_ar < 0 && n < 50000) begin
    @(posedge clk);
    n++;
  end
  check(cw_recov_ar >= 0, {what, ": no replay read"});
  if (cw_recov_ar < 0) finish_test();
  first_rd = cw_recov_ar;
  cw_lead = first_rd - cw_cmd_cycle;
  if (offset >= 0) cw_pulse_at(first_rd + offset, DU_LINE, DU_CLASS);
  cw_settle(1500, 100000, what);
  if (quiesce_req === 1'b1) begin
    rs_log_read();
    $display("%s: %0d ROLLBACK_DONE, %0d ROLLBACK_ABANDON, %0d ROLLBACK_REFUSED with the quiesce still up", what,
             cw_count(EV_ROLLBACK_DONE, -1), cw_count(EV_ROLLBACK_ABANDON, -1), cw_count(EV_ROLLBACK_REFUSED, -1));
    finish_test();
  end
  cw_arm = 0;
  cw_next_depth = 0;
  done_at = cw_irq_rise >= 0 ? cw_irq_rise - first_rd : -1;
  release_at = q_fall_cycle != fall0 ? q_fall_cycle - first_rd : -1;
  quiesces = q_rises - rises0;

  // Log
  rs_log_read();
  n_intake  = cw_count(EV_ERR_INTAKE, -1);
  n_deep    = cw_count(EV_ROLLBACK_DONE, DU_DEEP);
  n_one     = cw_count(EV_ROLLBACK_DONE, 1);
  n_done    = cw_count(EV_ROLLBACK_DONE, -1);
  n_abandon = cw_count(EV_ROLLBACK_ABANDON, -1);
  n_refused = cw_count(EV_ROLLBACK_REFUSED, -1);
  reg_read(R_IRQ_STATUS, iq);
  check(iq[IRQ_ROLLBACK_DONE], $sformatf("%s: IRQ_STATUS %h without ROLLBACK_DONE", what, iq));
  expect_counter(5, cnt5 + n_done, $sformatf("%s: counter 5 against %0d ROLLBACK_DONE entries", what, n_done));

  if (offset < 0) begin
    check(n_one == 1 && n_done == 1 && n_intake == 0 && quiesces == 1, $sformatf(
          "%s: %0d ROLLBACK_DONE (%0d of depth 1) and %0d quiesces", what, n_done, n_one, quiesces));
    compare_dram(what);
    reg_expect(R_GIN, 32'(u_ref.cur_gin), 32'hFFFF_FFFF, {what, ": GIN"});
    adopt_stamp_gen();
    return;
  end

  // The event itself
  check(n_intake == 1, $sformatf("%s: %0d ERR_INTAKE entries", what, n_intake));
  i = -1;
  for (int k = 0; k < rs_log_n; k++) if (int'(rs_log_d0[k][7:0]) == EV_ERR_INTAKE) i = k;
  if (i >= 0)
    check(int'(rs_log_d0[i][11:8]) == DU_LINE && int'(rs_log_d0[i][13:12]) == DU_CLASS &&
          int'(rs_log_d0[i][18:16]) == ACT_UNDO && int'(rs_log_d0[i][27:24]) == DU_DEEP, $sformatf(
          "%s: ERR_INTAKE entry %h", what, rs_log_d0[i]));
  check(iq[IRQ_ERR_EVENT], $sformatf("%s: IRQ_STATUS %h without ERR_EVENT", what, iq));
  expect_counter(10, cnt10 + 1, {what, ": counter 10"});

  // Served, refused or lost
  served = n_deep == 1;
  check(n_deep <= 1, $sformatf("%s: %0d ROLLBACK_DONE entries of depth %0d", what, n_deep, DU_DEEP));
  check(n_refused == 0, $sformatf("%s: UNDO of depth %0d refused with %0d of %0d intervals held (3.6)", what,
        DU_DEEP, DU_HELD - 1, DU_HELD));
  check(served || n_refused > 0, $sformatf(
        "%s: UNDO of depth %0d lost: %0d ROLLBACK_DONE (%0d of depth 1), %0d ROLLBACK_ABANDON, no refusal, %0d quiesces",
        what, DU_DEEP, n_done, n_one, n_abandon, quiesces));
  if (n_abandon > 0)
    check(n_one == 0 && n_abandon == 1 && cw_count(EV_ROLLBACK_ABANDON, 1) == 1, $sformatf(
          "%s: %0d ROLLBACK_ABANDON entries with %0d ROLLBACK_DONE of depth 1", what, n_abandon, n_one));
  check(n_one + n_deep == n_done, $sformatf("%s: ROLLBACK_DONE of another depth", what));
  check(quiesces == 1 || (quiesces == 2 && served && n_one == 1), $sformatf(
        "%s: %0d quiesces with %0d ROLLBACK_DONE of depth 1 and %0d of depth %0d", what, quiesces, n_one, n_deep,
        DU_DEEP));

  // The model ended the first quiesce with a depth-1 rollback. A deeper one
  // served under the same quiesce starts from the same ring, so the model
  // rolls back again from its snapshots and takes back the extra advance.
  u_ref.rb_depth = 0;
  if (served && quiesces == 1) begin
    u_ref.rollback_end(DU_DEEP);
    u_ref.cur_gin--;
    u_ref.advances--;
    u_ref.adv_gin--;
    u_ref.ret_gin[u_ref.ret_n-1]--;
    wait_cycles(2);
  end
  if (served && quiesces == 1) du_same++;
  else if (served) du_after++;
  else if (n_refused > 0) du_refused++;
  else du_lost++;
  outcome = "lost";
  if (served && quiesces == 1) outcome = "served under the same quiesce";
  else if (served) outcome = "served after the release";
  else if (n_refused > 0) outcome = "refused";
  $display("[%0d] %s: event seen %0d cycles from the calibrated ROLLBACK_DONE, %s", cycle, what,
           cw_err_seen - first_rd - cal_done, outcome);
  compare_dram(what);
  reg_expect(R_GIN, 32'(u_ref.cur_gin), 32'hFFFF_FFFF, {what, ": GIN"});
  adopt_stamp_gen();
  expect_retained(what);
  reg_read(R_STATUS, d);
  check(d[3:0] == 4'h1, $sformatf("%s: STATUS %h after the rollback", what, d));
endtask

task automatic t_deeper_undo_at_replay_end();
  longint done_at, release_at, d0, r0;
  int lo, hi, k;
  du_same = 0;
  du_after = 0;
  du_refused = 0;
  du_lost = 0;
  du_start();

  // Calibration
  du_case(-1, 0, "calibration", d0, r0);
  $display("[%0d] deeper_undo_at_replay_end: first replay read %0d cycles after the rollback command, ROLLBACK_DONE at +%0d, release at +%0d from that read",
           cycle, cw_lead, d0, r0);
  check(d0 > DU_BEFORE && r0 >= d0, $sformatf("calibration: ROLLBACK_DONE at +%0d, release at +%0d", d0, r0));
  if (errors != 0) return;
  lo = int'(d0) - DU_BEFORE;
  hi = int'(r0) + DU_AFTER;

  // One case per cycle
  k = 0;
  for (int o = lo; o <= hi && errors < 20; o++) begin
    if (k > 0 && k % DU_PER_START == 0) du_start();
    du_case(o, d0, $sformatf("offset %0d", o - int'(d0)), done_at, release_at);
    k++;
  end
  $display("deeper_undo_at_replay_end: %0d cases, %0d served under the same quiesce, %0d after the release, %0d refused, %0d lost",
           k, du_same, du_after, du_refused, du_lost);
  end_checks();
endtask

// =============================================================================
// deeper_redo_at_restore_end
// =============================================================================
localparam int DR_LINE = 5;
localparam int DR_CLASS = 2;
localparam int DR_POS = 1;
localparam int DR_BEFORE = 8;
localparam int DR_AFTER = 4;
localparam int DR_MIDDLE = 2;
localparam int DR_PER_CHAIN = 8;

int           dr_same;
int           dr_after;
int           dr_lost;
logic [511:0] dr_want1[MCK_LINES];
int           dr_pick1;
int           dr_gen1;

// Restore of position 0 by command, the REDO event of position DR_POS at
// offset from the first restore superblock AW (offset < 0 sends none). Gives
// the B of the second superblock and the interrupt relative to that AW.
task automatic dr_case(input int offset, input string what, output longint sb2_at, output longint irq_at,
                       output longint release_at);
  int rises0, n, cur, n_done, n_intake, n_refused, quiesces, i, bad, differ, gen_want, pick2, gen2, first, e0;
  longint anchor, fall0, seq;
  logic [31:0] d, iq;
  bit served, seq_ok;
  string outcome;

  // Expectations for both positions from one decode. Position 0 takes the
  // whole valid prefix of the current slot, whose point ends at the newest
  // entry's last generation.
  e0 = errors;
  redo_traffic(64, 4);
  l2_idle();
  wait_redo_quiet(200000, {what, ": before the restore"});
  rs_prepare(DR_POS, 1, what);
  cur = rs_current();
  check(rs_chosen >= 0 && rs_chosen == cur && rs_prefix[cur] == rs_len[cur] && rs_pick[cur] < rs_prefix[cur],
        $sformatf("%s: position %0d takes slot %0d, current slot %0d with chain %0d and valid prefix %0d", what,
                  DR_POS, rs_chosen, cur, cur >= 0 ? rs_len[cur] : -1, cur >= 0 ? rs_prefix[cur] : -1));
  if (errors != e0) finish_test();
  pick2 = rs_pick[rs_chosen];
  gen2 = rs_point_gen[rs_chosen];
  dr_pick1 = rs_prefix[cur];
  dr_gen1 = int'(rs_ent[cur][dr_pick1-1][47:32]);
  check(u_ref.has_bsnap(dr_gen1 + 1), $sformatf("%s: no snapshot of the boundary into generation %0d", what,
        dr_gen1 + 1));
  for (int j = 0; j < mr_p; j++) dr_want1[j] = snap_line(dr_gen1 + 1, j);
  differ = 0;
  for (int j = 0; j < mr_p; j++) if (rs_want[j] !== dr_want1[j]) differ++;
  check(differ > 0, {what, ": both positions give the same memory"});

  // A restart is placed by the slot rule of every superblock write
  sbw_rs_first = -1;
  reg_write(R_IRQ_ENABLE, 32'(1) << RS_IRQ_DONE);
  rises0 = q_rises;
  fall0 = q_fall_cycle;
  first = rs_sbw0;
  cw_marks_clear();
  rs_command(0, what);
  n = 0;
  while (cw_sb_aw < 0 && n < RS_WAIT) begin
    @(posedge clk);
    n++;
  end
  check(cw_sb_aw >= 0, {what, ": no restore superblock"});
  if (cw_sb_aw < 0) finish_test();
  anchor = cw_sb_aw;
  cw_lead = anchor - cw_cmd_cycle;
  if (offset >= 0) cw_pulse_at(anchor + offset, DR_LINE, DR_CLASS);
  cw_settle(3000, 100000, what);
  if (quiesce_req === 1'b1) begin
    rs_log_read();
    reg_read(R_STATUS, d);
    $display("%s: %0d RESTORE_DONE, %0d ERR_INTAKE, STATUS %h with the quiesce still up", what,
             rs_log_count(RS_EV_DONE), cw_count(EV_ERR_INTAKE, -1), d);
    finish_test();
  end
  cw_arm = 0;
  sb2_at = cw_sbb_n >= 2 ? cw_sbb[1] - anchor : -1;
  irq_at = cw_irq_rise >= 0 ? cw_irq_rise - anchor : -1;
  release_at = q_fall_cycle != fall0 ? q_fall_cycle - anchor : -1;
  quiesces = q_rises - rises0;
  rs_quiet({what, ": after the restore"});

  // Log and registers
  rs_log_read();
  reg_read(R_IRQ_STATUS, iq);
  n_done = rs_log_count(RS_EV_DONE);
  n_intake = cw_count(EV_ERR_INTAKE, -1);
  n_refused = cw_count(EV_ROLLBACK_REFUSED, -1);
  check(iq[RS_IRQ_DONE] && !iq[RS_IRQ_FAILED], $sformatf("%s: IRQ_STATUS %h", what, iq));
  check(rs_log_count(RS_EV_FAILED) == 0, {what, ": RESTORE_FAILED"});
  i = rs_log_find(RS_EV_DONE);
  check(i >= 0, {what, ": no RESTORE_DONE"});
  if (i < 0) finish_test();
  served = int'(rs_log_d0[i][31:16]) == pick2;

  if (offset < 0) begin
    check(n_done == 1 && int'(rs_log_d0[i][31:16]) == dr_pick1 && quiesces == 1, $sformatf(
          "%s: %0d RESTORE_DONE, newest prefix %0d, %0d quiesces", what, n_done, rs_log_d0[i][31:16], quiesces));
  end else begin
    check(n_intake == 1, $sformatf("%s: %0d ERR_INTAKE entries", what, n_intake));
    check(n_refused == 0, $sformatf("%s: REDO request refused while enabled (10.12)", what));
    check(served, $sformatf(
          "%s: REDO request of position %0d lost: %0d RESTORE_DONE, newest with prefix %0d (position 0 gives %0d, position %0d gives %0d), %0d quiesces",
          what, DR_POS, n_done, rs_log_d0[i][31:16], dr_pick1, DR_POS, pick2, quiesces));
    check(n_done <= 2 && quiesces <= 2, $sformatf("%s: %0d RESTORE_DONE and %0d quiesces", what, n_done, quiesces));
    if (served && quiesces == 1) dr_same++;
    else if (served) dr_after++;
    else dr_lost++;
  end

  // The chosen sequence number names the chosen superblock or one written since
  seq = {rs_log_d3[i][3:0], rs_log_d2[i]};
  seq_ok = seq == rs_seq[rs_chosen];
  for (int k = first; k < sbw_n; k++) if (36'(sbw_seq[k%MCK_SBLOG]) == 36'(seq)) seq_ok = 1;
  check(seq_ok, $sformatf("%s: RESTORE_DONE names sequence %0d", what, seq));
  outcome = "lost";
  if (served && quiesces == 1) outcome = "served under the same quiesce";
  else if (served) outcome = "served after the release";
  if (offset >= 0)
    $display("[%0d] %s: event seen %0d cycles from the first restore superblock, %s", cycle, what,
             cw_err_seen - anchor, outcome);

  // Memory of the point served, the rest of the window unchanged
  bad = 0;
  for (int j = 0; j < mr_p; j++) begin
    if (u_dram.peek_line({prot_line(j), 6'd0}) !== (offset < 0 || !served ? dr_want1[j] : rs_want[j])) bad++;
  end
  check(bad == 0, $sformatf("%s: %0d protected lines differ from the point of prefix %0d", what, bad,
        offset < 0 || !served ? dr_pick1 : pick2));
  bad = 0;
  for (int k = 0; k < DATA_LINES; k++)
  if (!u_ref.is_protected(DATA_BASE + 36'(k * 64)) && u_dram.peek_line(DATA_BASE + 36'(k * 64)) !== rs_before[k])
    bad++;
  check(bad == 0, $sformatf("%s: %0d unprotected lines changed", what, bad));
  rs_call(RS_DO_FORMAT, 0, 0, what);

  // Registers after the last release (10.12)
  reg_read(R_RESTORE_STATUS, d);
  check(d[1:0] == 2'd2 && int'(d[5:3]) == (offset < 0 || !served ? dr_pick1 : pick2) &&
        int'(d[23:20]) == (offset < 0 || !served ? 0 : DR_POS), $sformatf("%s: RESTORE_STATUS %h", what, d));
  reg_expect(R_CTRL, 1, 32'h1, {what, ": CTRL.ENABLE"});
  reg_expect(R_STATUS, 32'h0000_0101, 32'h007F_0FFF, {what, ": STATUS"});
  if (offset < 0 || !served) gen_want = 1 + (rs_gen0 > dr_gen1 ? rs_gen0 : dr_gen1);
  else if (quiesces == 1) gen_want = 1 + (rs_gen0 > gen2 ? rs_gen0 : gen2);
  else begin
    gen_want = 1 + (rs_gen0 > dr_gen1 ? rs_gen0 : dr_gen1);
    gen_want = 1 + (gen_want > gen2 ? gen_want : gen2);
  end
  reg_read(R_GEN, d);
  check(int'(d[15:0]) == gen_want, $sformatf("%s: GEN %0d, expected %0d", what, d[15:0], gen_want));
  mck_check_older = 1;
  sb_decode_both();
  cur = sb_ok[0] && (!sb_ok[1] || sb_seq[0] > sb_seq[1]) ? 0 : sb_ok[1] ? 1 : -1;
  check(cur >= 0 && sb_len[cur] == (offset < 0 || !served ? dr_pick1 : pick2), $sformatf(
        "%s: newest superblock holds %0d entries", what, cur >= 0 ? sb_len[cur] : -1));
  rs_adopt();
  reg_write(R_IRQ_ENABLE, IRQ_ALL);

  // A commit of new traffic regrows the chain
  rs_resume(what);
endtask

// A new chain from a stopped engine. The model keeps the memory of the last
// 32 redo boundaries only, and every case adds two or three generations, so
// the chain is built again before its oldest boundary leaves the model.
task automatic dr_chain();
  if (u_ref.enabled) begin
    wait_redo_quiet(200000, "stop before a new chain");
    reg_write(R_CTRL, 32'd0);
    u_ref.stopped();
    wait_redo_quiet(200000, "stop before a new chain");
  end
  rs_chain(3, 96);
  for (int c = 0; c < 4; c++) reg_write(R_POLICY0 + 12'(4 * c), 32'(ACT_LOG));
  reg_write(R_POLICY0 + 12'(4 * DR_CLASS), 32'(ACT_REDO) | (32'(DR_POS) << 8));
endtask

task automatic t_deeper_redo_at_restore_end();
  longint sb2, irq_at, rel, s0, i0, r0;
  int lo, hi, k, mid;
  dr_same = 0;
  dr_after = 0;
  dr_lost = 0;
  dr_chain();

  // Calibration
  dr_case(-1, "calibration", s0, i0, r0);
  $display("[%0d] deeper_redo_at_restore_end: first restore superblock AW %0d cycles after the command, second superblock B (RESTORE_DONE event) at +%0d, RESTORE_DONE interrupt at +%0d, release at +%0d from that AW",
           cycle, cw_lead, s0, i0, r0);
  check(s0 > DR_BEFORE && i0 >= s0 && r0 >= i0, $sformatf(
        "calibration: superblock B at +%0d, interrupt at +%0d, release at +%0d", s0, i0, r0));
  if (errors != 0) return;

  // Around the event, a few points between, then around the interrupt and release
  k = 0;
  for (int o = int'(s0) - DR_BEFORE; o <= int'(s0) + DR_AFTER && errors < 20; o++) begin
    if (k > 0 && k % DR_PER_CHAIN == 0) dr_chain();
    dr_case(o, $sformatf("offset %0d from the superblock B", o - int'(s0)), sb2, irq_at, rel);
    k++;
  end
  for (int m = 1; m <= DR_MIDDLE && errors < 20; m++) begin
    mid = int'(s0) + DR_AFTER + m * (int'(i0) - DR_BEFORE - int'(s0) - DR_AFTER) / (DR_MIDDLE + 1);
    if (mid <= int'(s0) + DR_AFTER || mid >= int'(i0) - DR_BEFORE) continue;
    if (k > 0 && k % DR_PER_CHAIN == 0) dr_chain();
    dr_case(mid, $sformatf("offset %0d from the superblock B", mid - int'(s0)), sb2, irq_at, rel);
    k++;
  end
  lo = int'(i0) - DR_BEFORE;
  if (lo <= int'(s0) + DR_AFTER) lo = int'(s0) + DR_AFTER + 1;
  hi = int'(r0) + DR_AFTER;
  for (int o = lo; o <= hi && errors < 20; o++) begin
    if (k > 0 && k % DR_PER_CHAIN == 0) dr_chain();
    dr_case(o, $sformatf("offset %0d from the interrupt", o - int'(i0)), sb2, irq_at, rel);
    if (irq_at >= 0 && irq_at != i0) $display("offset %0d: interrupt at +%0d, calibration +%0d", o - int'(i0), irq_at, i0);
    k++;
  end
  $display("deeper_redo_at_restore_end: %0d cases, %0d served under the same quiesce, %0d after the release, %0d lost",
           k, dr_same, dr_after, dr_lost);
  redo_end("deeper_redo_at_restore_end");
endtask

// -----------------------------------------------------------------------------
// Registration
// -----------------------------------------------------------------------------
initial begin
  test_names.push_back("stop_while_starting");
  test_names.push_back("deeper_undo_at_replay_end");
  test_names.push_back("deeper_redo_at_restore_end");
end

initial begin : run_stop_while_starting
  wait (tests_go);
  if (test_name == "stop_while_starting") begin
    t_stop_while_starting();
    finish_test();
  end
end

initial begin : run_deeper_undo_at_replay_end
  wait (tests_go);
  if (test_name == "deeper_undo_at_replay_end") begin
    t_deeper_undo_at_replay_end();
    finish_test();
  end
end

initial begin : run_deeper_redo_at_restore_end
  wait (tests_go);
  if (test_name == "deeper_redo_at_restore_end") begin
    t_deeper_redo_at_restore_end();
    finish_test();
  end
end
