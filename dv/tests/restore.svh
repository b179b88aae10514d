// =============================================================================
// restore.svh : restore from MRAM and power-loss tests
// =============================================================================

// Restore codes missing from the package
localparam int RS_EV_DONE = 8'h12;
localparam int RS_EV_FAILED = 8'h13;
localparam int RS_EV_OTHER = 8'h17;
localparam int RS_IRQ_DONE = 14;
localparam int RS_IRQ_FAILED = 15;
localparam int RS_ST_RESTORE = 7;
localparam logic [11:0] R_RESTORE_STATUS = 12'h160;
localparam logic [11:0] R_RESTORE_SEQ_LO = 12'h164;

localparam int RS_PAGES = 4;
localparam int RS_RATIO = 2;
localparam int RS_START_WAIT = 20000;
localparam int RS_WAIT = 300000;

// Pool lines of rs_chain, 0 for the default
int           rs_pool = 0;

// -----------------------------------------------------------------------------
// Superblocks as the restore reads them
// -----------------------------------------------------------------------------
// Index 0 and 1 hold the slots before a restore, 2 and 3 the two superblocks
// the restore wrote, 4 the newest one written since.
bit           rs_ok        [5];
bit           rs_valid     [5];
string        rs_why       [5];
longint       rs_seq       [5];
logic [ 31:0] rs_head      [5];
logic [ 31:0] rs_tail      [5];
logic [ 31:0] rs_limit     [5];
bit           rs_bvalid    [5];
int           rs_barea     [5];
int           rs_bgen      [5];
int           rs_len       [5];
logic [127:0] rs_ent       [5][MCK_CHAIN];

// Expected outcome per slot
int           rs_prefix    [2];
int           rs_pick      [2];
int           rs_point_gen [2];
int           rs_chosen;

// Expected memory, and the data window before
logic [511:0] rs_want      [MCK_LINES];
logic [511:0] rs_before    [DATA_LINES];

// Pool lines kept and dropped
bit           rs_keep      [MCK_POOL];
bit           rs_back      [MCK_POOL];
int           rs_back_n;
bit           rs_drop      [MCK_POOL];

// Last walk
int           rs_leaf_n    [MCK_NODES];
int           rs_leaf_cnt;
int           rs_ptr_n     [MCK_LINES];
int           rs_ptr_cnt;

// State around one restore
bit           rs_running;
int           rs_gin0;
int           rs_gen0;
int           rs_gen_before;
int           rs_pos;
longint       rs_seq_top;
int           rs_sbw0;
int           rs_recov0;
bit           rs_seen_status;

// Error log copy, oldest first
int           rs_log_n;
logic [ 31:0] rs_log_d0    [64];
logic [ 31:0] rs_log_d2    [64];
logic [ 31:0] rs_log_d3    [64];

