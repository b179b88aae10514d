// =============================================================================
// fj_test_lib.svh : shared test sequences
// =============================================================================

logic [63:0] trng;

task automatic seed_models();
  trng = seed_state(seed, 77);
  u_dram.rng = seed_state(seed, 3);
  u_mram.rng = seed_state(seed, 4);
  u_l2.rng = seed_state(seed, 2);
  u_direct.u_l2.rng = seed_state(seed, 12);
  u_direct.u_dram.rng = seed_state(seed, 13);
endtask

function automatic logic [31:0] trnd();
  trng = xs_next(trng);
  return trng[31:0] ^ trng[63:32];
endfunction

function automatic int urand(input int n);
  return int'(trnd() % n);
endfunction

function automatic logic [511:0] rand_line();
  logic [511:0] d;
  for (int i = 0; i < 16; i++) d[32*i+:32] = trnd();
  return d;
endfunction

task automatic wait_cycles(input int n);
  repeat (n) @(posedge clk);
endtask

// -----------------------------------------------------------------------------
// Registers
// -----------------------------------------------------------------------------
task automatic reg_write(input logic [11:0] addr, input logic [31:0] data);
  u_apb.write(addr, data);
endtask

task automatic reg_read(input logic [11:0] addr, output logic [31:0] data);
  u_apb.read(addr, data);
endtask

task automatic reg_expect(input logic [11:0] addr, input logic [31:0] exp, input logic [31:0] mask,
                          input string what);
  logic [31:0] d;
  u_apb.read(addr, d);
  check((d & mask) === (exp & mask), $sformatf(
        "%s: register %h reads %h, expected %h (mask %h)", what, addr, d, exp, mask));
endtask

task automatic status_read(output logic [31:0] st);
  u_apb.read(R_STATUS, st);
endtask

task automatic wait_status(input int bit_index, input bit level, input int limit,
                           input string what);
  logic [31:0] st;
  int n;
  n = 0;
  status_read(st);
  while (st[bit_index] != level && n < limit) begin
    wait_cycles(16);
    status_read(st);
    n++;
  end
  check(st[bit_index] == level, $sformatf(
        "%s: STATUS bit %0d never became %0b", what, bit_index, level));
endtask

