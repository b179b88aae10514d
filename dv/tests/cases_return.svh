// =============================================================================
// cases_return.svh : returns of dropped entries after a restore
// =============================================================================

localparam int RR_PERIOD = 2500;
localparam int RR_BUILD_ROUNDS = 40;
localparam int RR_RUN_ROUNDS = 40;
localparam int RR_ROUNDS_AFTER_ABORT = 6;

// -----------------------------------------------------------------------------
// Superblock writes seen at the port
// -----------------------------------------------------------------------------
// Generations {last, first} of entry e of superblock write k, 0 beyond its chain
function automatic logic [31:0] rr_span(input int k, input int e);
  logic [127:0] en;
  if (e >= int'(sbw_beat[k%MCK_SBLOG][4][8:6])) return 0;
  en = sbw_beat[k%MCK_SBLOG][5+e];
  return en[47:16];
endfunction

function automatic bit rr_held(input int k, input logic [31:0] span);
  for (int e = 0; e < MCK_CHAIN; e++) if (rr_span(k, e) == span) return 1;
  return 0;
endfunction

// Write k holds a merged entry that write k - 1 did not hold (10.13.1)
function automatic bit rr_merges(input int k);
  logic [31:0] span;
  for (int e = 0; e < MCK_CHAIN; e++) begin
    span = rr_span(k, e);
    if (span != 0 && span[31:16] != span[15:0] && !rr_held(k - 1, span)) return 1;
  end
  return 0;
endfunction

// Write k appends a second that write k - 1 did not hold (10.5)
function automatic bit rr_commits(input int k);
  int len;
  logic [127:0] en;
  len = int'(sbw_beat[k%MCK_SBLOG][4][8:6]);
  if (len == 0) return 0;
  en = sbw_beat[k%MCK_SBLOG][5+len-1];
  return en[2:1] == 2'd0 && !rr_held(k - 1, en[47:16]);
endfunction

// Slot s holds an hour, a minute and a second, oldest first
function automatic bit rr_three_levels(input int s);
  if (s < 0 || !sb_ok[s] || sb_len[s] != 3) return 0;
  return sb_ent[s][0][2:1] == 2'd2 && sb_ent[s][1][2:1] == 2'd1 && sb_ent[s][2][2:1] == 2'd0;
endfunction

// -----------------------------------------------------------------------------
// Shared steps
// -----------------------------------------------------------------------------
// Periodic advances until GEN moves on
task automatic rr_wait_boundary(input string what, output int g);
  logic [31:0] d0, d;
  longint fall;
  int n;
  reg_read(R_GEN, d0);
  d = d0;
  n = 0;
  while (d[15:0] == d0[15:0] && n < 20 * RR_PERIOD) begin
    fall = q_fall_cycle;
    while (q_fall_cycle == fall && n < 20 * RR_PERIOD) begin
      @(posedge clk);
      n++;
    end
    reg_read(R_GEN, d);
  end
  check(d[15:0] != d0[15:0], $sformatf("%s: GEN stayed at %0d for %0d cycles", what, d0[15:0], n));
  g = int'(d[15:0]);
endtask

// Traffic in every redo interval until a boundary finds the current chain at
// three levels with MRAM quiet. The copier of the interval that the boundary
// ends starts one period later, so the chain holds still until then.
task automatic rr_build(output int cur);
  int g;
  cur = -1;
  for (int r = 0; r < RR_BUILD_ROUNDS; r++) begin
    redo_traffic(32 + urand(64), urand(6));
    l2_idle();
    rr_wait_boundary($sformatf("build-up %0d", r), g);
    if (errors != 0) return;
    sb_decode_both();
    cur = sb_max_slot();
    $display("[%0d] build-up %0d: GEN %0d, chain of %0d in slot %0d, %0d MRAM writes open", cycle, r, g,
             cur >= 0 ? sb_len[cur] : -1, cur, mp_wr_open);
    if (rr_three_levels(cur) && mp_wr_open == 0 && mp_rd_open == 0) begin
      $display("[%0d] restore_return_read_err: hour %0d-%0d, minute %0d-%0d, second %0d in slot %0d at GEN %0d",
               cycle, sb_ent[cur][0][31:16], sb_ent[cur][0][47:32], sb_ent[cur][1][31:16], sb_ent[cur][1][47:32],
               sb_ent[cur][2][47:32], cur, g);
      return;
    end
  end
  cur = -1;
endtask

// =============================================================================
// restore_return_read_err
// =============================================================================
// The root of the newest entry answers reads with an error from just before a
// restore of position 0 while enabled until the return of the dropped entry
// has been written. Checkpoints and merges must then go on without an abort.
task automatic t_restore_return_read_err();
  int cur, len, arena, adv0, a0, errb0, rd0, merge_w, after, n, det, rounds, abort_rounds, k;
  int gen_merge;
  logic [31:0] d, seq_end, gen_end;
  logic [29:0] root;
  logic [35:0] addr;
  bit found;

  // Chain of an hour, a minute and a second. One second per minute and two
  // minutes per hour reach it at the third commit by steps without a merge,
  // so it is in place by the next boundary.
  mck_consol = 32'h0201;
  cr_start(RS_PAGES, RS_RATIO, 6 * RS_PAGES * 64 + 1, RR_PERIOD);
  set_l2_random(1);
  set_dram_random(1);
  u_mram.set_timing(4, 40, 20, 1);
  rr_build(cur);
  check(cur >= 0, $sformatf("no boundary in %0d found the chain at three levels", RR_BUILD_ROUNDS));
  if (errors != 0) return;
  len = sb_len[cur];
  arena = ent_arena(sb_ent[cur][len-1]);
  root = node_addr(arena, 0, 0);

  // Root line of the newest entry fails every read
  rs_rd_err_lo = root;
  rs_rd_err_hi = root + 30'd64;
  u_mram.add_err_range(0, -1, 36'(root), 36'(root) + 36'd64, 0, 32'h7FFF_FFFF, 0);
  cnt_read(CNT_REDO_ABORTS, a0);
  errb0 = mp_err_b;
  rd0 = u_mram.n_err_reads;
  adv0 = u_ref.adv_count;

  // Restore of position 0 while enabled
  rs_prepare(0, 1, "restore");
  check(rs_prefix[cur] == len - 1, $sformatf("restore: valid prefix %0d of %0d with the root unreadable",
        rs_prefix[cur], len));
  check(rs_chosen >= 0 && rs_pick[rs_chosen] == len - 1, $sformatf(
        "restore: position 0 takes %0d entries, expected %0d", rs_chosen >= 0 ? rs_pick[rs_chosen] : -1, len - 1));
  rs_command(0, "restore");
  check(u_ref.adv_count == adv0, $sformatf("restore: %0d advances between the boundary and the command",
        u_ref.adv_count - adv0));
  if (errors != 0) return;
  rs_finish("restore", 1);
  check(u_mram.n_err_reads > rd0, "restore: no MRAM read met the error");
  $display("[%0d] restore_return_read_err: %0d error responses on reads of %h", cycle, u_mram.n_err_reads - rd0,
           root);

  // Return of the dropped entry: two superblocks with the restored chain and
  // the chosen free list, because every line of the entry lies under its root
  check(sbw_n - rs_sbw0 >= 4, $sformatf("return: %0d superblock writes after the restore's two",
        sbw_n - rs_sbw0 - 2));
  for (int i = 0; i < 2 && rs_sbw0 + 2 + i < sbw_n; i++) begin
    k = rs_sbw0 + 2 + i;
    rs_call(RS_DO_SB, 4, -1 - k, "return");
    check(sbw_resp[k%MCK_SBLOG] == 0 && rs_ok[4] && rs_seq[4] == rs_seq_top + 3 + i, $sformatf(
          "return: superblock %0d response %0d valid %0b sequence %0d, expected %0d", i + 1, sbw_resp[k%MCK_SBLOG],
          rs_ok[4], rs_seq[4], rs_seq_top + 3 + i));
    check(sbw_slot[k%MCK_SBLOG] != sbw_slot[(k-1)%MCK_SBLOG], $sformatf(
          "return: superblock %0d in slot %0d after one in the same slot", i + 1, sbw_slot[k%MCK_SBLOG]));
    check(rs_len[4] == rs_pick[rs_chosen] && rs_head[4] == rs_head[rs_chosen] && rs_tail[4] == rs_tail[rs_chosen],
          $sformatf("return: superblock %0d chain %0d head %h tail %h, expected %0d, %h, %h", i + 1, rs_len[4],
                    rs_head[4], rs_tail[4], rs_pick[rs_chosen], rs_head[rs_chosen], rs_tail[rs_chosen]));
    for (int e = 0; e < rs_pick[rs_chosen] && e < rs_len[4]; e++)
      check(rs_ent[4][e] == rs_ent[rs_chosen][e], $sformatf("return: superblock %0d entry %0d %h, chosen %h", i + 1,
            e, rs_ent[4][e], rs_ent[rs_chosen][e]));
  end
  if (errors != 0) return;

  // The line reads correctly from here on
  u_mram.clear_rules();
  rs_rd_err_lo = 30'd0;
  rs_rd_err_hi = 30'd0;

  // Traffic until a merge superblock and three commits after it
  k = rs_sbw0 + 4;
  merge_w = -1;
  gen_merge = -1;
  after = 0;
  abort_rounds = 0;
  rounds = 0;
  while (rounds < RR_RUN_ROUNDS && !(merge_w >= 0 && after >= 3) && abort_rounds <= RR_ROUNDS_AFTER_ABORT) begin
    redo_traffic(32 + urand(64), urand(6));
    l2_idle();
    wait_cycles(RR_PERIOD);
    while (k < sbw_n && sbw_resp[k%MCK_SBLOG] >= 0) begin
      if (sbw_resp[k%MCK_SBLOG] == 0) begin
        if (merge_w < 0 && rr_merges(k)) begin
          merge_w = k;
          reg_read(R_GEN, d);
          gen_merge = int'(d[15:0]);
          $display("[%0d] restore_return_read_err: merge superblock %0d at GEN %0d", cycle, sbw_seq[k%MCK_SBLOG],
                   gen_merge);
        end else if (merge_w >= 0 && rr_commits(k)) begin
          after++;
        end
      end
      k++;
    end
    cr_count(EV_REDO_ABORT, -1, n);
    if (n != 0) abort_rounds++;
    rounds++;
  end
  set_l2_random(0);
  set_dram_random(0);
  u_mram.set_timing(10, 10, 0, 0);
  l2_idle();
  reg_read(R_SB_SEQ_LO, seq_end);
  reg_read(R_GEN, gen_end);
  cr_state("restore_return_read_err");

  // No abort, the merge written, commits after it
  reg_read(R_ERRLOG_STATUS, d);
  check(!d[16], "error log overflowed since the restore");
  cr_count(EV_REDO_ABORT, -1, n);
  cr_find(EV_REDO_ABORT, -1, found, det, addr);
  check(n == 0, $sformatf("%0d REDO_ABORT entries since the restore, newest with detail %0d", n, det));
  check(mp_err_b == errb0, $sformatf("%0d MRAM write error responses since the restore", mp_err_b - errb0));
  expect_counter(CNT_REDO_ABORTS, a0, "abort counter since the restore");
  irq_expect(IRQ_REDO_ABORT, 0, "restore_return_read_err");
  check(merge_w >= 0, $sformatf("no merge superblock in %0d rounds after the restore", rounds));
  check(after >= 2, $sformatf("%0d commits after the merge superblock", after));
  if (merge_w >= 0) begin
    check(longint'(seq_end) > sbw_seq[merge_w%MCK_SBLOG] + 1, $sformatf(
          "SB_SEQ %0d, merge superblock %0d", seq_end, sbw_seq[merge_w%MCK_SBLOG]));
    check(int'(gen_end[15:0]) > gen_merge, $sformatf("GEN %0d, %0d at the merge", gen_end[15:0], gen_merge));
  end
  if (errors != 0) return;
  wait_redo_quiet(200000, "end");
  compare_dram("end");
  redo_end("restore_return_read_err");
endtask

// -----------------------------------------------------------------------------
// Registration
// -----------------------------------------------------------------------------
initial begin
  test_names.push_back("restore_return_read_err");
end

initial begin : run_restore_return_read_err
  wait (tests_go);
  if (test_name == "restore_return_read_err") begin
    t_restore_return_read_err();
    finish_test();
  end
end
