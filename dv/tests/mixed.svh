// =============================================================================
// mixed.svh : random traffic with events of every feature
// =============================================================================

localparam int MX_EVENTS = 24;
localparam int MX_HEAVY = 3;
localparam int MX_EXP = 16;

localparam int MX_INTAKE = 0;
localparam int MX_OLD_READ = 1;
localparam int MX_RECORD = 2;
localparam int MX_POOL_ERR = 3;
localparam int MX_SB_ERR = 4;
localparam int MX_POWER = 5;
localparam int MX_RESET = 6;

// -----------------------------------------------------------------------------
// Run parameters, drawn once per seed
// -----------------------------------------------------------------------------
int          mx_pages;
int          mx_ratio;
int          mx_period;
int          mx_ring;
int          mx_pool;
int          mx_consol;

// Since the last start
int          mx_rollbacks;
int          mx_intakes;
bit          mx_point;
bit          mx_out       [MCK_POOL];

// Expected log entries since the last audit, in order
int          mx_exp_n;
int          mx_exp_code  [MX_EXP];
int          mx_exp_detail[MX_EXP];
int          mx_exp_src   [MX_EXP];
int          mx_exp_class [MX_EXP];
longint      mx_exp_addr  [MX_EXP];

// Entries that may appear at most once, or must appear once in any order, and interrupt bits
int          mx_opt_code;
int          mx_opt_detail;
bit          mx_opt_need;
bit          mx_opt_other;
logic [31:0] mx_irq_want;
logic [31:0] mx_irq_may;
int          mx_drop0;
int          mx_over0;
int          mx_recov0;
int          mx_cnt6;

// Tries whose valid lines the model knows: the full capture of the start,
// and every generation from mx_clean_from on, which had no fold, rollback or
// restore in it or the one before
int          mx_full_gen;
int          mx_clean_from;

// Lines with an L2 write open at a reset
bit          mx_busy      [DATA_LINES];

// Pool accounts of the strict check
int          mx_free_n    [MCK_POOL];
int          mx_refs_n    [MCK_POOL];

// -----------------------------------------------------------------------------
// Expectations
// -----------------------------------------------------------------------------
task automatic mx_expect(input int code, input int detail, input int src, input int cls, input longint addr);
  if (mx_exp_n == MX_EXP) begin
    fail("mixed: too many expected log entries");
    return;
  end
  mx_exp_code[mx_exp_n]   = code;
  mx_exp_detail[mx_exp_n] = detail;
  mx_exp_src[mx_exp_n]    = src;
  mx_exp_class[mx_exp_n]  = cls;
  mx_exp_addr[mx_exp_n]   = addr;
  mx_exp_n++;
endtask

task automatic mx_expect_clear();
  mx_exp_n = 0;
  mx_opt_code = -1;
  mx_opt_detail = -1;
  mx_opt_need = 0;
  mx_opt_other = 0;
  mx_irq_want = 0;
  mx_irq_may = 0;
  mx_drop0 = u_ref.dropped;
  mx_over0 = u_ref.overflows;
endtask