// -----------------------------------------------------------------------------
// Decode and validate pass
// -----------------------------------------------------------------------------
// Superblock from a slot, or from the beats of superblock write n (s = -1 - n)
task automatic rs_sb_read(input int k, input int s);
  logic [127:0] b[16];
  logic [127:0] z;
  logic [ 31:0] c;
  logic [ 47:0] rf;
  for (int i = 0; i < 16; i++) b[i] = s >= 0 ? mbeat(30'(s * 4096 + i * 16)) : sbw_beat[(-1 - s)%MCK_SBLOG][i];
  c = 32'hFFFF_FFFF;
  for (int i = 0; i < 16; i++) begin
    z = b[i];
    if (i == 15) z[127:96] = 0;
    c = crc32c_beat16(c, z);
  end
  rs_seq[k]    = longint'(b[0][63:0]);
  rs_head[k]   = b[1][31:0];
  rs_tail[k]   = b[1][63:32];
  rs_limit[k]  = b[1][95:64];
  rs_bvalid[k] = b[4][0];
  rs_barea[k]  = int'(b[4][1]);
  rs_len[k]    = int'(b[4][8:6]);
  rs_bgen[k]   = int'(b[4][31:16]);
  for (int e = 0; e < MCK_CHAIN; e++) rs_ent[k][e] = b[5+e];
  rs_why[k] = "";
  if (~c != b[15][127:96]) begin
    rs_why[k] = "CRC";
  end else if (b[0][95:64] != 32'h464A_5342 || b[0][103:96] != 8'h01) begin
    rs_why[k] = "magic or version";
  end else if (rs_len[k] > 6 || !pos_ok(rs_head[k]) || !pos_ok(rs_tail[k]) || !pos_ok(rs_limit[k])) begin
    rs_why[k] = "field out of range";
  end
  rs_valid[k] = rs_why[k] == "";
  if (rs_valid[k]) begin
    for (int r = 0; r < 4; r++) begin
      rf = r < 2 ? b[2][48*r+:48] : b[3][48*(r-2)+:48];
      if (int'(rf[23:0]) != u_ref.cfg_pages[r] ||
          (u_ref.cfg_pages[r] != 0 && rf[47:24] != u_ref.cfg_base[r][35:12]))
        rs_why[k] = $sformatf("region %0d differs", r);
    end
  end
  rs_ok[k] = rs_why[k] == "";
endtask

// MRAM lines that answer reads with an error response. A node whose first line
// lies in them cannot be read, so it fails like a bad header.
logic [ 29:0] rs_rd_err_lo = 30'd0;
logic [ 29:0] rs_rd_err_hi = 30'd0;

// Node header check
function automatic bit rs_node_ok(input int a, input bit leaf, input int n, input logic [1:0] level,
                                  input logic [23:0] prefix, input int first, input int last);
  logic [ 31:0] c;
  logic [127:0] h;
  int g;
  if (node_addr(a, leaf, n) >= rs_rd_err_lo && node_addr(a, leaf, n) < rs_rd_err_hi) return 0;
  c = 32'hFFFF_FFFF;
  for (int k = 0; k < (leaf ? 32 : 64); k++) c = crc32c_beat16(c, mbeat(node_addr(a, leaf, n) + 30'(k * 16)));
  h = mbeat(hdr_addr(a, leaf, n));
  c = crc32c_beat16(c, {32'd0, h[95:0]});
  g = int'(h[79:64]);
  return ~c == h[127:96] && h[1:0] == level && h[31:8] == prefix && g >= first && g <= last;
endfunction

function automatic int rs_child(input int a, input int n, input int k);
  logic [127:0] sec;
  sec = mbeat(node_addr(a, 0, n) + 30'((k / 4) * 16));
  return int'(sec[24*(k%4)+:24]);
endfunction

function automatic logic [47:0] rs_leaf_entry(input int a, input int n, input int x);
  logic [127:0] sec;
  sec = mbeat(node_addr(a, 1, n) + 30'((x / 2) * 16));
  return sec[48*(x%2)+:48];
endfunction

// Walk one chain entry from its root. The walk goes on past a failure, so that
// the pool lines of a failing entry are still collected.
task automatic rs_walk(input int k, input int e, output bit ok);
  logic [127:0] en;
  logic [ 47:0] le;
  logic [ 29:0] line;
  int a, first, last, ints, leaves, c1, c2, lf, p;
  en = rs_ent[k][e];
  a = int'(en[6:4]);
  first = int'(en[31:16]);
  last = int'(en[47:32]);
  ints = int'(en[71:48]);
  leaves = int'(en[95:72]);
  rs_leaf_cnt = 0;
  rs_ptr_cnt = 0;
  ok = rs_node_ok(a, 0, 0, 2'd3, 24'd0, first, last);
  for (int k1 = 0; k1 < 256; k1++) begin
    c1 = rs_child(a, 0, k1);
    if (c1 == 0) continue;
    if (c1 >= ints) begin
      ok = 0;
      continue;
    end
    if (!rs_node_ok(a, 0, c1, 2'd2, {8'(k1), 16'd0}, first, last)) ok = 0;
    for (int k2 = 0; k2 < 256; k2++) begin
      c2 = rs_child(a, c1, k2);
      if (c2 == 0) continue;
      if (c2 >= ints) begin
        ok = 0;
        continue;
      end
      if (!rs_node_ok(a, 0, c2, 2'd1, {8'(k1), 8'(k2), 8'd0}, first, last)) ok = 0;
      for (int k3 = 0; k3 < 256; k3++) begin
        lf = rs_child(a, c2, k3);
        if (lf == 0) continue;
        if (lf >= leaves) begin
          ok = 0;
          continue;
        end
        if (!rs_node_ok(a, 1, lf, 2'd0, {8'(k1), 8'(k2), 8'(k3)}, first, last)) ok = 0;
        if (rs_leaf_cnt < MCK_NODES) begin
          rs_leaf_n[rs_leaf_cnt] = lf;
          rs_leaf_cnt++;
        end
        for (int x = 0; x < 64; x++) begin
          le = rs_leaf_entry(a, lf, x);
          if (!le[0]) continue;
          p = int'(le[32:9]);
          line = {8'(k1), 8'(k2), 8'(k3), 6'(x)};
          if (p < 1 || p >= mr_pool_lines) begin
            ok = 0;
            continue;
          end
          if (rs_ptr_cnt < MCK_LINES) begin
            rs_ptr_n[rs_ptr_cnt] = p;
            rs_ptr_cnt++;
          end
          if (tag_check(pool_line(p), mbeat(mr_tag_base + 30'(p * 16)), line, p) != "") ok = 0;
        end
      end
    end
  end
endtask

task automatic rs_base_ok(input int k, output bit ok);
  logic [29:0] tag;
  ok = 1;
  for (int j = 0; j < mr_p && ok; j++) begin
    tag = mr_tag_base + 30'((mr_pool_lines + rs_barea[k] * mr_p + j) * 16);
    if (tag_check(base_line(rs_barea[k], j), mbeat(tag), prot_line(j), 0) != "") ok = 0;
  end
endtask

function automatic bit rs_in_prefix(input logic [127:0] en);
  if (rs_chosen < 0) return 0;
  for (int e = 0; e < rs_pick[rs_chosen]; e++) if (rs_ent[rs_chosen][e] == en) return 1;
  return 0;
endfunction

// Expected choice for position p
task automatic rs_eval(input int p, input string what);
  bit ok, full;
  int i, g;
  string state;
  for (int s = 0; s < 2; s++) begin
    rs_sb_read(s, s);
    rs_prefix[s] = 0;
    rs_pick[s] = -1;
    rs_point_gen[s] = -1;
    if (!rs_ok[s]) continue;
    if (rs_bvalid[s]) begin
      rs_base_ok(s, ok);
      if (!ok) begin
        rs_why[s] = "base line tag";
        continue;
      end
    end
    for (int e = 0; e < rs_len[s]; e++) begin
      rs_walk(s, e, ok);
      if (!ok) break;
      rs_prefix[s] = e + 1;
    end
    i = rs_prefix[s] - p;
    full = 0;
    for (int e = 0; e < i; e++) if (rs_ent[s][e][3]) full = 1;
    if (i >= 0 && (rs_bvalid[s] || full)) begin
      rs_pick[s] = i;
      rs_point_gen[s] = i == 0 ? rs_bgen[s] : int'(rs_ent[s][i-1][47:32]);
    end
  end

  // Later boundary, then higher sequence
  rs_chosen = -1;
  if (rs_pick[0] >= 0 && rs_pick[1] >= 0) begin
    if (rs_point_gen[0] != rs_point_gen[1]) rs_chosen = rs_point_gen[0] > rs_point_gen[1] ? 0 : 1;
    else rs_chosen = rs_seq[0] > rs_seq[1] ? 0 : 1;
  end else if (rs_pick[0] >= 0) begin
    rs_chosen = 0;
  end else if (rs_pick[1] >= 0) begin
    rs_chosen = 1;
  end

  // Pool lines kept and dropped
  for (int q = 0; q < MCK_POOL; q++) begin
    rs_keep[q] = 0;
    rs_drop[q] = 0;
    rs_back[q] = 0;
  end
  rs_back_n = 0;
  for (int s = 0; s < 2; s++) begin
    if (!rs_ok[s]) continue;
    for (int e = 0; e < rs_len[s]; e++) begin
      rs_walk(s, e, ok);
      for (int n = 0; n < rs_ptr_cnt; n++) begin
        if (rs_in_prefix(rs_ent[s][e])) rs_keep[rs_ptr_n[n]] = 1;
        else rs_drop[rs_ptr_n[n]] = 1;
        // Intact entries of the chosen chain beyond the prefix come back
        if (s == rs_chosen && e >= rs_pick[s] && ok && !rs_back[rs_ptr_n[n]]) begin
          rs_back[rs_ptr_n[n]] = 1;
          rs_back_n++;
        end
      end
    end
  end

  // Memory at the chosen boundary
  if (rs_chosen >= 0) begin
    g = rs_point_gen[rs_chosen] + 1;
    check(u_ref.has_bsnap(g), $sformatf("%s: no snapshot of the boundary into generation %0d", what, g));
    for (int j = 0; j < mr_p; j++) rs_want[j] = snap_line(g, j);
  end
  for (int s = 0; s < 2; s++) begin
    state = rs_ok[s] ? "valid" : "invalid";
    if (rs_why[s] != "") state = {state, " (", rs_why[s], ")"};
    if (rs_chosen == s) state = {state, ", chosen"};
    $display("%s: slot %0d seq %0d chain %0d base %0b, valid prefix %0d, position %0d takes %0d (generation %0d), %s",
             what, s, rs_seq[s], rs_len[s], rs_bvalid[s], rs_prefix[s], p, rs_pick[s], rs_point_gen[s], state);
  end
endtask

// Newest valid slot, or -1
function automatic int rs_current();
  if (rs_ok[0] && (!rs_ok[1] || rs_seq[0] > rs_seq[1])) return 0;
  if (rs_ok[1]) return 1;
  return -1;
endfunction

// Every decode runs from this one process, because Verilator would otherwise
// inline the walks at each call site
bit    rs_req;
int    rs_req_kind;
int    rs_req_a;
int    rs_req_b;
string rs_req_what;
bit    rs_req_ok;

localparam int RS_DO_EVAL = 0;
localparam int RS_DO_FORMAT = 1;
localparam int RS_DO_WALK = 2;
localparam int RS_DO_SB = 3;

initial begin : rs_server
  rs_req = 0;
  forever begin
    wait (rs_req);
    case (rs_req_kind)
      RS_DO_EVAL:   rs_eval(rs_req_a, rs_req_what);
      RS_DO_FORMAT: rs_slots_formatted(rs_req_what);
      RS_DO_WALK:   rs_walk(rs_req_a, rs_req_b, rs_req_ok);
      default:      rs_sb_read(rs_req_a, rs_req_b);
    endcase
    rs_req = 0;
  end
end

task automatic rs_call(input int kind, input int a, input int b, input string what);
  wait (!rs_req);
  rs_req_kind = kind;
  rs_req_a = a;
  rs_req_b = b;
  rs_req_what = what;
  rs_req = 1;
  wait (!rs_req);
endtask

// -----------------------------------------------------------------------------
// Error log
// -----------------------------------------------------------------------------
task automatic rs_log_read();
  logic [31:0] st;
  int count, next, idx;
  reg_read(R_ERRLOG_STATUS, st);
  count = int'(st[6:0]);
  next = int'(st[13:8]);
  rs_log_n = 0;
  for (int i = count; i >= 1; i--) begin
    idx = (next - i + 64) % 64;
    reg_write(R_ERRLOG_INDEX, 32'(idx));
    reg_read(R_ERRLOG_DATA0, rs_log_d0[rs_log_n]);
    reg_read(R_ERRLOG_DATA0 + 12'h8, rs_log_d2[rs_log_n]);
    reg_read(R_ERRLOG_DATA0 + 12'hC, rs_log_d3[rs_log_n]);
    rs_log_n++;
  end
endtask

function automatic int rs_log_count(input int code);
  int n;
  n = 0;
  for (int i = 0; i < rs_log_n; i++) if (int'(rs_log_d0[i][7:0]) == code) n++;
  return n;
endfunction

// Newest entry with the code, or -1
function automatic int rs_log_find(input int code);
  for (int i = rs_log_n - 1; i >= 0; i--) if (int'(rs_log_d0[i][7:0]) == code) return i;
  return -1;
endfunction

// One entry with the code, its detail and a 36-bit address
task automatic rs_expect_entry(input int code, input int detail, input longint addr, input string what);
  int i;
  i = rs_log_find(code);
  check(rs_log_count(code) == 1, $sformatf("%s: %0d entries of event %0h, expected one", what,
        rs_log_count(code), code));
  if (i < 0) return;
  check(int'(rs_log_d0[i][31:16]) == detail, $sformatf("%s: event %0h detail %0d, expected %0d", what, code,
        rs_log_d0[i][31:16], detail));
  check({rs_log_d3[i][3:0], rs_log_d2[i]} == 36'(addr), $sformatf(
        "%s: event %0h address %h, expected %h", what, code, {rs_log_d3[i][3:0], rs_log_d2[i]}, 36'(addr)));
endtask

// -----------------------------------------------------------------------------
// Restore steps
// -----------------------------------------------------------------------------
// Layout of redo_start without the enable
task automatic rs_program(input int pages, input int ratio);
  prog_layout(pages, 32);
  prog_ratio(ratio);
  if (mck_consol != 0) reg_write(R_CONSOL_RATIO, 32'(mck_consol));
  prog_mram_sized(rs_pool, 0, 0);
endtask

// No MRAM write open and no superblock written for a while, so that the
// consolidation steps after a commit are over as well
task automatic rs_quiet(input string what);
  int n, quiet, last;
  n = 0;
  quiet = 0;
  last = sbw_n;
  while (quiet < 2000 && n < 400000) begin
    if (mp_wr_open != 0 || sbw_n != last) quiet = 0;
    else quiet++;
    last = sbw_n;
    @(posedge clk);
    n++;
  end
  check(quiet >= 2000, {what, ": MRAM writes never stopped"});
endtask

// Expectation before the trigger
task automatic rs_prepare(input int p, input bit running, input string what);
  logic [31:0] d;
  rs_quiet(what);
  rs_running = running;
  rs_gin0 = -1;
  if (running) begin
    reg_read(R_GIN, d);
    rs_gin0 = int'(d);
  end

  // A restore written while disabled starts first, and the start adds one to GEN
  reg_read(R_GEN, d);
  rs_gen0 = int'(d[15:0]);
  rs_gen_before = running ? rs_gen0 : rs_gen0 + 1;
  rs_pos = p;
  mck_watch_hold = 1;
  rs_call(RS_DO_EVAL, p, 0, what);
  for (int i = 0; i < DATA_LINES; i++) rs_before[i] = u_dram.peek_line(DATA_BASE + 36'(i * 64));
  rs_sbw0 = sbw_n;
  rs_recov0 = u_mon.recov_writes;
  rs_seen_status = 0;

  // The first restore superblock goes to the slot not chosen with S + 1
  rs_seq_top = 0;
  for (int s = 0; s < 2; s++) if (rs_valid[s] && rs_seq[s] > rs_seq_top) rs_seq_top = rs_seq[s];
  sbw_rs_first = rs_chosen >= 0 ? sbw_n : -1;
  sbw_rs_slot  = 1 - rs_chosen;
  sbw_rs_seq   = rs_seq_top + 1;
  irq_clear_all();
  reg_write(R_ERRLOG_CLEAR, 0);
  reg_write(R_PROG_ERR, 0);
endtask

// Restore command
task automatic rs_command(input int p, input string what);
  logic [31:0] d;
  reg_write(R_CMD, 32'h4 | (32'(p) << 12));
  wait_cycles(8);
  reg_read(R_PROG_ERR, d);
  check(d[7:0] == 0, $sformatf("%s: CMD.RESTORE refused with PROG_ERR %0d", what, d[7:0]));
  if (d[7:0] != 0) finish_test();
endtask

// Until RESTORE_DONE or RESTORE_FAILED with the quiesce released. A restore
// that has not begun after RS_START_WAIT cycles ends the wait early.
task automatic rs_wait_end(input string what);
  logic [31:0] st, iq;
  int n;
  n = 0;
  iq = 0;
  st = 0;
  while (n < RS_WAIT && (rs_seen_status || n < RS_START_WAIT)) begin
    reg_read(R_STATUS, st);
    if (st[RS_ST_RESTORE]) rs_seen_status = 1;
    reg_read(R_IRQ_STATUS, iq);
    if ((iq[RS_IRQ_DONE] || iq[RS_IRQ_FAILED]) && !st[RS_ST_RESTORE] && quiesce_req !== 1'b1) break;
    wait_cycles(32);
    n += 40;
  end
  check(iq[RS_IRQ_DONE] || iq[RS_IRQ_FAILED], $sformatf(
        "%s: no RESTORE_DONE or RESTORE_FAILED interrupt after %0d cycles (STATUS %h, restore %0s)", what, n,
        st, rs_seen_status ? "seen" : "never seen"));
  if (!(iq[RS_IRQ_DONE] || iq[RS_IRQ_FAILED])) finish_test();
  wait_cycles(16);
endtask

// Build slots formatted
task automatic rs_slots_formatted(input string what);
  int bad, leaves, node;
  bit leaf;
  logic [35:0] base, a;
  logic [127:0] sec;
  logic [31:0] pos;
  leaves = leaves_per_slot();
  bad = 0;
  for (int sl = 0; sl < 3; sl++) begin
    base = u_ref.cfg_meta_base + 36'(sl * u_ref.cfg_slot_pages * 4096);
    for (int n = 0; n < u_ref.cfg_int_nodes + leaves; n++) begin
      leaf = n >= u_ref.cfg_int_nodes;
      node = leaf ? n - u_ref.cfg_int_nodes : n;
      for (int k = 0; k < (leaf ? 32 : 64); k++) begin
        a = base + 36'(leaf ? u_ref.cfg_int_nodes * 1024 + node * 512 : node * 1024) + 36'(k * 16);
        pos = {leaf ? 2'd0 : 2'd1, 24'(node), 6'(k)};
        sec = u_dram.peek_beat(a);
        if (sec !== {~crc32c_beat16(32'hFFFF_FFFF, {pos, 96'd0}), 96'd0}) begin
          bad++;
          if (bad <= 2) $display("%s: build slot %0d sector at %h holds %h", what, sl, a, sec);
        end
      end
    end
  end
  check(bad == 0, $sformatf("%s: %0d build slot sectors not formatted", what, bad));
endtask

// Models take the restored state
task automatic rs_adopt();
  logic [31:0] gin, gen, st;

  // A GEN read of the watcher still under way lands before the snapshot below
  mck_watch_seen = u_ref.adv_count;
  wait_cycles(12);
  reg_read(R_GIN, gin);
  reg_read(R_GEN, gen);
  reg_read(R_STATUS, st);
  u_ref.resync();
  u_ref.enabled = 1;
  u_ref.cur_gin = int'(gin);
  u_ref.start_gin = int'(gin);
  u_ref.stamp = int'(st[22:16]);
  u_ref.gen = int'(gen[15:0]);
  u_ref.trie_lost = 0;
  u_ref.redo_forced = 0;
  u_ref.rb_depth = 0;
  u_ref.rb_expect_fail = 0;
  u_ref.skip_advance = 0;
  u_ref.ret_n = 0;
  for (int i = 0; i < 16; i++) u_ref.snap_used[i] = 0;
  for (int i = 0; i < SNAP_LINES; i++) begin
    u_ref.pred_gin[i]  = -1;
    u_ref.pred_prev[i] = -1;
    u_ref.touch_gin[i] = -1;
  end
  u_ref.push_interval();
  u_ref.gen_told(1);
  u_ref.take_snapshot();
  u_ref.adv_gin = int'(gin);
  u_ref.boundary_seen(int'(gen[15:0]));
  bnd_adv[int'(gen[15:0])%64] = u_ref.adv_count;
  bnd_gen[int'(gen[15:0])%64] = int'(gen[15:0]);
  mck_last_gen = int'(gen[15:0]);
  mck_watch_seen = u_ref.adv_count;
  mck_watch_hold = 0;

  // The ring position after a restore is not fixed, so the monitor learns it again
  wait_cycles(2);
  u_mon.clear_log();
endtask

// RESTORE_STATUS and RESTORE_SEQ against the decoder's choice
task automatic rs_status_check(input string what);
  logic [31:0] st, want, seq;
  int other;
  reg_read(R_RESTORE_STATUS, st);
  want = 0;
  want[23:20] = 4'(rs_pos);
  if (rs_chosen < 0) begin
    want[1:0] = 2'd3;
    want[18:16] = 3'd1;
    check((st & 32'h00F7_0003) == want, $sformatf("%s: RESTORE_STATUS %h, expected failed with detail 1 and position %0d",
          what, st, rs_pos));
    return;
  end
  other = 1 - rs_chosen;
  want[1:0] = 2'd2;
  want[2] = 1'(rs_chosen);
  want[5:3] = 3'(rs_pick[rs_chosen]);
  want[8:6] = 3'(rs_len[rs_chosen]);
  want[11:9] = 3'(rs_prefix[rs_chosen]);
  if (rs_pick[other] >= 0) begin
    want[12] = 1;
    want[15:13] = 3'(rs_pick[other]);
  end
  check(st[23:0] == want[23:0], $sformatf("%s: RESTORE_STATUS %h, expected %h", what, st, want));
  reg_read(R_RESTORE_SEQ_LO, seq);
  check(seq == 32'(rs_seq[rs_chosen]), $sformatf("%s: RESTORE_SEQ_LO %0d, chosen sequence %0d", what, seq,
        rs_seq[rs_chosen]));
endtask

// Checks after the restore
task automatic rs_finish(input string what, input int gin_step);
  logic [31:0] d, iq;
  int other, bad, gen_want, last_ok;
  bit prot;
  rs_wait_end(what);
  rs_status_check(what);
  rs_log_read();
  reg_read(R_IRQ_STATUS, iq);
  other = 1 - rs_chosen;

  // No recovery point
  if (rs_chosen < 0) begin
    rs_expect_entry(RS_EV_FAILED, 1, 0, what);
    check(rs_log_count(RS_EV_DONE) == 0, {what, ": RESTORE_DONE without a recovery point"});
    check(iq[RS_IRQ_FAILED] && !iq[RS_IRQ_DONE], $sformatf("%s: IRQ_STATUS %h", what, iq));
    check(sbw_n == rs_sbw0, $sformatf("%s: %0d superblock writes", what, sbw_n - rs_sbw0));
    check(u_mon.recov_writes == rs_recov0, $sformatf("%s: %0d DRAM writes", what, u_mon.recov_writes - rs_recov0));
    bad = 0;
    for (int i = 0; i < DATA_LINES; i++)
    if (u_dram.peek_line(DATA_BASE + 36'(i * 64)) !== rs_before[i]) bad++;
    check(bad == 0, $sformatf("%s: %0d lines changed by a failed restore", what, bad));
    mck_watch_hold = 0;
    return;
  end

  // Events and interrupts
  rs_expect_entry(RS_EV_DONE, rs_pick[rs_chosen], rs_seq[rs_chosen], {what, ": RESTORE_DONE"});
  if (rs_pick[other] >= 0) rs_expect_entry(RS_EV_OTHER, rs_pick[other], rs_seq[other], {what, ": RESTORE_OTHER"});
  else check(rs_log_count(RS_EV_OTHER) == 0, {what, ": RESTORE_OTHER for a slot without a recovery point"});
  check(rs_log_count(RS_EV_FAILED) == 0, {what, ": RESTORE_FAILED"});
  check(iq[RS_IRQ_DONE] && !iq[RS_IRQ_FAILED], $sformatf("%s: IRQ_STATUS %h", what, iq));
  check(irq === 1'b1, {what, ": o_irq low with RESTORE_DONE enabled"});
  check(rs_seen_status, {what, ": STATUS.RESTORE never seen during the restore"});

  // Protected lines and the rest of the window
  bad = 0;
  for (int j = 0; j < mr_p; j++) begin
    if (u_dram.peek_line({prot_line(j), 6'd0}) !== rs_want[j]) begin
      bad++;
      if (bad <= 2) $display("%s: line %h holds %h, the recovery point %h", what, {prot_line(j), 6'd0},
                             u_dram.peek_line({prot_line(j), 6'd0}), rs_want[j]);
    end
  end
  check(bad == 0, $sformatf("%s: %0d protected lines differ from the recovery point", what, bad));
  bad = 0;
  for (int i = 0; i < DATA_LINES; i++) begin
    prot = u_ref.is_protected(DATA_BASE + 36'(i * 64));
    if (!prot && u_dram.peek_line(DATA_BASE + 36'(i * 64)) !== rs_before[i]) bad++;
  end
  check(bad == 0, $sformatf("%s: %0d unprotected lines changed", what, bad));
  rs_call(RS_DO_FORMAT, 0, 0, what);

  // Registers
  reg_expect(R_CTRL, 1, 32'h1, {what, ": CTRL.ENABLE"});
  reg_expect(R_STATUS, 32'h0000_0101, 32'h007F_0FFF, {what, ": STATUS"});
  reg_read(R_GIN, d);
  if (rs_running && gin_step >= 0)
    check(int'(d) == rs_gin0 + gin_step, $sformatf("%s: GIN %0d, expected %0d", what, d, rs_gin0 + gin_step));
  else check(d != 0, {what, ": GIN 0 after the restore"});
  reg_read(R_GEN, d);
  gen_want = 1 + (rs_gen_before > rs_point_gen[rs_chosen] ? rs_gen_before : rs_point_gen[rs_chosen]);
  check(int'(d[15:0]) == gen_want, $sformatf(
        "%s: GEN %0d after a restore to the end of generation %0d from GEN %0d, expected %0d", what, d[15:0],
        rs_point_gen[rs_chosen], rs_gen_before, gen_want));

  // Superblocks of the restore, the slot not chosen first, from their write data.
  // Consolidation steps or an apply of the restored chain may follow them.
  check(sbw_n - rs_sbw0 >= 2, $sformatf("%s: %0d superblock writes, expected two", what, sbw_n - rs_sbw0));
  if (sbw_n - rs_sbw0 >= 2) begin
    check(sbw_slot[rs_sbw0%MCK_SBLOG] == other && sbw_slot[(rs_sbw0+1)%MCK_SBLOG] == rs_chosen &&
          sbw_resp[rs_sbw0%MCK_SBLOG] == 0 && sbw_resp[(rs_sbw0+1)%MCK_SBLOG] == 0, $sformatf(
          "%s: superblocks to slots %0d, %0d (responses %0d, %0d), chosen slot %0d", what,
          sbw_slot[rs_sbw0%MCK_SBLOG], sbw_slot[(rs_sbw0+1)%MCK_SBLOG], sbw_resp[rs_sbw0%MCK_SBLOG],
          sbw_resp[(rs_sbw0+1)%MCK_SBLOG], rs_chosen));
    rs_call(RS_DO_SB, 2, -1 - rs_sbw0, what);
    rs_call(RS_DO_SB, 3, -1 - (rs_sbw0 + 1), what);
    for (int k = 2; k < 4; k++) begin
      check(rs_ok[k], $sformatf("%s: restore superblock %0d invalid (%s)", what, k - 1, rs_why[k]));
      if (!rs_ok[k]) continue;
      check(rs_len[k] == rs_pick[rs_chosen] && rs_bvalid[k] == rs_bvalid[rs_chosen] &&
            (!rs_bvalid[k] || (rs_barea[k] == rs_barea[rs_chosen] && rs_bgen[k] == rs_bgen[rs_chosen])),
            $sformatf("%s: restore superblock %0d chain %0d base %0b area %0d, chosen prefix %0d base %0b area %0d",
                      what, k - 1, rs_len[k], rs_bvalid[k], rs_barea[k], rs_pick[rs_chosen], rs_bvalid[rs_chosen],
                      rs_barea[rs_chosen]));
      for (int e = 0; e < rs_pick[rs_chosen] && e < rs_len[k]; e++)
        check(rs_ent[k][e] == rs_ent[rs_chosen][e], $sformatf("%s: restore superblock %0d entry %0d %h, chosen %h",
              what, k - 1, e, rs_ent[k][e], rs_ent[rs_chosen][e]));
      check(rs_head[k] == rs_head[rs_chosen] && rs_tail[k] == rs_tail[rs_chosen], $sformatf(
            "%s: restore superblock %0d head %h tail %h, chosen free list %h %h", what, k - 1, rs_head[k],
            rs_tail[k], rs_head[rs_chosen], rs_tail[rs_chosen]));
    end
    check(rs_seq[2] == rs_seq_top + 1 && rs_seq[3] == rs_seq_top + 2, $sformatf(
          "%s: sequences %0d (slot not chosen) and %0d (chosen slot), expected %0d and %0d", what, rs_seq[2],
          rs_seq[3], rs_seq_top + 1, rs_seq_top + 2));
  end

  // Registers against the newest superblock that completed without error
  rs_quiet({what, ": after the restore"});
  last_ok = -1;
  for (int k = rs_sbw0; k < sbw_n; k++) if (sbw_resp[k%MCK_SBLOG] == 0) last_ok = k;
  if (last_ok >= 0) begin
    rs_call(RS_DO_SB, 4, -1 - last_ok, what);
    reg_expect(R_SB_SEQ_LO, 32'(rs_seq[4]), 32'hFFFF_FFFF, {what, ": SB_SEQ"});
    reg_read(R_REDO_STATUS, d);
    check(int'(d[2:0]) == rs_len[4] && d[3] == rs_bvalid[4] && int'(d[12]) == sbw_slot[last_ok%MCK_SBLOG],
          $sformatf("%s: REDO_STATUS %h, newest superblock %0d with chain %0d base %0b in slot %0d", what, d,
                    rs_seq[4], rs_len[4], rs_bvalid[4], sbw_slot[last_ok%MCK_SBLOG]));
  end

  // The first two superblocks written without error after the restore's hold
  // the restored chain and, from head to tail, every line of the intact
  // dropped entries and no kept line
  if (rs_back_n > 0) begin
    int seen;
    seen = 0;
    for (int w = rs_sbw0 + 2; w < sbw_n && seen < 2; w++) begin
      logic [31:0] head_was, limit_was;
      if (sbw_resp[w%MCK_SBLOG] != 0) continue;
      seen++;
      rs_call(RS_DO_SB, 4, -1 - w, what);
      check(rs_ok[4] && rs_len[4] == rs_pick[rs_chosen] && rs_head[4] == rs_head[rs_chosen], $sformatf(
            "%s: superblock %0d after the restore: valid %0b chain %0d head %h, expected chain %0d head %h", what,
            seen, rs_ok[4], rs_len[4], rs_head[4], rs_pick[rs_chosen], rs_head[rs_chosen]));
      head_was = sb_head[0];
      limit_was = sb_limit[0];
      sb_head[0] = rs_head[4];
      sb_limit[0] = rs_tail[4];
      free_collect(0);
      sb_head[0] = head_was;
      sb_limit[0] = limit_was;
      bad = 0;
      for (int q = 1; q < mr_pool_lines; q++) if (rs_back[q] && !rs_keep[q] && !free_mark[q]) bad++;
      check(bad == 0, $sformatf("%s: %0d of %0d pool lines of dropped entries not free after the restore", what,
                                bad, rs_back_n));
      bad = 0;
      for (int q = 1; q < mr_pool_lines; q++) if (rs_keep[q] && free_mark[q]) bad++;
      check(bad == 0, $sformatf("%s: %0d kept pool lines free after the restore", what, bad));
    end
    check(seen == 2, $sformatf("%s: %0d superblocks after the restore's, expected two", what, seen));
  end

  sbw_rs_first = -1;

  // Full MRAM check
  mck_check_older = 1;
  mram_check({what, ": after the restore"}, 1);
  rs_adopt();
endtask

// At a ratio of 2 the copier starts one advance after the boundary
task automatic rs_boundary(input string what, output int g);
  next_boundary(what, g);
  checkpoint();
endtask

// Writes, boundary and commit after a restore
task automatic rs_resume(input string what);
  int c0, g;
  cnt_read(CNT_COMMITS, c0);
  redo_traffic(96, 6);
  l2_idle();
  compare_dram({what, ": writes after the restore"});
  rs_boundary({what, ": boundary after the restore"}, g);
  wait_commits(c0 + 1, 400000, {what, ": commit after the restore"});
  mram_check({what, ": commit after the restore"}, 1);
  check(newest_gen() == g - 1, $sformatf("%s: newest entry %0d after the commit, expected %0d", what,
        newest_gen(), g - 1));
endtask

// Start and commits
task automatic rs_chain(input int commits, input int writes);
  int g;
  redo_start_or_stop(RS_PAGES, RS_RATIO, rs_pool, 0);
  for (int k = 0; k < commits; k++) begin
    redo_traffic(writes, writes / 16);
    rs_boundary($sformatf("boundary %0d", k + 1), g);
    wait_commits(k + 1, 400000, $sformatf("commit %0d", k + 1));
  end
  l2_idle();
  wait_redo_quiet(200000, "before the restore");
  mram_check("before the restore", 1);
endtask

// Power loss of one kind at a random point: in traffic, after a boundary, or
// in the arena writes of a commit
task automatic rs_loss_kind(input int kind, input string what);
  int g;
  redo_traffic(48 + urand(64), 4);
  if (kind > 0) begin
    next_boundary({what, ": boundary before the loss"}, g);
    redo_traffic(16 + urand(32), 2);
    checkpoint();
  end
  if (kind == 2) wait_mram_aw(MSRC_COMMIT, arena_addr(0), arena_addr(8), 400000, what);
  wait_cycles(kind == 1 ? urand(3000) : urand(300));
  $display("%s: power loss of kind %0d at cycle %0d", what, kind, cycle);
  power_loss(10);
endtask

// Seeds 1 to 3 take each kind once
task automatic rs_loss_at_random(input string what);
  rs_loss_kind(seed % 3, what);
endtask

// -----------------------------------------------------------------------------
// restore_power_loss
// -----------------------------------------------------------------------------
task automatic t_restore_power_loss();
  int rounds, g;
  redo_start_or_stop(RS_PAGES, RS_RATIO, 0, 0);
  set_dram_random(1);
  set_l2_random(1);
  u_mram.set_timing(4, 40, 20, 1);
  rounds = 2 + urand(3);
  for (int k = 0; k < rounds; k++) begin
    redo_traffic(64 + urand(128), urand(8));
    rs_boundary($sformatf("round %0d", k), g);
    wait_commits(k + 1, 400000, $sformatf("round %0d", k));
  end
  rs_loss_at_random("power loss");
  mram_check("after the power loss", 1);

  // Restore while disabled
  rs_program(RS_PAGES, RS_RATIO);
  reg_expect(R_CTRL, 0, 32'h1, "CTRL.ENABLE after the power loss");
  rs_prepare(0, 0, "power loss");
  check(rs_chosen >= 0, "no recovery point after the power loss");
  check(rs_chosen < 0 || rs_pick[rs_chosen] == rs_prefix[rs_chosen], "position 0 did not take the newest point");
  rs_command(0, "power loss");
  rs_finish("power loss", -1);
  rs_resume("power loss");
  set_dram_random(0);
  set_l2_random(0);
  u_mram.set_timing(10, 10, 0, 0);
  redo_end("restore_power_loss");
endtask

// -----------------------------------------------------------------------------
// restore_loss_before_sb
// -----------------------------------------------------------------------------
task automatic t_restore_loss_before_sb();
  int g, n, arena0, cur;
  longint seq_before;
  rs_chain(2, 96);
  seq_before = sb_seq[sb_cur];
  redo_traffic(64, 4);
  arena0 = mp_aw[MSRC_COMMIT];
  mram_block_sb = 1;
  rs_boundary("lost commit", g);
  n = 0;
  while (!(m_awvalid && m_sb_blocked) && n < 400000) begin
    @(posedge clk);
    n++;
  end
  check(m_awvalid && m_sb_blocked, "no superblock write came");
  check(mp_aw[MSRC_COMMIT] > arena0, "no arena write before the superblock");
  power_loss(10);
  mram_block_sb = 0;
  mram_check("after the power loss", 1);
  rs_program(RS_PAGES, RS_RATIO);
  rs_prepare(0, 0, "loss before the superblock");
  cur = rs_current();
  check(rs_chosen >= 0 && rs_seq[rs_chosen] == seq_before, $sformatf(
        "the superblock before the lost one (%0d) gives no point or is not chosen", seq_before));
  check(cur >= 0 && rs_seq[cur] == seq_before, "the lost superblock is current");
  rs_command(0, "loss before the superblock");
  rs_finish("loss before the superblock", -1);
  rs_resume("loss before the superblock");
  redo_end("restore_loss_before_sb");
endtask

// -----------------------------------------------------------------------------
// restore_corrupt_node, restore_corrupt_tag, restore_corrupt_sb, restore_corrupt_ring
// -----------------------------------------------------------------------------
localparam int RS_NODE = 0;
localparam int RS_TAG = 1;
localparam int RS_SB = 2;
localparam int RS_RING = 3;

task automatic rs_corrupt_run(input int kind, input bit loss, input string name);
  int cur, len, a, lf, p, ring_k, bad;
  int ring_ptr[15];
  bit found;
  logic [31:0] d0, addr;
  logic [511:0] ring_d;
  rs_chain(3, 96);
  redo_traffic(64, 4);
  l2_idle();
  rs_call(RS_DO_EVAL, 0, 0, {name, ": before the corruption"});
  cur = rs_current();
  if (cur < 0) begin
    check(0, {name, ": no valid superblock before the corruption"});
    finish_test();
  end
  len = rs_len[cur];
  check(len >= 2 && rs_prefix[cur] == len, $sformatf("%s: chain %0d with valid prefix %0d before the corruption",
        name, len, rs_prefix[cur]));
  if (len < 2) finish_test();
  ring_k = -1;

  // Corruption
  case (kind)
    RS_NODE: begin
      rs_call(RS_DO_WALK, cur, len - 1, name);
      a  = int'(rs_ent[cur][len-1][6:4]);
      lf = rs_leaf_n[urand(rs_leaf_cnt > 0 ? rs_leaf_cnt : 1)];
      u_mram.flip_bits(36'(node_addr(a, 1, lf)) + 36'(urand(32) * 16), urand(128), 1);
      $display("%s: leaf %0d of arena %0d corrupted", name, lf, a);
    end
    RS_TAG: begin
      rs_call(RS_DO_WALK, cur, len - 1, name);
      p = rs_ptr_n[urand(rs_ptr_cnt > 0 ? rs_ptr_cnt : 1)];
      u_mram.flip_bits(36'(mr_tag_base) + 36'(p * 16), urand(128), 1);
      $display("%s: tag of pool line %0d corrupted", name, p);
    end
    RS_SB: begin
      u_mram.flip_bits(36'(cur * 4096 + (1 + urand(14)) * 16), urand(128), 1);
      $display("%s: superblock in slot %0d corrupted", name, cur);
    end
    default: begin
      ring_k = (int'(rs_head[cur][30:4]) + 1) % ring_lines();
      check(places_between(rs_head[cur], rs_limit[cur]) > 45, $sformatf("%s: %0d free places", name,
            places_between(rs_head[cur], rs_limit[cur])));
      ring_d = ring_line(ring_k);
      for (int w = 0; w < 15; w++) ring_ptr[w] = int'(ring_d[32*w+:24]);
      u_mram.flip_bits(36'(mr_ring_base) + 36'(ring_k * 64 + urand(60)), urand(8), 1);
      $display("%s: ring line %0d corrupted", name, ring_k);
    end
  endcase

  // The older slot still names the corrupt structures until the restore rewrites it
  mck_check_older = kind == RS_RING;
  if (loss) begin
    power_loss(10);
    rs_program(RS_PAGES, RS_RATIO);
  end
  rs_prepare(0, !loss, name);
  case (kind)
    RS_NODE, RS_TAG: begin
      check(rs_prefix[cur] == len - 1, $sformatf("%s: valid prefix %0d of %0d", name, rs_prefix[cur], len));
      check(rs_chosen >= 0 && rs_point_gen[rs_chosen] == int'(rs_ent[cur][len-2][47:32]), $sformatf(
            "%s: the point before the corrupt entry (generation %0d) is not chosen", name,
            rs_ent[cur][len-2][47:32]));
    end
    RS_SB: begin
      check(!rs_ok[cur], {name, ": corrupt superblock still valid"});
      check(rs_chosen == 1 - cur && rs_pick[1-cur] == rs_len[1-cur], {name, ": the older slot is not chosen"});
    end
    default: begin
      check(rs_chosen == cur && rs_pick[cur] == len, {name, ": a bad ring line changed the choice"});
    end
  endcase
  rs_command(0, name);
  rs_finish(name, loss ? -1 : 1);

  // Bad ring line skipped after the restore
  if (kind == RS_RING) begin
    for (int i = 0; i < 320; i++) write_rand_line(i % 16, {prot_line((i * 3) % mr_p), 6'd0});
    l2_idle();
    rs_resume(name);
    find_event(EV_RING_LINE_BAD, -1, 64, found, d0, addr);
    check(found, {name, ": no RING_LINE_BAD"});
    check(!found || addr == 32'(mr_ring_base) + 32'(ring_k * 64), $sformatf(
          "%s: RING_LINE_BAD at %h, corrupt line at %h", name, addr, 32'(mr_ring_base) + 32'(ring_k * 64)));
    expect_counter(CNT_RING_BAD, 1, {name, ": ring lines skipped"});
    bad = 0;
    for (int w = 0; w < 15; w++) if (ring_ptr[w] > 0 && ring_ptr[w] < MCK_POOL && ref_pool[ring_ptr[w]]) bad++;
    check(bad == 0, $sformatf("%s: %0d pointers of the bad ring line handed out", name, bad));
  end else begin
    rs_resume(name);
  end
endtask

task automatic t_restore_corrupt_node();
  rs_corrupt_run(RS_NODE, 1, "corrupt node");
  redo_end("restore_corrupt_node");
endtask

task automatic t_restore_corrupt_tag();
  rs_corrupt_run(RS_TAG, 0, "corrupt tag");
  redo_end("restore_corrupt_tag");
endtask

// Then both slots corrupt: no recovery point, and DRAM is left alone
task automatic t_restore_corrupt_sb();
  rs_corrupt_run(RS_SB, 0, "corrupt superblock");
  redo_end("restore_corrupt_sb");
  redo_traffic(32, 0);
  l2_idle();
  wait_redo_quiet(200000, "before the failing restore");
  mck_check_older = 0;
  mck_on = 0;
  for (int s = 0; s < 2; s++) u_mram.flip_bits(36'(s * 4096 + 16), 7 + s, 1);
  rs_prepare(0, 1, "both superblocks corrupt");
  check(rs_chosen < 0, "a recovery point with both superblocks corrupt");
  rs_command(0, "both superblocks corrupt");
  rs_finish("both superblocks corrupt", -1);
  compare_dram("after the failed restore");
  end_checks();
endtask

task automatic t_restore_corrupt_ring();
  rs_corrupt_run(RS_RING, 1, "corrupt ring line");
  redo_end("restore_corrupt_ring");
endtask

// -----------------------------------------------------------------------------
// restore_position
// -----------------------------------------------------------------------------
task automatic t_restore_position();
  int cur, len;
  rs_chain(3, 96);
  redo_traffic(64, 4);
  l2_idle();
  rs_prepare(1, 1, "position 1");
  cur = rs_current();
  len = cur >= 0 ? rs_len[cur] : 0;
  check(len >= 2 && rs_chosen >= 0 && rs_point_gen[rs_chosen] == int'(rs_ent[cur][len-2][47:32]), $sformatf(
        "position 1 with a chain of %0d does not take the point one entry shorter", len));
  rs_command(1, "position 1");
  rs_finish("position 1", 1);
  rs_resume("position 1");
  redo_end("restore_position");

  // Position past every point
  redo_traffic(32, 0);
  l2_idle();
  wait_redo_quiet(200000, "before position 15");
  rs_prepare(15, 1, "position 15");
  check(rs_chosen < 0, "position 15 finds a recovery point");
  rs_command(15, "position 15");
  rs_finish("position 15", -1);
  compare_dram("after position 15");
  end_checks();
endtask

// -----------------------------------------------------------------------------
// restore_escalate
// -----------------------------------------------------------------------------
task automatic t_restore_escalate();
  int pick, rb0;
  bit found;
  logic [31:0] d0, addr, st;
  logic [35:0] rec;
  rs_chain(2, 96);

  // The interval is not the first of its generation, so the rollback crosses no redo boundary
  reg_read(R_STATUS, st);
  check(st[22:16] != 0, "escalation: the rollback target starts a generation");
  for (int i = 0; i < 40; i++) write_rand_line(i % 16, {prot_line(urand(mr_p)), 6'd0});
  l2_idle();
  wait_redo_quiet(200000, "before the rollback");
  pick = u_mon.h_n - 1 - urand(8);
  rec = u_mon.h_pos[pick%8192];
  check(u_mon.h_gin[pick%8192] == u_ref.cur_gin, "record picked outside the newest interval");
  u_dram.flip_bits(rec, 128 + urand(512), 1);
  rs_prepare(0, 1, "escalation");
  rb0 = u_ref.rb_done;
  u_ref.rb_depth = 1;
  u_ref.rb_expect_fail = 1;
  reg_write(R_CMD, 32'h102);
  rs_finish("escalation", -1);

  // Record failure events
  find_event(EV_RECORD_BAD, -1, 64, found, d0, addr);
  check(found && d0[16], "escalation: no RECORD_BAD with the CRC bit");
  check(!found || addr == rec[31:0], $sformatf("escalation: RECORD_BAD at %h, record at %h", addr, rec));
  expect_event(EV_ROLLBACK_ESCALATE, -1, "escalation");
  expect_no_event(EV_ROLLBACK_DONE, "escalation");
  irq_expect(IRQ_ROLLBACK_FAILED, 1, "escalation");
  check(u_ref.rb_done == rb0, "escalation: the model saw a finished rollback");
  rs_resume("escalation");
  redo_end("restore_escalate");
endtask

// -----------------------------------------------------------------------------
// restore_policy_redo
// -----------------------------------------------------------------------------
task automatic t_restore_policy_redo();
  bit found;
  logic [31:0] d0, a;
  rs_chain(3, 96);
  redo_traffic(64, 4);
  l2_idle();
  for (int c = 0; c < 4; c++) reg_write(R_POLICY0 + 12'(4 * c), 32'(ACT_LOG));

  // REDO policy of class 1, position 1
  reg_write(R_POLICY0 + 12'd4, 32'(ACT_REDO) | 32'h100);
  rs_prepare(1, 1, "REDO policy");
  u_err.pulse(2, 1);
  rs_finish("REDO policy", 1);
  find_event(EV_ERR_INTAKE, -1, 64, found, d0, a);
  check(found && d0[11:8] == 4'd2 && d0[13:12] == 2'd1, $sformatf("REDO policy: ERR_INTAKE entry %h", d0));
  expect_no_event(EV_ROLLBACK_REFUSED, "REDO policy");
  irq_expect(IRQ_ROLLBACK_FAILED, 0, "REDO policy");
  rs_resume("REDO policy");
  redo_end("restore_policy_redo");
endtask

// -----------------------------------------------------------------------------
// restore_error_during
// -----------------------------------------------------------------------------
// Until the restore has issued n MRAM reads, with the quiesce still up
task automatic rs_wait_reads(input int n, input string what);
  int ar0, t;
  ar0 = u_mram.n_ar[0] + u_mram.n_ar[1] + u_mram.n_ar[2] + u_mram.n_ar[3];
  t = 0;
  while (u_mram.n_ar[0] + u_mram.n_ar[1] + u_mram.n_ar[2] + u_mram.n_ar[3] < ar0 + n && t < RS_START_WAIT) begin
    @(posedge clk);
    t++;
  end
  check(t < RS_START_WAIT, {what, ": the restore issued no MRAM reads"});
  check(quiesce_req === 1'b1, {what, ": no quiesce while the restore reads"});
endtask

task automatic t_restore_error_during();
  bit found;
  logic [31:0] d0, a;
  int cur;
  rs_chain(3, 96);
  redo_traffic(64, 4);
  l2_idle();
  for (int c = 0; c < 4; c++) reg_write(R_POLICY0 + 12'(4 * c), 32'(ACT_LOG));
  reg_write(R_POLICY0 + 12'd8, 32'(ACT_REDO) | 32'h100);

  // Deeper REDO request restarts
  u_mram.set_timing(60, 60, 0, 0);
  rs_prepare(1, 1, "deeper request");
  cur = rs_current();
  check(rs_chosen >= 0 && cur >= 0 && rs_pick[rs_chosen] == rs_len[cur] - 1, "deeper request: no shorter point");
  rs_command(0, "deeper request");
  rs_wait_reads(8, "deeper request");
  u_err.pulse(5, 2);
  rs_finish("deeper request", 1);
  find_event(EV_ERR_INTAKE, -1, 64, found, d0, a);
  check(found && d0[11:8] == 4'd5 && d0[13:12] == 2'd2, $sformatf("deeper request: ERR_INTAKE entry %h", d0));
  u_mram.set_timing(10, 10, 0, 0);
  rs_resume("deeper request");

  // IRQ event during a restore
  redo_traffic(64, 4);
  l2_idle();
  wait_redo_quiet(200000, "before the second restore");
  reg_write(R_POLICY0, 32'(ACT_IRQ));
  u_mram.set_timing(60, 60, 0, 0);
  rs_prepare(0, 1, "IRQ event");
  rs_command(0, "IRQ event");
  rs_wait_reads(8, "IRQ event");
  u_err.pulse(6, 0);
  rs_finish("IRQ event", 1);
  find_event(EV_ERR_INTAKE, -1, 64, found, d0, a);
  check(found && d0[11:8] == 4'd6 && d0[13:12] == 2'd0, $sformatf("IRQ event: ERR_INTAKE entry %h", d0));
  irq_expect(IRQ_ERR_EVENT, 1, "IRQ event");
  u_mram.set_timing(10, 10, 0, 0);
  rs_resume("IRQ event");
  redo_end("restore_error_during");
endtask

// -----------------------------------------------------------------------------
// restore_loss_rounds
// -----------------------------------------------------------------------------
// Rounds of random traffic, a power loss at a random point and a restore from
// the disabled state, each round starting from the memory the last one restored
localparam int RS_LOSS_ROUNDS = 5;

task automatic t_restore_loss_rounds();
  int c, n, g;
  string name;

  // Restores from the disabled state keep the chosen superblock's free list
  // and run no ring format (10.12). With the default pool of 3P + 1, seed 4
  // met the limit in the first copy after its last restore and aborted that
  // checkpoint on exhaustion (10.6, 10.8).
  rs_pool = 6 * RS_PAGES * 64 + 1;
  redo_start_or_stop(RS_PAGES, RS_RATIO, rs_pool, 0);
  set_dram_random(1);
  set_l2_random(1);
  u_mram.set_timing(4, 40, 20, 1);
  for (int r = 0; r < RS_LOSS_ROUNDS; r++) begin
    name = $sformatf("round %0d", r);
    cnt_read(CNT_COMMITS, c);
    n = 1 + urand(2);
    for (int k = 0; k < n; k++) begin
      redo_traffic(48 + urand(128), urand(8));
      rs_boundary($sformatf("%s boundary %0d", name, k), g);
      wait_commits(c + k + 1, 400000, $sformatf("%s commit %0d", name, k));
    end
    rs_loss_kind(urand(3), name);
    mram_check({name, ": after the power loss"}, 1);
    rs_program(RS_PAGES, RS_RATIO);
    rs_prepare(0, 0, name);
    check(rs_chosen >= 0, {name, ": no recovery point after the power loss"});
    rs_command(0, name);
    rs_finish(name, -1);
    if (errors != 0) break;
  end
  rs_resume("last round");
  set_dram_random(0);
  set_l2_random(0);
  u_mram.set_timing(10, 10, 0, 0);
  rs_pool = 0;
  redo_end("restore_loss_rounds");
endtask

// -----------------------------------------------------------------------------
// restore_corrupt_hour
// -----------------------------------------------------------------------------
// A commit whose last step merges the previous minute into the current hour,
// then a bad leaf in the merged hour. The older slot still lists the inputs
// of the merge and ends at the same redo boundary, so the restore takes it.
localparam int RS_HOUR_COMMITS = 10;

// Hour entry of the current slot made by a merge since the older slot, or -1
function automatic int rs_merged_hour(input int cur);
  int old;
  bit same, input_seen;
  old = 1 - cur;
  if (!rs_ok[old]) return -1;
  for (int e = 0; e < rs_len[cur]; e++) begin
    if (rs_ent[cur][e][2:1] != 2'd2) continue;
    same = 0;
    input_seen = 0;
    for (int f = 0; f < rs_len[old]; f++) begin
      if (rs_ent[old][f] == rs_ent[cur][e]) same = 1;
      if (rs_ent[old][f][2:1] == 2'd2 && rs_ent[old][f][31:16] == rs_ent[cur][e][31:16] &&
          rs_ent[old][f][47:32] < rs_ent[cur][e][47:32])
        input_seen = 1;
    end
    if (!same && input_seen) return e;
  end
  return -1;
endfunction

task automatic t_restore_corrupt_hour();
  int g, cur, old, e, a, lf;
  string name;
  name = "corrupt merged hour";
  if (CONSOLIDATOR_EN == 0) begin
    check(0, "restore_corrupt_hour needs the consolidator");
    return;
  end

  // One second per minute and three minutes per hour, so no apply follows the merge
  mck_consol = 32'h0301;
  redo_start_or_stop(RS_PAGES, RS_RATIO, 0, 0);
  e = -1;
  cur = -1;
  for (int k = 0; k < RS_HOUR_COMMITS && e < 0; k++) begin
    redo_traffic(96, 6);
    rs_boundary($sformatf("boundary %0d", k + 1), g);
    wait_commits(k + 1, 400000, $sformatf("commit %0d", k + 1));
    l2_idle();
    rs_quiet($sformatf("commit %0d", k + 1));
    rs_call(RS_DO_EVAL, 0, 0, $sformatf("after commit %0d", k + 1));
    cur = rs_current();
    if (cur >= 0) e = rs_merged_hour(cur);
  end
  check(e >= 0, $sformatf("no superblock merging into the current hour after %0d commits", RS_HOUR_COMMITS));
  if (e < 0) finish_test();
  old = 1 - cur;
  check(rs_prefix[cur] == rs_len[cur] && rs_prefix[old] == rs_len[old], {name, ": chains not intact before"});

  // Bad leaf of the merged hour
  rs_call(RS_DO_WALK, cur, e, name);
  a = int'(rs_ent[cur][e][6:4]);
  lf = rs_leaf_n[urand(rs_leaf_cnt > 0 ? rs_leaf_cnt : 1)];
  u_mram.flip_bits(36'(node_addr(a, 1, lf)) + 36'(urand(32) * 16), urand(128), 1);
  $display("%s: leaf %0d of arena %0d (entry %0d of slot %0d) corrupted", name, lf, a, e, cur);
  mck_check_older = 0;

  rs_prepare(0, 1, name);
  check(rs_prefix[cur] == e, $sformatf("%s: valid prefix %0d, the merged hour is entry %0d", name,
        rs_prefix[cur], e));
  check(rs_chosen == old && rs_pick[old] == rs_len[old], $sformatf(
        "%s: the intact older slot %0d is not chosen with its whole chain", name, old));
  rs_command(0, name);
  rs_finish(name, 1);
  rs_resume(name);
  redo_end("restore_corrupt_hour");
endtask

// -----------------------------------------------------------------------------
// restore_during_rollback
// -----------------------------------------------------------------------------
// A REDO request served while an undo rollback replays
task automatic t_restore_during_rollback();
  bit found;
  logic [31:0] d0, a;
  int n, rd0;
  string name;
  name = "REDO during a rollback";
  rs_chain(2, 96);
  for (int c = 0; c < 4; c++) reg_write(R_POLICY0 + 12'(4 * c), 32'(ACT_LOG));
  reg_write(R_POLICY0 + 12'd4, 32'(ACT_REDO));

  // A long replay inside the generation: many lines logged in the current interval, slow DRAM
  reg_read(R_STATUS, d0);
  check(d0[22:16] != 0, {name, ": the rollback target starts a generation"});
  for (int i = 0; i < 192; i++) write_rand_line(i % 16, {prot_line((i * 5) % mr_p), 6'd0});
  l2_idle();
  wait_redo_quiet(200000, {name, ": before the rollback"});
  rs_prepare(0, 1, name);
  u_dram.set_timing(200, 200, 0, 0);
  rd0 = u_mon.rb_reads;
  u_ref.rb_depth = 1;
  u_ref.rb_expect_fail = 1;
  reg_write(R_CMD, 32'h102);
  n = 0;
  while (u_mon.rb_reads == rd0 && n < RS_START_WAIT) begin
    @(posedge clk);
    n++;
  end
  check(u_mon.rb_reads > rd0 && quiesce_req === 1'b1 && quiesce_mode === 1'b1, {name,
        ": no replay read under a rollback quiesce"});
  u_err.pulse(3, 1);
  rs_finish(name, 1);
  u_dram.set_timing(10, 10, 0, 0);
  find_event(EV_ERR_INTAKE, -1, 64, found, d0, a);
  check(found && d0[11:8] == 4'd3 && d0[13:12] == 2'd1, $sformatf("%s: ERR_INTAKE entry %h", name, d0));
  expect_event(EV_ROLLBACK_ABANDON, 1, name);
  expect_no_event(EV_ROLLBACK_DONE, name);
  irq_expect(IRQ_ROLLBACK_DONE, 0, name);
  rs_resume(name);
  redo_end("restore_during_rollback");
endtask

// -----------------------------------------------------------------------------
// redo_consol_many
// -----------------------------------------------------------------------------
// Many boundaries at one second per minute and two minutes per hour, so that
// every step of 10.13 and the applies run often, then restores of the newest
// and of an older point
localparam int CM_COMMITS = 14;

task automatic t_redo_consol_many();
  int g, applied;
  bit found;
  logic [31:0] d0, a;
  mck_consol = 32'h0201;
  redo_start_or_stop(RS_PAGES, 1, 0, 0);
  applied = 0;
  for (int k = 0; k < CM_COMMITS; k++) begin
    redo_traffic(48 + urand(48), 4);
    next_boundary($sformatf("boundary %0d", k + 1), g);
    wait_commits(k + 1, 400000, $sformatf("commit %0d", k + 1));
    l2_idle();
    rs_quiet($sformatf("commit %0d", k + 1));
    find_event(EV_BASE_APPLIED, -1, 64, found, d0, a);
    if (found) applied++;
    reg_write(R_ERRLOG_CLEAR, 0);
    expect_redo_regs($sformatf("commit %0d", k + 1));
  end
  check(applied > 0, $sformatf("no base apply in %0d commits", CM_COMMITS));
  mram_check("after the commits", 1);
  check(sb_len[sb_cur] <= (CONSOLIDATOR_EN != 0 ? MCK_CHAIN : 4) && sb_bvalid[sb_cur], $sformatf(
        "chain %0d base %0b after %0d commits", sb_len[sb_cur], sb_bvalid[sb_cur], CM_COMMITS));

  rs_prepare(1, 1, "position 1");
  check(rs_chosen >= 0, "position 1: no recovery point");
  rs_command(1, "position 1");
  rs_finish("position 1", 1);
  rs_resume("position 1");
  l2_idle();
  rs_prepare(0, 1, "position 0");
  check(rs_chosen >= 0, "position 0: no recovery point");
  rs_command(0, "position 0");
  rs_finish("position 0", 1);
  rs_resume("position 0");
  redo_end("redo_consol_many");
endtask

// -----------------------------------------------------------------------------
// restore_apply_cut, restore_apply_bad_src
// -----------------------------------------------------------------------------
// The commit whose steps apply entry 0 comes fifth without the consolidator,
// and fourth with one second per minute and one minute per hour (10.13).
function automatic int rs_apply_commit();
  return CONSOLIDATOR_EN != 0 ? 4 : 5;
endfunction

task automatic rs_apply_start();
  mck_consol = 32'h0101;
  redo_start_or_stop(RS_PAGES, 1, 0, 0);
  commits_to(rs_apply_commit() - 1, 32);
  l2_idle();
  wait_redo_quiet(200000, "before the apply");
  mram_check("before the apply", 1);
  check(!sb_bvalid[sb_cur], "base valid before the first apply");
endtask

// Power loss after 32 base-line writes of the first apply, then a restore
task automatic t_restore_apply_cut();
  int n0, n, mark, base0, g;
  string name;
  name = "apply cut";
  rs_apply_start();
  n0 = sbw_n;
  base0 = -1;
  mark = -1;
  for (int i = 0; i < 32; i++) write_rand_line(i % 16, {prot_line(urand(mr_p)), 6'd0});
  next_boundary("apply commit", g);
  n = 0;
  while (n < 400000) begin
    mark = marked_since(n0);
    if (mark >= 0 && sbw_resp[mark%MCK_SBLOG] == 0 && base0 < 0) base0 = mp_aw[MSRC_BASE];
    if (base0 >= 0 && mp_aw[MSRC_BASE] > base0 + 32) break;
    @(posedge clk);
    n++;
  end
  check(mark >= 0 && base0 >= 0 && mp_aw[MSRC_BASE] > base0 + 32, $sformatf(
        "%s: no marked apply under way after commit %0d", name, rs_apply_commit()));
  if (errors != 0) finish_test();
  power_loss(10);
  mram_check({name, ": after the power loss"}, 1);
  check(sb_mark[sb_cur] && !sb_bvalid[sb_cur], $sformatf("%s: current slot mark %0b base %0b", name,
        sb_mark[sb_cur], sb_bvalid[sb_cur]));
  rs_program(RS_PAGES, 1);
  rs_prepare(0, 0, name);
  check(rs_chosen >= 0, {name, ": no recovery point"});
  rs_command(0, name);
  rs_finish(name, -1);
  rs_resume(name);
  redo_end("restore_apply_cut");
endtask

// One bit flipped in a pool line of entry 0 before the apply that reads it
task automatic t_restore_apply_bad_src();
  int p, j, c, g;
  bit found;
  logic [31:0] d0, addr;
  logic [29:0] line;
  string name;
  name = "bad source line";
  rs_apply_start();
  j = 77;
  line = prot_line(j);
  p = tr_ptr[sb_cur][0][j];
  check(p != 0, {name, ": entry 0 does not hold the line"});
  mck_lost_line = j;
  mck_bad_pool = p;
  u_mram.flip_bits(36'(mr_pool_base) + 36'(p * 64 + 20), 2, 1);
  for (int i = 0; i < 32; i++) write_rand_line(i % 16, {prot_line(urand(mr_p)), 6'd0});
  next_boundary("apply commit", g);
  found = 0;
  for (int t = 0; t < 400 && !found; t++) begin
    find_event(EV_BASE_APPLIED, -1, 32, found, d0, addr);
    if (!found) wait_cycles(500);
  end
  check(found, {name, ": no BASE_APPLIED"});
  find_event(EV_POINT_LOST, 1, 32, found, d0, addr);
  check(found && addr == {line[25:0], 6'd0}, $sformatf("%s: POINT_LOST (1) %0s at %h, line %h", name,
        found ? "logged" : "missing", addr, {line, 6'd0}));
  irq_expect(IRQ_POINT_LOST, 1, name);

  // The next checkpoint takes the line again, and a restore then follows the spec's choice
  wait_redo_quiet(200000, {name, ": after the apply"});
  cnt_read(CNT_COMMITS, c);
  commits_to(c + 1, 8);
  l2_idle();
  wait_redo_quiet(200000, {name, ": after the next commit"});
  mram_check({name, ": after the next commit"}, 0);
  check(tr_ptr[sb_cur][sb_len[sb_cur]-1][j] != 0, {name, ": the lost line is not in the next checkpoint"});
  rs_prepare(0, 1, name);
  rs_command(0, name);
  rs_finish(name, 1);
  if (rs_chosen >= 0) rs_resume(name);
  mck_lost_line = -1;
  mck_bad_pool = -1;
  if (rs_chosen >= 0) redo_end("restore_apply_bad_src");
  else end_checks();
endtask

// -----------------------------------------------------------------------------
// redo_cr_cut_wait
// -----------------------------------------------------------------------------
// FIX_CUT_WAIT: the L2 stays quiesced until the superblocks of a restore have
// their B responses, so nothing runs on a chain that MRAM does not hold yet
localparam int CUT_HOLD = 1500;

task automatic t_redo_cr_cut_wait();
  int n, held;
  bit low;
  rs_chain(2, 96);
  redo_traffic(64, 4);
  l2_idle();
  rs_prepare(0, 1, "cut wait");
  check(rs_chosen >= 0, "cut wait: no recovery point");
  u_mram.hold_write_range(MSRC_COMMIT, 36'd0, 36'(MR_SB_END), CUT_HOLD);
  rs_command(0, "cut wait");

  // First restore superblock: its B comes CUT_HOLD cycles late, with the quiesce up throughout
  n = 0;
  while (sbw_n == rs_sbw0 && n < RS_WAIT) begin
    @(posedge clk);
    n++;
  end
  check(sbw_n > rs_sbw0, "cut wait: no restore superblock");
  held = 0;
  low = 0;
  while (sbw_n > rs_sbw0 && sbw_resp[rs_sbw0%MCK_SBLOG] < 0 && held < 4 * CUT_HOLD) begin
    if (quiesce_req !== 1'b1) low = 1;
    @(posedge clk);
    held++;
  end
  $display("cut wait: first restore superblock B after %0d cycles", held);
  check(held >= CUT_HOLD / 2, $sformatf("cut wait: the held superblock had its B after %0d cycles", held));
  check(!low, "cut wait: quiesce released before the B of the first restore superblock");
  rs_finish("cut wait", 1);
  rs_resume("cut wait");
  redo_end("redo_cr_cut_wait");
endtask

// -----------------------------------------------------------------------------
// restore_refused_undo
// -----------------------------------------------------------------------------
task automatic t_restore_refused_undo();
  int gin, rises;
  bit found;
  logic [31:0] d0, a;
  basic_start(16, 32);
  for (int i = 0; i < 40; i++) write_rand_line(i % 16, DATA_BASE + 36'(i * 64));
  l2_idle();
  checkpoint();
  for (int i = 0; i < 40; i++) write_rand_line(i % 16, DATA_BASE + 36'(i * 128));
  l2_idle();
  reg_expect(R_BUILD, 0, 32'h1, "BUILD.REDO_EN");
  gin = u_ref.cur_gin;
  rises = q_rises;
  reg_write(R_ERRLOG_CLEAR, 0);

  // Command refused
  expect_cmd_fail(32'h4, PE_NOT_BUILT, "restore while enabled");
  expect_cmd_fail(32'h4 | 32'h1000, PE_NOT_BUILT, "restore of position 1");
  wait_cycles(300);
  check(q_rises == rises && quiesce_req !== 1'b1, "quiesce raised by a refused restore");
  reg_expect(R_GIN, 32'(gin), 32'hFFFF_FFFF, "GIN after a refused restore");
  irq_expect(RS_IRQ_DONE, 0, "refused restore");
  irq_expect(RS_IRQ_FAILED, 0, "refused restore");
  rs_log_read();
  check(rs_log_count(RS_EV_DONE) + rs_log_count(RS_EV_FAILED) + rs_log_count(RS_EV_OTHER) == 0,
        "restore events in the undo-only build");
  compare_dram("refused restore");

  // REDO policy refused
  for (int c = 0; c < 4; c++) reg_write(R_POLICY0 + 12'(4 * c), 32'(ACT_LOG));
  reg_write(R_POLICY0 + 12'd4, 32'(ACT_REDO));
  irq_clear_all();
  u_err.pulse(2, 1);
  wait_cycles(300);
  check(q_rises == rises && quiesce_req !== 1'b1, "quiesce raised by a refused REDO policy");
  find_event(EV_ERR_INTAKE, -1, 4, found, d0, a);
  check(found && d0[11:8] == 4'd2 && d0[13:12] == 2'd1, $sformatf("ERR_INTAKE entry %h", d0));
  expect_event(EV_ROLLBACK_REFUSED, 4, "REDO policy");
  irq_expect(IRQ_ROLLBACK_FAILED, 1, "REDO policy");
  reg_expect(R_GIN, 32'(gin), 32'hFFFF_FFFF, "GIN after a refused REDO policy");
  expect_retained("after a refused REDO policy");

  // Rollback, then restore while disabled
  rollback(1, 1);
  compare_dram("rollback after the refusals");
  reg_write(R_CTRL, 32'd0);
  u_ref.stopped();
  expect_cmd_fail(32'h4, PE_NOT_BUILT, "restore while disabled");
  wait_cycles(300);
  reg_expect(R_CTRL, 0, 32'h1, "CTRL after a refused restore");
  reg_expect(R_STATUS, 0, 32'h0000_008F, "STATUS after a refused restore");
  end_checks();
endtask

// -----------------------------------------------------------------------------
// Selection
// -----------------------------------------------------------------------------
initial begin
  test_names.push_back("restore_power_loss");
  test_names.push_back("restore_loss_before_sb");
  test_names.push_back("restore_corrupt_node");
  test_names.push_back("restore_corrupt_tag");
  test_names.push_back("restore_corrupt_sb");
  test_names.push_back("restore_corrupt_ring");
  test_names.push_back("restore_position");
  test_names.push_back("restore_escalate");
  test_names.push_back("restore_policy_redo");
  test_names.push_back("restore_error_during");
  test_names.push_back("restore_refused_undo");
  test_names.push_back("restore_loss_rounds");
  test_names.push_back("restore_corrupt_hour");
  test_names.push_back("restore_during_rollback");
  test_names.push_back("redo_consol_many");
  test_names.push_back("restore_apply_cut");
  test_names.push_back("restore_apply_bad_src");
end

initial begin : run_restore_power_loss
  wait (tests_go);
  if (test_name == "restore_power_loss") begin
    t_restore_power_loss();
    finish_test();
  end
end

initial begin : run_restore_loss_before_sb
  wait (tests_go);
  if (test_name == "restore_loss_before_sb") begin
    t_restore_loss_before_sb();
    finish_test();
  end
end

initial begin : run_restore_corrupt_node
  wait (tests_go);
  if (test_name == "restore_corrupt_node") begin
    t_restore_corrupt_node();
    finish_test();
  end
end

initial begin : run_restore_corrupt_tag
  wait (tests_go);
  if (test_name == "restore_corrupt_tag") begin
    t_restore_corrupt_tag();
    finish_test();
  end
end

initial begin : run_restore_corrupt_sb
  wait (tests_go);
  if (test_name == "restore_corrupt_sb") begin
    t_restore_corrupt_sb();
    finish_test();
  end
end

initial begin : run_restore_corrupt_ring
  wait (tests_go);
  if (test_name == "restore_corrupt_ring") begin
    t_restore_corrupt_ring();
    finish_test();
  end
end

initial begin : run_restore_position
  wait (tests_go);
  if (test_name == "restore_position") begin
    t_restore_position();
    finish_test();
  end
end

initial begin : run_restore_escalate
  wait (tests_go);
  if (test_name == "restore_escalate") begin
    t_restore_escalate();
    finish_test();
  end
end

initial begin : run_restore_policy_redo
  wait (tests_go);
  if (test_name == "restore_policy_redo") begin
    t_restore_policy_redo();
    finish_test();
  end
end

initial begin : run_restore_error_during
  wait (tests_go);
  if (test_name == "restore_error_during") begin
    t_restore_error_during();
    finish_test();
  end
end

initial begin : run_restore_refused_undo
  wait (tests_go);
  if (test_name == "restore_refused_undo") begin
    t_restore_refused_undo();
    finish_test();
  end
end

initial begin : run_restore_loss_rounds
  wait (tests_go);
  if (test_name == "restore_loss_rounds") begin
    t_restore_loss_rounds();
    finish_test();
  end
end

initial begin : run_restore_corrupt_hour
  wait (tests_go);
  if (test_name == "restore_corrupt_hour") begin
    t_restore_corrupt_hour();
    finish_test();
  end
end

initial begin : run_restore_during_rollback
  wait (tests_go);
  if (test_name == "restore_during_rollback") begin
    t_restore_during_rollback();
    finish_test();
  end
end

initial begin : run_redo_consol_many
  wait (tests_go);
  if (test_name == "redo_consol_many") begin
    t_redo_consol_many();
    finish_test();
  end
end

initial begin : run_restore_apply_cut
  wait (tests_go);
  if (test_name == "restore_apply_cut") begin
    t_restore_apply_cut();
    finish_test();
  end
end

initial begin : run_restore_apply_bad_src
  wait (tests_go);
  if (test_name == "restore_apply_bad_src") begin
    t_restore_apply_bad_src();
    finish_test();
  end
end