task automatic irq_clear_all();
  reg_write(R_IRQ_STATUS, 32'hFFFF_FFFF);
endtask

task automatic irq_expect(input int bit_index, input bit level, input string what);
  logic [31:0] d;
  reg_read(R_IRQ_STATUS, d);
  check(d[bit_index] == level, $sformatf(
        "%s: IRQ_STATUS bit %0d is %0b", what, bit_index, d[bit_index]));
endtask

// Look for an event among the newest n log entries; detail < 0 matches any
task automatic find_event(input int code, input int detail, input int newest, output bit found,
                          output logic [31:0] data0, output logic [31:0] addr);
  logic [31:0] st, d0, d2;
  int count, next, idx;
  found = 0;
  reg_read(R_ERRLOG_STATUS, st);
  count = int'(st[6:0]);
  next  = int'(st[13:8]);
  for (int i = 1; i <= count && i <= newest; i++) begin
    idx = (next - i + 64) % 64;
    reg_write(R_ERRLOG_INDEX, 32'(idx));
    reg_read(R_ERRLOG_DATA0, d0);
    reg_read(R_ERRLOG_DATA0 + 12'h8, d2);
    if (int'(d0[7:0]) == code && (detail < 0 || int'(d0[31:16]) == detail)) begin
      found = 1;
      data0 = d0;
      addr  = d2;
      return;
    end
  end
endtask

task automatic expect_event(input int code, input int detail, input string what);
  bit found;
  logic [31:0] d0, a;
  find_event(code, detail, 64, found, d0, a);
  check(found, $sformatf("%s: no event %0h detail %0d in the log", what, code, detail));
endtask

task automatic expect_no_event(input int code, input string what);
  bit found;
  logic [31:0] d0, a;
  find_event(code, -1, 64, found, d0, a);
  check(!found, $sformatf("%s: unexpected event %0h detail %0d", what, code, d0[31:16]));
endtask

// -----------------------------------------------------------------------------
// Programming
// -----------------------------------------------------------------------------
task automatic prog_region(input int r, input logic [35:0] base, input int pages);
  reg_write(R_REGION0_BASE_LO + 12'(16 * r), base[31:0]);
  reg_write(R_REGION0_BASE_LO + 12'(16 * r + 4), 32'(base[35:32]));
  reg_write(R_REGION0_BASE_LO + 12'(16 * r + 8), 32'(pages));
  u_ref.set_region(r, base, pages);
endtask

function automatic int ceil_div(input int a, input int b);
  return (a + b - 1) / b;
endfunction

// Smallest slot that holds the worst-case trie of the programmed regions
task automatic meta_need(output int int_nodes, output int slot_pages);
  int leaves;
  int_nodes = 1;
  leaves = 1;
  for (int r = 0; r < 4; r++) begin
    if (u_ref.cfg_pages[r] != 0) begin
      int_nodes += ceil_div(u_ref.cfg_pages[r], 65536) + 1 + ceil_div(u_ref.cfg_pages[r], 256) + 1;
      leaves += u_ref.cfg_pages[r];
    end
  end
  slot_pages = ceil_div(int_nodes * 1024 + leaves * 512, 4096);
endtask

task automatic prog_ring(input logic [35:0] base, input int pages);
  reg_write(R_RING_BASE_LO, base[31:0]);
  reg_write(R_RING_BASE_HI, 32'(base[35:32]));
  reg_write(R_RING_PAGES, 32'(pages));
  u_ref.cfg_ring_base  = base;
  u_ref.cfg_ring_pages = pages;
endtask

task automatic prog_meta(input logic [35:0] base, input int slot_pages, input int int_nodes);
  reg_write(R_META_BASE_LO, base[31:0]);
  reg_write(R_META_BASE_HI, 32'(base[35:32]));
  reg_write(R_META_SLOT_PAGES, 32'(slot_pages));
  reg_write(R_META_INT_NODES, 32'(int_nodes));
  u_ref.cfg_meta_base  = base;
  u_ref.cfg_slot_pages = slot_pages;
  u_ref.cfg_int_nodes  = int_nodes;
endtask

task automatic prog_ratio(input int ratio);
  reg_write(R_REDO_RATIO, 32'(ratio));
  u_ref.cfg_ratio = ratio;
endtask

// Legal MRAM layout sized for the programmed regions
task automatic prog_mram();
  prog_mram_sized(0, 0, 0);
endtask

// One region of the given size at the bottom of the window, ring and metadata above
task automatic prog_layout(input int region_pages, input int ring_pages);
  int nodes, slot;
  prog_region(0, DATA_BASE, region_pages);
  for (int r = 1; r < 4; r++) prog_region(r, 36'd0, 0);
  prog_ring(RING_BASE, ring_pages);
  meta_need(nodes, slot);
  prog_meta(META_BASE, slot, nodes);
  reg_write(R_UNDO_PERIOD, 32'h7FFF_FFFF);
  prog_ratio(100);
  prog_mram();
  reg_write(R_IRQ_ENABLE, IRQ_ALL);
endtask

task automatic enable_engine();
  logic [31:0] st;
  irq_clear_all();
  mck_in_start = 1;
  reg_write(R_CTRL, 32'd1);
  wait_status(ST_ENABLED, 1, 2000, "start");
  mck_in_start = 0;
  irq_expect(IRQ_START_DONE, 1, "start");
  u_ref.started();
  reg_expect(R_GIN, 32'(u_ref.cur_gin), 32'hFFFF_FFFF, "GIN after start");
  reg_expect(R_STATUS, 32'h0000_0101, 32'h007F_0FFF, "STATUS after start");
  irq_clear_all();
endtask

// Checkpoint by command and wait for its advance
task automatic checkpoint();
  int prior, n;
  prior = u_ref.advances;
  reg_write(R_CMD, 32'h1);
  n = 0;
  while (u_ref.advances == prior && n < 20000) begin
    @(posedge clk);
    n++;
  end
  check(u_ref.advances != prior, "checkpoint did not complete");
  reg_expect(R_GIN, 32'(u_ref.cur_gin), 32'hFFFF_FFFF, "GIN after checkpoint");
endtask

// Roll back by command and wait for the restore, or a refusal
task automatic rollback(input int depth, input bit expect_ok);
  int prior, n;
  logic [31:0] st;
  prior = u_ref.rb_done;
  irq_clear_all();
  if (expect_ok) u_ref.rb_depth = depth;
  reg_write(R_CMD, 32'h2 | (32'(depth) << 8));
  if (expect_ok) begin
    n = 0;
    while (u_ref.rb_done == prior && n < 200000) begin
      @(posedge clk);
      n++;
    end
    check(u_ref.rb_done != prior, $sformatf("rollback of depth %0d did not finish", depth));
    wait_cycles(4);
    irq_expect(IRQ_ROLLBACK_DONE, 1, "rollback");
    expect_event(EV_ROLLBACK_DONE, depth, "rollback");
    reg_expect(R_GIN, 32'(u_ref.cur_gin), 32'hFFFF_FFFF, "GIN after rollback");
  end else begin
    wait_cycles(200);
    check(u_ref.rb_done == prior && !quiesce_req, "refused rollback ran");
    irq_expect(IRQ_ROLLBACK_FAILED, 1, "refused rollback");
    expect_event(EV_ROLLBACK_REFUSED, 1, "refused rollback");
  end
endtask

// Until the GEN read after the last advance has told the model of a boundary
task automatic wait_gen_told(input string what);
  int n;
  n = 0;
  while (u_ref.bnd_unknown && n < 2000) begin
    @(posedge clk);
    n++;
  end
  check(!u_ref.bnd_unknown, {what, ": GEN not read after the last advance"});
endtask

task automatic expect_retained(input string what);
  wait_gen_told(what);
  reg_expect(R_STATUS, 32'(u_ref.retained()) << 8, 32'h0000_0F00, what);
endtask

// -----------------------------------------------------------------------------
// Traffic
// -----------------------------------------------------------------------------
task automatic write_line(input int id, input logic [35:0] addr, input logic [511:0] data);
  int seq;
  u_l2.write_line(id, addr, data, seq);
endtask

task automatic write_rand_line(input int id, input logic [35:0] addr);
  write_line(id, addr, rand_line());
endtask

task automatic read_line(input int id, input logic [35:0] addr);
  int seq;
  u_l2.read_line(id, addr, seq);
endtask

// Random legal write inside one line: full line, INCR part or WRAP, random strobes
task automatic write_rand_legal(input int id, input logic [35:0] line_addr);
  int kind, len, first, seq;
  logic [35:0] a;
  kind = urand(4);
  for (int i = 0; i < 16; i++) begin
    u_l2.st_data[i] = {trnd(), trnd(), trnd(), trnd()};
    u_l2.st_strb[i] = (urand(4) == 0) ? 16'(trnd()) : 16'hFFFF;
  end
  if (kind == 0) begin
    u_l2.write(id, {line_addr[35:6], 6'd0}, 3, 4, 1, 0, seq);
  end else if (kind == 1) begin
    first = urand(4);
    len   = urand(4 - first);
    u_l2.write(id, {line_addr[35:6], 2'(first), 4'd0}, len, 4, 1, 0, seq);
  end else if (kind == 2) begin
    first = urand(4);
    u_l2.write(id, {line_addr[35:6], 2'(first), 4'd0}, 3, 4, 2, 0, seq);
  end else begin
    first = urand(2) * 2 + urand(2);
    u_l2.write(id, {line_addr[35:6], 2'(first), 4'd0}, 1, 4, 2, 0, seq);
  end
endtask

task automatic l2_idle();
  u_l2.wait_idle();
  u_hint.wait_idle();
  wait_cycles(20);
endtask

// Every line in the window against the shadow memory
task automatic compare_dram(input string what);
  int bad;
  logic [511:0] got;
  bad = 0;
  for (int i = 0; i < DATA_LINES; i++) begin
    got = u_dram.peek_line(DATA_BASE + 36'(i * 64));
    if (got !== u_ref.shadow[i]) begin
      bad++;
      if (bad <= 4)
        $display(
            "%s: line %h differs (%s)",
            what,
            DATA_BASE + 36'(i * 64),
            u_ref.is_protected(
                DATA_BASE + 36'(i * 64)
            ) ? "protected" : "unprotected"
        );
    end
  end
  check(bad == 0, $sformatf("%s: %0d lines differ from the reference", what, bad));
endtask

task automatic set_dram_random(input bit on);
  if (on) u_dram.set_timing(4, 40, 20, 1);
  else u_dram.set_timing(10, 10, 0, 0);
endtask

task automatic set_l2_random(input bit on);
  u_l2.issue_gap_pct = on ? 20 : 0;
  u_l2.w_gap_pct = on ? 20 : 0;
  u_l2.b_bp_pct = on ? 20 : 0;
  u_l2.r_bp_pct = on ? 20 : 0;
endtask

// Default start for tests that need the engine running
task automatic basic_start(input int region_pages, input int ring_pages);
  prog_layout(region_pages, ring_pages);
  enable_engine();
endtask

task automatic end_checks();
  l2_idle();
  u_mon.final_check(u_ref.start_gin, u_ref.cur_gin);
endtask

// -----------------------------------------------------------------------------
// Interval timing
// -----------------------------------------------------------------------------
longint q_rise_cycle;
longint q_fall_cycle;
longint q_gap_last;
int     q_rises;
logic   q_req_prev;

initial begin
  q_rise_cycle = -1;
  q_fall_cycle = -1;
  q_gap_last   = -1;
  q_rises      = 0;
  q_req_prev   = 0;
end

always @(posedge clk) begin
  if (quiesce_req === 1'b1 && q_req_prev !== 1'b1) begin
    q_rise_cycle = cycle;
    q_rises++;
    q_gap_last = q_fall_cycle >= 0 ? cycle - q_fall_cycle : -1;
  end
  if (quiesce_req !== 1'b1 && q_req_prev === 1'b1) q_fall_cycle = cycle;
  q_req_prev = quiesce_req;
end

task automatic expect_stamp_gen(input string what);
  reg_expect(R_STATUS, 32'(u_ref.stamp) << 16, 32'h007F_0000, {what, ": STAMP"});
  reg_expect(R_GEN, 32'(u_ref.gen), 32'h0000_FFFF, {what, ": GEN"});
endtask

// Load the stamp and generation the design chose after a rollback
task automatic adopt_stamp_gen();
  logic [31:0] st, g;
  reg_read(R_STATUS, st);
  reg_read(R_GEN, g);
  u_ref.stamp = int'(st[22:16]);
  u_ref.gen   = int'(g[15:0]);
endtask

// The next redo boundary waits for slot formatting, so let the trie port go quiet first
task automatic wait_trie_idle(input int quiet);
  int n;
  n = 0;
  while (u_mon.cycle - u_mon.last_trie_cycle < quiet && n < 100000) begin
    @(posedge clk);
    n++;
  end
  check(n < 100000, "trie port never went quiet");
endtask

// -----------------------------------------------------------------------------
// Corruption tallies
// -----------------------------------------------------------------------------
// Detected over injected per structure, single bits in [0] and bursts in [1]
localparam int CT_RECORD = 0;
localparam int CT_TRIE = 1;
localparam int CT_NODE = 2;
localparam int CT_TAG = 3;
localparam int CT_SB = 4;
localparam int CT_RING = 5;
localparam int CT_KINDS = 6;

int    ct_inj [CT_KINDS][2];
int    ct_det [CT_KINDS][2];
string ct_name[CT_KINDS];

initial begin
  ct_name[CT_RECORD] = "undo record";
  ct_name[CT_TRIE]   = "trie node in DRAM";
  ct_name[CT_NODE]   = "MRAM node";
  ct_name[CT_TAG]    = "line tag";
  ct_name[CT_SB]     = "superblock";
  ct_name[CT_RING]   = "free-ring line";
  for (int k = 0; k < CT_KINDS; k++) begin
    ct_inj[k][0] = 0;
    ct_inj[k][1] = 0;
    ct_det[k][0] = 0;
    ct_det[k][1] = 0;
  end
end

task automatic ct_add(input int kind, input int nbits, input bit detected);
  ct_inj[kind][nbits>1]++;
  if (detected) ct_det[kind][nbits>1]++;
endtask

function automatic bit ct_all(input int kind);
  return ct_det[kind][0] == ct_inj[kind][0] && ct_det[kind][1] == ct_inj[kind][1];
endfunction

task automatic ct_report(input string test, input string when, input int first, input int last);
  for (int k = first; k <= last; k++)
    if (ct_inj[k][0] + ct_inj[k][1] > 0)
      $display("%s %s: %s detected %0d of %0d (single bits %0d of %0d, bursts of 2 to 32 bits %0d of %0d)", test,
               when, ct_name[k], ct_det[k][0] + ct_det[k][1], ct_inj[k][0] + ct_inj[k][1], ct_det[k][0],
               ct_inj[k][0], ct_det[k][1], ct_inj[k][1]);
endtask

task automatic ct_figures(input string test, input int first, input int last);
  for (int k = first; k <= last; k++)
    $display("FIGURE %s %s detected %0d of %0d injected (target all) : %s", test, ct_name[k],
             ct_det[k][0] + ct_det[k][1], ct_inj[k][0] + ct_inj[k][1], ct_all(k) ? "PASS" : "FAIL");
endtask