function automatic bit mx_match(input int k, input logic [31:0] d0, input logic [35:0] a);
  if (int'(d0[7:0]) != mx_exp_code[k]) return 0;
  if (mx_exp_detail[k] >= 0 && int'(d0[31:16]) != mx_exp_detail[k]) return 0;
  if (mx_exp_src[k] >= 0 && int'(d0[11:8]) != mx_exp_src[k]) return 0;
  if (mx_exp_class[k] >= 0 && int'(d0[13:12]) != mx_exp_class[k]) return 0;
  if (mx_exp_addr[k] >= 0 && 64'(a) != 64'(mx_exp_addr[k])) return 0;
  return 1;
endfunction

// Every log entry since the last audit is expected, background or optional,
// and every expected entry is there; then the log is emptied
task automatic mx_audit(input string what);
  logic [31:0] st, d0, d2, d3, iq, allowed;
  logic [35:0] a;
  int count, next, idx, k, drops, overs, opt;
  reg_read(R_ERRLOG_STATUS, st);
  count = int'(st[6:0]);
  next  = int'(st[13:8]);
  check(!st[16], $sformatf("%s: error log OVERFLOW set", what));
  k = 0;
  drops = 0;
  overs = 0;
  opt = 0;
  for (int i = count; i >= 1; i--) begin
    idx = (next - i + 64) % 64;
    reg_write(R_ERRLOG_INDEX, 32'(idx));
    reg_read(R_ERRLOG_DATA0, d0);
    reg_read(R_ERRLOG_DATA0 + 12'h8, d2);
    reg_read(R_ERRLOG_DATA0 + 12'hC, d3);
    a = {d3[3:0], d2};
    if (k < mx_exp_n && mx_match(k, d0, a)) begin
      k++;
    end else if (REDO_EN != 0 && (int'(d0[7:0]) == EV_REDO_COMMIT || int'(d0[7:0]) == EV_BASE_APPLIED)) begin
    end else if (int'(d0[7:0]) == EV_CKPT_DROPPED) begin
      drops++;
    end else if (int'(d0[7:0]) == EV_RING_OVERFLOW) begin
      overs++;
    end else if (int'(d0[7:0]) == mx_opt_code && int'(d0[31:16]) == mx_opt_detail && opt == 0) begin
      opt++;
    end else if (mx_opt_other && int'(d0[7:0]) == RS_EV_OTHER) begin
      mx_opt_other = 0;
    end else begin
      fail($sformatf("%s: unexpected log entry code %0h detail %0d source %0d class %0d address %h", what, d0[7:0],
                     d0[31:16], d0[11:8], d0[13:12], a));
    end
  end
  if (mx_opt_need && opt == 0)
    fail($sformatf("%s: log entry code %0h detail %0d missing", what, mx_opt_code, mx_opt_detail));
  if (k < mx_exp_n)
    fail($sformatf("%s: log entry code %0h detail %0d source %0d class %0d address %h missing (%0d of %0d found)",
                   what, mx_exp_code[k], mx_exp_detail[k], mx_exp_src[k], mx_exp_class[k], mx_exp_addr[k], k,
                   mx_exp_n));
  check(drops == u_ref.dropped - mx_drop0, $sformatf("%s: %0d CKPT_DROPPED entries, %0d intervals dropped", what,
        drops, u_ref.dropped - mx_drop0));
  check(overs == u_ref.overflows - mx_over0, $sformatf("%s: %0d RING_OVERFLOW entries, %0d overflows", what,
        overs, u_ref.overflows - mx_over0));
  reg_write(R_ERRLOG_CLEAR, 0);

  // Interrupts: every wanted bit set, nothing outside the wanted and background bits
  if (u_ref.dropped != mx_drop0) mx_irq_want[IRQ_CKPT_DROPPED] = 1;
  if (u_ref.overflows != mx_over0) mx_irq_want[IRQ_INTERVAL_ABORTED] = 1;
  allowed = mx_irq_want | mx_irq_may;
  if (REDO_EN != 0) allowed[IRQ_REDO_COMMIT] = 1;
  if (mx_opt_code == EV_REDO_ABORT) allowed[IRQ_REDO_ABORT] = 1;
  reg_read(R_IRQ_STATUS, iq);
  check((iq & mx_irq_want) == mx_irq_want && (iq & ~allowed & IRQ_ALL) == 0, $sformatf(
        "%s: IRQ_STATUS %h, wanted %h, allowed %h", what, iq, mx_irq_want, allowed));
  reg_write(R_IRQ_STATUS, iq);
  reg_expect(R_PROG_ERR, 0, 32'h0000_00FF, {what, ": PROG_ERR"});
  mx_expect_clear();
endtask

// -----------------------------------------------------------------------------
// Registers
// -----------------------------------------------------------------------------
// GIN and STATUS read between two advances
task automatic mx_regs(input string what);
  logic [31:0] g, st;
  int adv, tries;
  tries = 0;
  do begin
    while (quiesce_req === 1'b1) @(posedge clk);
    adv = u_ref.advances;
    reg_read(R_GIN, g);
    reg_read(R_STATUS, st);
    tries++;
  end while ((adv != u_ref.advances || quiesce_req === 1'b1) && tries < 8);
  wait_gen_told(what);
  check(int'(g) == u_ref.cur_gin, $sformatf("%s: GIN %0d, expected %0d", what, g, u_ref.cur_gin));
  check((st & 32'h0000_00BF) == 32'h1, $sformatf("%s: STATUS %h, expected ENABLED alone in bits 7:0", what, st));
  check(int'(st[11:8]) == u_ref.retained(), $sformatf("%s: STATUS.RETAINED %0d, expected %0d", what, st[11:8],
        u_ref.retained()));
  reg_expect(R_CNT0 + 12'd20, 32'(mx_rollbacks), 32'hFFFF_FFFF, {what, ": rollbacks finished"});
  reg_expect(R_CNT0 + 12'd40, 32'(mx_intakes), 32'hFFFF_FFFF, {what, ": error-line events"});
  reg_expect(R_CNT0 + 12'd24, 32'(mx_cnt6 + u_mon.recov_writes - mx_recov0), 32'hFFFF_FFFF,
             {what, ": lines written back"});
endtask

// -----------------------------------------------------------------------------
// Pool lines: exactly free or referenced in the current superblock
// -----------------------------------------------------------------------------
// Runs right after mram_check, with the slots and chains it decoded. A line may
// be out of the pool only when a restore dropped the entry that held it (10.12).
task automatic mx_pool_strict(input string what);
  logic [31:0] p;
  logic [511:0] d;
  int cur, k, last_k, n, w, t, bad, out;
  if (REDO_EN == 0) return;
  cur = -1;
  if (sb_ok[0] && (!sb_ok[1] || sb_seq[0] > sb_seq[1])) cur = 0;
  else if (sb_ok[1]) cur = 1;
  if (cur < 0) begin
    fail({what, ": pool check found no valid superblock"});
    return;
  end
  for (int i = 0; i < mr_pool_lines; i++) begin
    mx_free_n[i] = 0;
    mx_refs_n[i] = 0;
  end
  p = sb_head[cur];
  n = 0;
  last_k = -1;
  while (p != sb_tail[cur] && n <= ring_lines() * 15) begin
    k = int'(p[30:4]);
    if (k != last_k) begin
      d = ring_line(k);
      check(ring_line_ok(d), $sformatf("%s: free-ring line %0d before the tail fails its check", what, k));
      last_k = k;
    end
    w = int'(d[32*int'(p[3:0])+:24]);
    if (w != 0 && w < mr_pool_lines) mx_free_n[w]++;
    p = pos_next(p);
    n++;
  end
  check(n <= ring_lines() * 15, $sformatf("%s: tail of slot %0d not reached from its head", what, cur));
  for (int e = 0; e < sb_len[cur] && e < MCK_CHAIN; e++)
  for (int j = 0; j < mr_p; j++) if (tr_ptr[cur][e][j] != 0) mx_refs_n[tr_ptr[cur][e][j]]++;
  bad = 0;
  out = 0;
  for (int i = 1; i < mr_pool_lines; i++) begin
    t = mx_free_n[i] + mx_refs_n[i];
    if (t == 0 && mx_out[i]) begin
      out++;
    end else if (t != 1) begin
      bad++;
      if (bad <= 2)
        fail($sformatf("%s: pool line %0d is free %0d times and referenced %0d times in slot %0d", what, i,
                       mx_free_n[i], mx_refs_n[i], cur));
    end
  end
  check(bad == 0, $sformatf("%s: %0d pool lines not exactly free or referenced", what, bad));
  $display("[%0d] %s: pool of %0d lines checked in slot %0d seq %0d, %0d out after a restore", cycle, what,
           mr_pool_lines - 1, cur, sb_seq[cur], out);
endtask

// -----------------------------------------------------------------------------
// Check after every event
// -----------------------------------------------------------------------------
task automatic mx_check(input string what);
  l2_idle();
  wait_cycles(600);
  compare_dram(what);
  mx_regs(what);
  mx_audit(what);
  if (REDO_EN != 0) begin
    mram_check(what, mx_point);
    mx_pool_strict(what);
  end
  $display("[%0d] %s: checked, GIN %0d, %0d intervals retained, %0d errors so far", cycle, what, u_ref.cur_gin,
           u_ref.retained(), errors);
endtask

// -----------------------------------------------------------------------------
// Programming and start
// -----------------------------------------------------------------------------
task automatic mx_program();
  prog_layout(mx_pages, mx_ring);
  reg_write(R_UNDO_PERIOD, 32'(mx_period));
  prog_ratio(mx_ratio);
  for (int c = 0; c < 4; c++) reg_write(R_POLICY0 + 12'(4 * c), 32'(ACT_LOG));
  if (REDO_EN != 0) begin
    reg_write(R_CONSOL_RATIO, 32'(mx_consol));
    prog_mram_sized(mx_pool, 0, 0);
  end
endtask

task automatic mx_counts_clear();
  mx_rollbacks = 0;
  mx_intakes = 0;
  mx_cnt6 = 0;
  mx_recov0 = u_mon.recov_writes;
endtask

// Start with the MRAM checks of 10.4 in redo builds
task automatic mx_start(input string what);
  longint s_before;
  int w_before;
  logic [31:0] g;
  mx_program();
  if (REDO_EN != 0) begin
    mck_on = 1;
    one_gen_done = -1;
    for (int i = 0; i < 64; i++) bnd_gen[i] = -1;
    sb_decode_both();
    s_before = sb_max_valid();
    mck_start_slot = sb_max_slot();
    w_before = sbw_n;
    sbw_start = sbw_n;
    mck_check_older = 0;
  end
  enable_engine();
  if (REDO_EN != 0) begin
    reg_read(R_GEN, g);
    mck_last_gen = int'(g[15:0]);
    mck_watch_seen = u_ref.adv_count;
    check_start_mram(s_before, w_before);
    mck_check_older = 1;
    guard_refresh();
  end
  mx_full_gen = mck_last_gen;
  mx_clean_from = mck_last_gen + 1;
  for (int i = 0; i < MCK_POOL; i++) mx_out[i] = 0;
  mx_point = 0;
  mx_counts_clear();
  mx_expect_clear();
  $display("[%0d] %s: started, GIN %0d", cycle, what, u_ref.cur_gin);
endtask

// -----------------------------------------------------------------------------
// Traffic
// -----------------------------------------------------------------------------
function automatic logic [35:0] mx_prot(input int j);
  return {prot_line(j % mr_p), 6'd0};
endfunction

function automatic logic [35:0] mx_any_line();
  if (urand(5) != 0) return mx_prot(urand(mr_p));
  return DATA_BASE + 36'((mr_p + urand(SNAP_LINES - mr_p)) * 64);
endfunction

function automatic int mx_id();
  return urand(63);
endfunction

task automatic mx_op(input logic [35:0] a);
  int r;
  r = urand(16);
  if (r < 4) read_line(mx_id(), a);
  else if (r < 5) u_hint.push(a);
  else if (r < 9) write_rand_legal(mx_id(), a);
  else write_rand_line(mx_id(), a);
endtask

// Sequential runs, scattered lines and several requests to one line
task automatic mx_traffic(input int ops);
  int n, kind, len, j;
  logic [35:0] a;
  n = 0;
  while (n < ops) begin
    kind = urand(8);
    if (kind < 2) begin
      len = 4 + urand(13);
      j = urand(mr_p);
      for (int i = 0; i < len; i++) mx_op(mx_prot(j + i));
      n += len;
    end else if (kind < 3) begin
      a = mx_any_line();
      len = 2 + urand(4);
      for (int i = 0; i < len; i++) mx_op(a);
      n += len;
    end else begin
      mx_op(mx_any_line());
      n++;
    end
  end
endtask

task automatic mx_timing();
  int lo;
  lo = 2 + urand(20);
  u_dram.set_timing(lo, lo + urand(50), urand(4) == 0 ? 0 : urand(30), urand(2));
  lo = 2 + urand(30);
  u_mram.set_timing(lo, lo + urand(50), urand(4) == 0 ? 0 : urand(30), urand(2));
  u_l2.issue_gap_pct = urand(30);
  u_l2.w_gap_pct = urand(30);
  u_l2.b_bp_pct = urand(30);
  u_l2.r_bp_pct = urand(30);
endtask

// A checkpoint by command, with a flushed dirty line or two
task automatic mx_checkpoint();
  for (int i = 0; i < urand(3); i++) u_l2.add_dirty(mx_any_line(), rand_line());
  while (quiesce_req === 1'b1) @(posedge clk);
  checkpoint();
endtask

// Checkpoints until GEN moves on. They are spaced, because a boundary waits
// for the commit before it and the stamp must stay far from 127 (3.5).
task automatic mx_boundary(input string what, output int g);
  logic [31:0] d0, d;
  int n;
  reg_read(R_GEN, d0);
  d = d0;
  n = 0;
  while (d[15:0] == d0[15:0] && n < 60) begin
    mx_checkpoint();
    for (int t = 0; t < 20 && d[15:0] == d0[15:0]; t++) begin
      wait_cycles(100 + urand(100));
      reg_read(R_GEN, d);
    end
    n++;
  end
  check(d[15:0] != d0[15:0], $sformatf("%s: GEN stayed at %0d after %0d checkpoints", what, d0[15:0], n));
  g = int'(d[15:0]);
endtask

// Let the next checkpoint commit
task automatic mx_commit(input string what);
  int c, g;
  cnt_read(CNT_COMMITS, c);
  mx_boundary(what, g);
  wait_commits(c + 1, 400000, what);
  mx_point = 1;
endtask

task automatic mx_phase();
  for (int k = 0; k < 1 + urand(3); k++) begin
    mx_traffic(40 + urand(160));
    if (urand(3) == 0) mx_checkpoint();
    if (urand(4) == 0) wait_cycles(urand(4000));
  end
  if (REDO_EN != 0 && urand(4) == 0) mx_commit("commit between events");
endtask

// Far enough from the next periodic advance for an event to be placed in one interval
task automatic mx_room();
  while (quiesce_req === 1'b1) @(posedge clk);
  if (cycle - q_fall_cycle > longint'(mx_period) - 4000) mx_checkpoint();
endtask

// -----------------------------------------------------------------------------
// Events
// -----------------------------------------------------------------------------
// Error line with a random policy, placed in traffic
task automatic mx_intake(input string what);
  int line, cls, act, depth, ret, r, target, rb0, adv0, n;
  bit masked, ok, crossing;
  line = urand(16);
  cls = urand(4);
  r = urand(20);
  act = r < 2 ? ACT_LOG : r < 5 ? ACT_IRQ : ACT_UNDO;
  depth = 1 + urand(mx_ratio < 8 ? mx_ratio : 8);
  masked = urand(10) == 0;
  reg_write(R_POLICY0 + 12'(4 * cls), 32'(act) | (32'(depth) << 8));
  if (masked) reg_write(R_ERR_MASK, 32'hFFFF & ~(32'h1 << line));
  mx_room();
  mx_traffic(urand(120));
  wait_cycles(urand(400));
  while (quiesce_req === 1'b1) @(posedge clk);
  wait_gen_told(what);
  ret = u_ref.retained();
  ok = act == ACT_UNDO && depth <= ret && !masked;
  crossing = 0;
  if (ok) begin
    target = u_ref.ret_gin[u_ref.ret_n-depth];
    if (REDO_EN != 0)
      crossing = mck_last_gen < 0 || !u_ref.has_bsnap(mck_last_gen) ||
          target < u_ref.bsnap_gin[mck_last_gen%u_ref.BSNAPS];
    u_ref.rb_depth = depth;
  end
  rb0 = u_ref.rb_done;
  adv0 = u_ref.advances;
  $display("[%0d] %s: line %0d class %0d, action %0d depth %0d, %0d retained%s", cycle, what, line, cls, act, depth,
           ret, masked ? ", line masked" : "");
  u_err.pulse(line, cls);
  if (masked) begin
    wait_cycles(200);
    check(u_ref.advances == adv0, {what, ": a masked line started a rollback"});
    reg_write(R_ERR_MASK, 32'hFFFF);
    return;
  end
  mx_intakes++;
  mx_expect(EV_ERR_INTAKE, -1, line, cls, -1);
  if (act != ACT_LOG) mx_irq_want[IRQ_ERR_EVENT] = 1;
  if (act != ACT_UNDO) return;
  if (ok) begin
    n = 0;
    while (u_ref.rb_done == rb0 && n < 300000) begin
      @(posedge clk);
      n++;
    end
    check(u_ref.rb_done != rb0, $sformatf("%s: rollback of depth %0d did not finish", what, depth));
    wait_gen_told(what);
    mx_clean_from = mck_last_gen + 2;
    mx_rollbacks++;
    mx_irq_want[IRQ_ROLLBACK_DONE] = 1;
    // A crossing rollback aborts the checkpoint in progress, or drops the
    // committed trie from the chain, which can leave no recovery point
    if (crossing) begin
      mx_opt_code = EV_REDO_ABORT;
      mx_opt_detail = RA_ROLLBACK;
      mx_point = 0;
    end
    mx_expect(EV_ROLLBACK_DONE, depth, -1, -1, -1);
  end else begin
    wait_cycles(300);
    check(u_ref.advances == adv0 && u_ref.rb_done == rb0, {what, ": a refused rollback ran"});
    mx_irq_want[IRQ_ROLLBACK_FAILED] = 1;
    mx_expect(EV_ROLLBACK_REFUSED, 1, -1, -1, -1);
  end
endtask

// Whether a first write to x now is forwarded into the checkpoint of T(g), so
// that an error on its old-line read aborts it with detail 1 (10.8): 0 never,
// 1 always, 2 either, because the copier may claim the line first or the
// model does not know whether T(g) holds it
localparam int MX_FWD_NEVER = 0;
localparam int MX_FWD_ALWAYS = 1;
localparam int MX_FWD_EITHER = 2;

task automatic mx_fwd_class(input logic [35:0] x, input string what, output int cls, output string why);
  logic [31:0] rs, st;
  int g, li, gin0, gin1;
  bit copying, known, valid;
  cls = MX_FWD_NEVER;
  why = "no redo";
  if (REDO_EN == 0) return;
  wait_gen_told(what);
  reg_read(R_REDO_STATUS, rs);
  reg_read(R_STATUS, st);
  why = "forwarding window closed";
  if (!rs[6]) return;
  cls = MX_FWD_EITHER;
  why = "no boundary snapshot";
  g = mck_last_gen - 1;
  li = u_ref.line_index(x);
  if (!u_ref.has_bsnap(mck_last_gen)) return;
  gin1 = u_ref.bsnap_gin[mck_last_gen%u_ref.BSNAPS];

  // A line logged since the boundary was forwarded or claimed then. One
  // written unlogged in an aborted interval may have been.
  cls = MX_FWD_NEVER;
  why = "line logged since the boundary";
  if (u_ref.pred_gin[li] >= gin1) return;
  cls = MX_FWD_EITHER;
  why = "rollback, restore or fold since the boundary";
  if (mck_last_gen < mx_clean_from) return;
  why = "line written unlogged since the boundary";
  if (u_ref.touch_gin[li] >= gin1) return;

  // Valid lines of T(g): those logged in g, and those written unlogged in g
  // unknown
  known = 0;
  valid = 0;
  if (g == mx_full_gen) begin
    known = 1;
    valid = 1;
  end else if (u_ref.has_bsnap(g)) begin
    gin0 = u_ref.bsnap_gin[g%u_ref.BSNAPS];
    valid = u_ref.pred_gin[li] >= gin0;
    known = valid || (g >= mx_clean_from && u_ref.touch_gin[li] < gin0);
  end
  copying = rs[7] || int'(st[22:16]) >= u_ref.cfg_ratio / 2;
  if (!known) begin
    cls = MX_FWD_EITHER;
    why = !u_ref.has_bsnap(g) ? "no snapshot of the boundary into g" : g < mx_clean_from ?
        "fold, rollback or restore before T(g) was built" : "line written unlogged in g";
  end else if (!valid) begin
    cls = MX_FWD_NEVER;
    why = "line not in T(g)";
  end else if (copying) begin
    cls = MX_FWD_EITHER;
    why = "line in T(g), copier started";
  end else begin
    cls = MX_FWD_ALWAYS;
    why = "line in T(g), copier not started";
  end
endtask

// Error response on the old-line read of a first write, or on a record write
task automatic mx_dram_err(input bit on_write, input string what);
  int j, prior, errs, n, rec, fwd;
  logic [35:0] x, line;
  string why;
  l2_idle();
  wait_cycles(600);
  mx_room();
  j = urand(mr_p);
  for (int t = 0; t < 32 && u_ref.pred_gin[u_ref.line_index(mx_prot(j))] == u_ref.cur_gin; t++) j = urand(mr_p);
  x = mx_prot(j);
  check(u_ref.pred_gin[u_ref.line_index(x)] != u_ref.cur_gin, {what, ": no line left unlogged in the interval"});
  fwd = MX_FWD_NEVER;
  why = "record write";
  if (!on_write) mx_fwd_class(x, what, fwd, why);
  if (on_write) u_dram.add_err(1, 1, 36'd0, 1, 1);
  else u_dram.add_err(0, 1, x, 0, 1);
  prior = u_ref.advances;
  errs = u_dram.n_err_resp;
  write_rand_line(mx_id(), x);
  mx_traffic(urand(100));
  n = 0;
  while (u_dram.n_err_resp == errs && n < 20000) begin
    @(posedge clk);
    n++;
  end
  check(u_dram.n_err_resp != errs, {what, ": no error response was given"});
  u_ref.abort_current();
  line = x;
  if (on_write) begin
    rec = -1;
    for (int i = u_mon.h_n - 1; i >= 0 && i >= u_mon.h_n - 64 && rec < 0; i--)
      if (u_mon.h_pos[i%u_mon.HIST] == u_dram.err_last_addr) rec = i;
    check(rec >= 0, $sformatf("%s: no record seen at %h", what, u_dram.err_last_addr));
    if (rec >= 0) line = {u_mon.h_line[rec%u_mon.HIST], 6'd0};
  end
  $display("[%0d] %s: error response for line %h, checkpoint abort %0s (%s)", cycle, what, line,
           fwd == MX_FWD_ALWAYS ? "expected" : fwd == MX_FWD_EITHER ? "allowed" : "not allowed", why);
  wait_advance(prior, {what, ": forced checkpoint"});
  mx_expect(EV_UNDO_AXI_ERR, on_write ? 1 : 0, -1, -1, longint'(line));
  mx_irq_want[IRQ_INTERVAL_ABORTED] = 1;

  // A forwarded line's read error aborts the checkpoint, which folds T(g)
  if (fwd != MX_FWD_NEVER) begin
    mx_opt_code = EV_REDO_ABORT;
    mx_opt_detail = RA_MRAM;
    mx_opt_need = fwd == MX_FWD_ALWAYS;
    if (fwd == MX_FWD_ALWAYS) mx_irq_want[IRQ_REDO_ABORT] = 1;
    mx_clean_from = mck_last_gen + 2;
  end
endtask

// Error response on a pool-line write of the checkpoint in progress, then a
// new checkpoint that commits
task automatic mx_pool_err(input string what);
  int g, errs, aborts, n, skip;
  for (int i = 0; i < 16; i++) write_rand_line(mx_id(), mx_prot(urand(mr_p)));
  l2_idle();
  cnt_read(CNT_REDO_ABORTS, aborts);
  skip = urand(4);
  errs = u_mram.n_err_resp;
  u_mram.add_err_range(1, -1, 36'(mr_pool_base), 36'(mr_pool_base) + 36'(mr_pool_lines * 64), skip, 1, 0);
  mx_boundary(what, g);
  mx_traffic(32 + urand(64));
  copy_start();
  n = 0;
  while (u_mram.n_err_resp == errs && n < 400000) begin
    wait_cycles(16);
    n += 16;
  end
  check(u_mram.n_err_resp != errs, $sformatf("%s: no pool write took the error after %0d skipped", what, skip));
  if (u_mram.n_err_resp == errs) return;
  $display("[%0d] %s: pool write error after %0d skipped", cycle, what, skip);
  wait_counter(CNT_REDO_ABORTS, aborts + 1, 200000, what);
  mx_clean_from = mck_last_gen + 2;
  mx_expect(EV_REDO_ABORT, RA_MRAM, -1, -1, 0);
  mx_irq_want[IRQ_REDO_ABORT] = 1;
  mx_commit({what, ": next checkpoint"});
endtask

// Error response on one superblock write, retried at once (10.5)
task automatic mx_sb_err(input string what);
  int errs, n;
  mx_traffic(32 + urand(64));
  errs = u_mram.n_err_resp;
  u_mram.add_err_range(1, MSRC_COMMIT, 36'd0, 36'(MR_SB_END), 0, 1, urand(2));
  mx_commit(what);
  n = 0;
  while (u_mram.n_err_resp == errs && n < 400000) begin
    wait_cycles(16);
    n += 16;
  end
  check(u_mram.n_err_resp != errs, {what, ": no superblock write took the error"});
  mx_expect(EV_REDO_ABORT, RA_SB_ERR, -1, -1, 0);
  mx_irq_want[IRQ_REDO_ABORT] = 1;
  mx_commit({what, ": next checkpoint"});
endtask

// Restore from the disabled state, the newest point or one entry shorter
task automatic mx_restore(input string what);
  int p, lines;
  bit ok;
  logic [31:0] g;
  mx_program();
  p = urand(4) == 0 ? 1 : 0;
  rs_prepare(p, 0, what);
  if (p != 0 && (rs_chosen < 0 || rs_pick[rs_chosen] < 1)) begin
    p = 0;
    rs_prepare(p, 0, what);
  end
  check(rs_chosen >= 0, {what, ": no recovery point"});
  if (rs_chosen < 0) finish_test();
  rs_command(p, what);
  rs_finish(what, -1);

  // Lines of dropped entries stay out of the pool until the next start
  for (int q = 1; q < mr_pool_lines; q++) if (rs_drop[q] && !rs_keep[q]) mx_out[q] = 1;

  // A restore from the disabled state begins with a start, which clears the counters
  lines = rs_bvalid[rs_chosen] ? mr_p : 0;
  for (int e = 0; e < rs_pick[rs_chosen]; e++) begin
    rs_call(RS_DO_WALK, rs_chosen, e, what);
    lines += rs_ptr_cnt;
  end
  mx_counts_clear();
  mx_cnt6 = lines;
  mx_point = 1;
  reg_read(R_GEN, g);
  mx_full_gen = -1;
  mx_clean_from = int'(g[15:0]) + 2;

  // The audit sees the restore's own entries once more, and the start's interrupt
  mx_expect_clear();
  mx_expect(RS_EV_DONE, rs_pick[rs_chosen], -1, -1, rs_seq[rs_chosen]);
  mx_opt_other = rs_pick[1-rs_chosen] >= 0;
  mx_irq_want[RS_IRQ_DONE] = 1;
  mx_irq_may[IRQ_START_DONE] = 1;
endtask

// Power loss in traffic, after a boundary or in the arena writes of a commit
task automatic mx_power(input string what);
  int kind, g;
  if (!mx_point) mx_commit({what, ": first commit"});
  kind = urand(3);
  mx_traffic(48 + urand(64));
  if (kind > 0) begin
    mx_boundary({what, ": boundary before the loss"}, g);
    mx_traffic(16 + urand(32));
    copy_start();
  end
  if (kind == 2) wait_mram_aw(MSRC_COMMIT, arena_addr(0), arena_addr(8), 400000, what);
  wait_cycles(kind == 1 ? urand(3000) : urand(300));
  $display("[%0d] %s: power loss of kind %0d", cycle, what, kind);
  power_loss(10 + urand(10));
  mram_check({what, ": after the power loss"}, 1);
  mx_restore(what);
endtask

// Engine reset with traffic in flight, then an APB read and an L2 write from
// the first cycle after it, then a start or a restore
task automatic mx_reset(input string what);
  logic [31:0] d;
  bit err;
  int seq, n, records0, bad, cycles;
  mx_traffic(60 + urand(120));
  wait_cycles(20 + urand(200));
  for (int t = 0; t < 4 && u_l2.n_out == 0; t++) begin
    mx_traffic(40);
    wait_cycles(30);
  end
  check(u_l2.n_out > 0, {what, ": no L2 traffic in flight at the reset"});

  // Lines a write in flight may have reached or not
  for (int i = 0; i < DATA_LINES; i++) mx_busy[i] = 0;
  for (int k = u_l2.next_seq - 256; k < u_l2.next_seq; k++)
  if (k >= 0 && !u_l2.c_done[k%65536] && u_l2.c_write[k%256] && u_ref.in_window(u_l2.c_addr[k%256]))
    mx_busy[u_ref.line_index(u_l2.c_addr[k%256])] = 1;
  cycles = 2 + urand(12);
  $display("[%0d] %s: reset for %0d cycles with %0d L2 requests open", cycle, what, cycles, u_l2.n_out);
  @(posedge clk);
  rst_n <= 1'b0;
  repeat (cycles) @(posedge clk);
  u_ref.reset_state();
  records0 = u_mon.records;
  fork
    begin
      @(posedge clk);
      rst_n <= 1'b1;
    end
    u_apb.access(0, R_ID, 0, 0, d, err);
  join
  check(d == 32'h464A_4350 && !err && u_apb.last_waits == 0, $sformatf(
        "%s: APB read in the first cycle after the reset gave %h, error %0b, %0d wait states", what, d, err,
        u_apb.last_waits));

  // Every line without a write in flight kept its contents
  bad = 0;
  for (int i = 0; i < DATA_LINES; i++)
  if (!mx_busy[i] && u_dram.peek_line(DATA_BASE + 36'(i * 64)) !== u_ref.shadow[i]) begin
    bad++;
    if (bad <= 2) $display("%s: line %h changed across the reset", what, DATA_BASE + 36'(i * 64));
  end
  check(bad == 0, $sformatf("%s: %0d lines with no write in flight changed across the reset", what, bad));
  u_ref.resync();
  u_l2.write_line(1, mx_prot(urand(mr_p)), rand_line(), seq);
  n = 0;
  while (u_l2.t_acc[seq%65536] < 0 && n < 400) begin
    @(posedge clk);
    n++;
  end
  check(n <= 257, $sformatf("%s: first write accepted %0d cycles after the reset", what, n));
  l2_idle();
  check(u_mon.records == records0, $sformatf("%s: %0d records while disabled", what, u_mon.records - records0));
  compare_dram({what, ": write after the reset"});
  rst_reg_values(what);
  mram_check({what, ": after the reset"}, mx_point);
  if (mx_point && urand(2) == 0) mx_restore({what, ": restore"});
  else mx_start({what, ": start"});
endtask

// -----------------------------------------------------------------------------
// mixed_random
// -----------------------------------------------------------------------------
function automatic int mx_draw(input int heavy);
  int r;
  if (REDO_EN == 0) begin
    r = urand(20);
    return r < 12 ? MX_INTAKE : r < 17 ? MX_OLD_READ : MX_RECORD;
  end
  r = urand(100);
  if (heavy >= MX_HEAVY) r = urand(60);
  if (r < 24) return MX_INTAKE;
  if (r < 34) return MX_OLD_READ;
  if (r < 42) return MX_RECORD;
  if (r < 52) return MX_POOL_ERR;
  if (r < 60) return MX_SB_ERR;
  if (r < 80) return MX_POWER;
  return MX_RESET;
endfunction

task automatic t_mixed_random();
  int kind, heavy;
  string what;
  mx_pages  = 4 + urand(3);
  mx_ratio  = REDO_EN != 0 ? 1 + urand(5) : 1 + urand(8);
  mx_period = 16000 + urand(32000);
  mx_ring   = 16 + urand(17);
  mx_consol = (1 + urand(3)) | ((1 + urand(3)) << 8);
  prog_layout(mx_pages, mx_ring);
  mx_pool   = 6 * mr_p + 1;
  $display("mixed_random seed %0d: %0d pages, ratio %0d, period %0d, ring %0d pages, pool %0d, CONSOL_RATIO %h",
           seed, mx_pages, mx_ratio, mx_period, mx_ring, mx_pool, mx_consol);
  mx_start("start");
  heavy = 0;
  for (int ev = 0; ev < MX_EVENTS; ev++) begin
    mx_timing();
    mx_phase();
    kind = mx_draw(heavy);
    case (kind)
      MX_INTAKE:   what = "error intake";
      MX_OLD_READ: what = "old-line read error";
      MX_RECORD:   what = "record write error";
      MX_POOL_ERR: what = "pool write error";
      MX_SB_ERR:   what = "superblock write error";
      MX_POWER:    what = "power loss";
      default:     what = "reset";
    endcase
    what = $sformatf("event %0d, %s", ev, what);
    $display("[%0d] %s", cycle, what);
    case (kind)
      MX_INTAKE:   mx_intake(what);
      MX_OLD_READ: mx_dram_err(0, what);
      MX_RECORD:   mx_dram_err(1, what);
      MX_POOL_ERR: mx_pool_err(what);
      MX_SB_ERR:   mx_sb_err(what);
      MX_POWER:    mx_power(what);
      default:     mx_reset(what);
    endcase
    if (kind == MX_POWER || kind == MX_RESET) heavy++;
    mx_check(what);
    if (errors > 10) break;
  end

  // A commit after the last event, then the end checks at fixed timing
  set_dram_random(0);
  set_l2_random(0);
  u_mram.set_timing(10, 10, 0, 0);
  if (REDO_EN != 0) mx_commit("last commit");
  mx_check("end");
  if (REDO_EN != 0) redo_end("mixed_random");
  else end_checks();
endtask

// -----------------------------------------------------------------------------
// Selection
// -----------------------------------------------------------------------------
initial begin
  test_names.push_back("mixed_random");
end

initial begin : run_mixed_random
  wait (tests_go);
  if (test_name == "mixed_random") begin
    t_mixed_random();
    finish_test();
  end
end
