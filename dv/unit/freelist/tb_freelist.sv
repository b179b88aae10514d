// =============================================================================
// tb_freelist.sv : unit testbench for the free-list manager
// =============================================================================

`timescale 1ns / 1ps

module tb_freelist;
  import fj_cpr_pkg::*;

  localparam int RING_PAGES = 1;
  localparam int RING_LINES = RING_PAGES * 64;
  localparam int RP = RING_LINES * 15;
  localparam int POOL_LINES = 300;
  localparam int N = POOL_LINES - 1;
  localparam ma_t RING_BASE = 30'h0002_0000;
  localparam int RUN_CYCLES = 30000;
  localparam int WATCHDOG = 400_000;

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
  // DUT and MRAM model
  // ---------------------------------------------------------------------------
  cfg_t        cfg;
  logic        format;
  logic        format_done;
  logic        alloc_valid;
  mptr_t       alloc_ptr;
  logic        alloc_exhausted;
  logic        alloc_take;
  fpos_t       head;
  logic        head_reset;
  fpos_t       head_value;
  logic        tail_load;
  fpos_t       tail_value;
  logic        tail_fetch;
  fpos_t       limit;
  logic [31:0] free_places;
  logic        ret_valid;
  logic        ret_ready;
  mptr_t       ret_ptr;
  logic        ret_flush;
  fpos_t       tail;
  logic        ret_idle;
  logic        ring_bad;
  ma_t         ring_bad_addr;
  logic        mram_err;

  logic        aw_valid;
  logic        aw_ready;
  mem_a_t      aw;
  logic        w_valid;
  logic        w_ready;
  mem_w_t      w;
  logic        b_valid;
  mem_b_t      b;
  logic        ar_valid;
  logic        ar_ready;
  mem_a_t      ar;
  logic        r_valid;
  mem_r_t      r;

  fj_freelist u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_cfg            (cfg),
      .i_format         (format),
      .o_format_done    (format_done),
      .o_alloc_valid    (alloc_valid),
      .o_alloc_ptr      (alloc_ptr),
      .o_alloc_exhausted(alloc_exhausted),
      .i_alloc_take     (alloc_take),
      .o_head           (head),
      .i_head_reset     (head_reset),
      .i_head_value     (head_value),
      .i_tail_load      (tail_load),
      .i_tail_value     (tail_value),
      .i_tail_words     ('0),
      .i_tail_fetch     (tail_fetch),
      .i_limit          (limit),
      .o_free_places    (free_places),
      .i_ret_valid      (ret_valid),
      .o_ret_ready      (ret_ready),
      .i_ret_ptr        (ret_ptr),
      .i_ret_flush      (ret_flush),
      .o_tail           (tail),
      .o_ret_idle       (ret_idle),
      .o_ring_bad       (ring_bad),
      .o_ring_bad_addr  (ring_bad_addr),
      .o_mram_err       (mram_err),
      .o_mram_aw_valid  (aw_valid),
      .i_mram_aw_ready  (aw_ready),
      .o_mram_aw        (aw),
      .o_mram_w_valid   (w_valid),
      .i_mram_w_ready   (w_ready),
      .o_mram_w         (w),
      .i_mram_b_valid   (b_valid),
      .i_mram_b         (b),
      .o_mram_ar_valid  (ar_valid),
      .i_mram_ar_ready  (ar_ready),
      .o_mram_ar        (ar),
      .i_mram_r_valid   (r_valid),
      .i_mram_r         (r)
  );

  tb_mram #(
      .MEM_BEATS(16384)
  ) u_mram (
      .clk     (clk),
      .rst_n   (rst_n),
      .aw_valid(aw_valid),
      .aw_ready(aw_ready),
      .aw      (aw),
      .w_valid (w_valid),
      .w_ready (w_ready),
      .w       (w),
      .b_valid (b_valid),
      .b       (b),
      .ar_valid(ar_valid),
      .ar_ready(ar_ready),
      .ar      (ar),
      .r_valid (r_valid),
      .r       (r)
  );

  // ---------------------------------------------------------------------------
  // Ring model
  // ---------------------------------------------------------------------------
  // Pointer states
  localparam int FREE = 0;
  localparam int HELD_NEW = 1;
  localparam int HELD = 2;
  localparam int LOST = 3;
  localparam int MAYBE_LOST = 4;

  int img[RING_LINES][15];
  bit img_valid[RING_LINES];
  bit corrupt[RING_LINES];
  bit report_due[RING_LINES];
  bit read_failed[RING_LINES];
  int read_fail_line[$];
  int read_fail_ptr[$];
  bit reported[RING_LINES];
  bit marked[RING_LINES];
  int pend[15];
  int state[POOL_LINES];
  int held_list[POOL_LINES];
  int held_count;
  int new_list[POOL_LINES];
  int new_count;

  int head_abs;
  int tail_abs;
  int limit_abs;
  int committed_head;
  int last_sb_tail;

  bit take_pending;
  int take_value;
  int takes;
  int returns;
  int commits;
  int aborts;
  int exhausted_seen;
  int ring_bad_seen;
  int ring_bad_expected;
  int mram_err_seen;
  int mram_err_expected;
  int lost_count;
  bit debug;
  int hazard_rd;
  int hazard_wr;

  function automatic fpos_t abs_to_fpos(int a);
    fpos_t p;
    int idx;
    idx = a % RP;
    p.lap = 1'((a / RP) % 2);
    p.line = 27'(idx / 15);
    p.slot = 4'(idx % 15);
    return p;
  endfunction

  function automatic int fpos_to_abs(fpos_t p, int near);
    int base;
    int cand;
    int best;
    base = (near / (2 * RP)) * (2 * RP) + int'(p.lap) * RP + int'(p.line) * 15 + int'(p.slot);
    best = base;
    for (int k = -1; k <= 1; k++) begin
      cand = base + k * 2 * RP;
      if ((cand - near) * (cand - near) < (best - near) * (best - near)) best = cand;
    end
    return best;
  endfunction

  function automatic int place_ptr(int a);
    return img[(a%RP)/15][(a%RP)%15];
  endfunction

  function automatic int place_line(int a);
    return (a % RP) / 15;
  endfunction

  // CRC-32C over bytes, reflected, one bit at a time
  function automatic logic [31:0] crc_line(logic [511:0] line_bits);
    logic [31:0] c;
    c = 32'hFFFF_FFFF;
    for (int i = 0; i < 64; i++) begin
      c = c ^ 32'(line_bits[8*i+:8]);
      for (int k = 0; k < 8; k++) c = c[0] ? ((c >> 1) ^ 32'h82F6_3B78) : (c >> 1);
    end
    return c ^ 32'hFFFF_FFFF;
  endfunction

  function automatic logic [511:0] read_line(int line);
    logic [511:0] v;
    for (int k = 0; k < 4; k++) v[128*k+:128] = u_mram.peek(RING_BASE + ma_t'(line * 64 + k * 16));
    return v;
  endfunction

  task automatic write_line(input int line, input logic [511:0] v);
    for (int k = 0; k < 4; k++) u_mram.poke(RING_BASE + ma_t'(line * 64 + k * 16), v[128*k+:128]);
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus steps
  // ---------------------------------------------------------------------------
  task automatic check_take();
    int new_head;
    int q;
    new_head = fpos_to_abs(head, head_abs);
    q = new_head - 1;
    take_pending = 1'b0;
    if (take_value < 1 || take_value > N) fail($sformatf("pointer %0d out of range", take_value));
    else begin
      if (state[take_value] == HELD || state[take_value] == HELD_NEW)
        fail($sformatf("pointer %0d handed out twice", take_value));
      if (state[take_value] == LOST) fail($sformatf("pointer %0d from a skipped line", take_value));
    end
    if (q < head_abs || q >= limit_abs)
      fail($sformatf("take at place %0d outside head %0d and limit %0d", q, head_abs, limit_abs));
    else begin
      if (place_ptr(q) != take_value)
        fail($sformatf("place %0d holds %0d, got %0d", q, place_ptr(q), take_value));
      for (int a = head_abs; a < q; a++) begin
        if (place_ptr(a) != 0 && !corrupt[place_line(a)] && state[place_ptr(a)] == FREE)
          fail($sformatf("place %0d with pointer %0d passed over", a, place_ptr(a)));
      end
    end
    head_abs = new_head;
    if (take_value >= 1 && take_value <= N) begin
      state[take_value] = HELD_NEW;
      new_list[new_count] = take_value;
      new_count = new_count + 1;
    end
    takes = takes + 1;
  endtask

  task automatic tick();
    @(negedge clk);
    alloc_take = 1'b0;
    ret_valid  = 1'b0;
    ret_flush  = 1'b0;
    head_reset = 1'b0;
    format     = 1'b0;
    tail_load  = 1'b0;
    tail_fetch = 1'b0;
    if (take_pending) check_take();
    if (ring_bad) begin
      ring_bad_seen = ring_bad_seen + 1;
      if (debug) $display("  ring bad 0x%0h at %0d head %0d", ring_bad_addr, cyc, head_abs);
      if (ring_bad_addr < RING_BASE || ring_bad_addr >= RING_BASE + ma_t'(RING_LINES * 64) ||
          !(corrupt[int'(ring_bad_addr - RING_BASE) / 64] ||
            read_failed[int'(ring_bad_addr - RING_BASE) / 64]))
        fail($sformatf("ring line 0x%0h reported bad", ring_bad_addr));
      else begin
        report_due[int'(ring_bad_addr-RING_BASE)/64] = 1'b0;
        reported[int'(ring_bad_addr-RING_BASE)/64]   = 1'b1;
      end
    end
    if (mram_err) mram_err_seen = mram_err_seen + 1;
    if (alloc_exhausted && !alloc_valid) check_exhausted();
  endtask

  // Coverage of the ring-line hazard: cycles in which a read or a write
  // waits for the other on the same line
  always @(posedge clk) begin
    if (rst_n && u_dut.wr_hazard_rd && u_dut.rd_more && !u_dut.rb_busy_r[u_dut.issue_buf_r])
      hazard_rd <= hazard_rd + 1;
    if (rst_n && u_dut.rd_hazard_wr && u_dut.snap_valid_r && !u_dut.aw_sent_r)
      hazard_wr <= hazard_wr + 1;
  end

  function automatic bit tail_read_busy(int line);
    for (int b = 0; b < 2; b++) begin
      if (u_dut.rb_busy_r[b] && !u_dut.rb_done_r[b] && int'(u_dut.rb_line_r[b]) == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic check_exhausted();
    exhausted_seen = exhausted_seen + 1;
    for (int a = head_abs; a < limit_abs; a++) begin
      if (place_ptr(a) != 0 && !corrupt[place_line(a)] && state[place_ptr(a)] == FREE)
        fail($sformatf("exhausted with pointer %0d at place %0d before the limit", place_ptr(a), a));
    end
  endtask

  task automatic do_take();
    if (alloc_valid) begin
      alloc_take   = 1'b1;
      take_value   = int'(alloc_ptr);
      take_pending = 1'b1;
    end
  endtask

  task automatic do_return();
    int k;
    int p;
    int line;
    int slot;
    if (held_count == 0 || !ret_ready) return;
    k = int'(rnd() % 32'(held_count));
    p = held_list[k];
    held_list[k] = held_list[held_count-1];
    held_count = held_count - 1;
    ret_valid = 1'b1;
    ret_ptr = 24'(p);
    state[p] = FREE;
    line = place_line(tail_abs);
    slot = (tail_abs % RP) % 15;
    pend[slot] = p;
    if (slot == 14) begin
      for (int s = 0; s < 15; s++) begin
        img[line][s] = pend[s];
        pend[s] = 0;
      end
      img_valid[line] = 1'b1;
      corrupt[line] = 1'b0;
      marked[line] = 1'b0;
    end
    tail_abs = tail_abs + 1;
    returns = returns + 1;
  endtask

  task automatic model_flush();
    int line;
    int slot;
    line = place_line(tail_abs);
    slot = (tail_abs % RP) % 15;
    if (slot != 0) begin
      for (int s = 0; s < 15; s++) img[line][s] = (s < slot) ? pend[s] : 0;
      img_valid[line] = 1'b1;
      corrupt[line] = 1'b0;
      marked[line] = 1'b0;
    end
  endtask

  task automatic wait_idle(input string what);
    int n;
    n = 0;
    while (!ret_idle) begin
      tick();
      n = n + 1;
      if (n > 5000) begin
        fail($sformatf("no return idle after %s", what));
        return;
      end
    end
  endtask

  task automatic check_image();
    logic [511:0] v;
    int bad;
    for (int line = 0; line < RING_LINES; line++) begin
      if (img_valid[line] && !corrupt[line]) begin
        v = read_line(line);
        bad = 0;
        if (v[511:480] != crc_line({32'd0, v[479:0]})) bad = 1;
        for (int s = 0; s < 15; s++) if (v[32*s+:32] != 32'(img[line][s])) bad = 1;
        if (bad) fail($sformatf("ring line %0d in MRAM differs from the returns", line));
      end
    end
  endtask

  task automatic set_limit(input int a);
    limit_abs = a;
    limit = abs_to_fpos(a);
  endtask

  // A superblock cycle: flush, wait, check the image, move the limit one
  // superblock behind the newest tail.
  task automatic commit();
    tick();
    ret_flush = 1'b1;
    model_flush();
    tick();
    wait_idle("flush");
    if (fpos_to_abs(tail, tail_abs) != tail_abs)
      fail($sformatf("tail %0d, expected %0d", fpos_to_abs(tail, tail_abs), tail_abs));
    check_image();
    set_limit(last_sb_tail);
    last_sb_tail = tail_abs;
    committed_head = head_abs;
    for (int k = 0; k < new_count; k++) begin
      state[new_list[k]] = HELD;
      held_list[held_count] = new_list[k];
      held_count = held_count + 1;
    end
    new_count = 0;
    commits = commits + 1;
  endtask

  task automatic abort();
    tick();
    head_reset = 1'b1;
    head_value = abs_to_fpos(committed_head);
    for (int k = 0; k < new_count; k++) state[new_list[k]] = FREE;
    new_count = 0;
    head_abs = committed_head;
    aborts = aborts + 1;
    tick();
  endtask

  // First whole ring line at least four lines past the head, before the limit
  function automatic int line_ahead();
    int s;
    s = ((head_abs + 60 + 14) / 15) * 15;
    if (s + 15 > limit_abs) return -1;
    if (!img_valid[place_line(s)] || marked[place_line(s)]) return -1;
    return s;
  endfunction

  task automatic lose_line(input int s, input int how);
    int line;
    logic [511:0] v;
    line = place_line(s);
    marked[line] = 1'b1;
    if (debug) $display("  lose line %0d (place %0d) how %0d at %0d, head %0d limit %0d tail %0d", line, s, how, cyc, head_abs, limit_abs, tail_abs);
    for (int k = 0; k < 15; k++) begin
      if (place_ptr(s + k) != 0 && state[place_ptr(s+k)] == FREE) begin
        state[place_ptr(s+k)] = (how == 2) ? MAYBE_LOST : LOST;
        if (how == 2) begin
          read_fail_line.push_back(line);
          read_fail_ptr.push_back(place_ptr(s + k));
        end
        lost_count = lost_count + 1;
      end
    end
    if (how == 0) begin
      u_mram.flip(RING_BASE + ma_t'(line * 64 + 16 * int'(rnd() % 4)), int'(rnd() % 128));
    end else if (how == 1) begin
      v = read_line(line);
      v[32*int'(rnd()%15)+:32] = 32'(POOL_LINES + int'(rnd() % 1000));
      v[511:480] = crc_line({32'd0, v[479:0]});
      write_line(line, v);
    end else begin
      // A read error loses the line only if that read was not dropped as stale
      u_mram.fail_read(RING_BASE + ma_t'(line * 64));
      read_failed[line] = 1'b1;
    end
    if (how != 2) begin
      corrupt[line] = 1'b1;
      report_due[line] = 1'b1;
      ring_bad_expected = ring_bad_expected + 1;
    end
  endtask

  // Resume at the tail of the newest superblock after its tail ring line was
  // filled by later returns. The unit is reset as by the cluster clear, and
  // the returns made after the superblock count as not made. With bad set,
  // the tail line fails its check before the resume.
  int kr_saved[15];
  int kr_redo[$];

  task automatic keep_resume(input bit bad);
    int t_abs;
    int line;
    int slot;
    int k;
    logic [511:0] v;

    // Held pointers to return, and a tail inside a ring line
    k = 0;
    while (held_count + new_count < 40 && k < 5000) begin
      do_take();
      tick();
      k++;
    end
    commit();
    k = 0;
    while (((tail_abs % 15) < 3 || (tail_abs % 15) > 10) && held_count > 0 && k < 5000) begin
      do_return();
      tick();
      k++;
    end
    commit();
    commit();
    t_abs = tail_abs;
    line  = place_line(t_abs);
    slot  = (t_abs % RP) % 15;
    if (slot == 0) fail("keep resume: no tail inside a ring line");
    for (int j = 0; j < 15; j++) kr_saved[j] = pend[j];
    kr_redo.delete();

    // Returns that fill the tail line and start the next one
    while (kr_redo.size() < 20 - slot && held_count > 0) begin
      do_return();
      if (ret_valid) kr_redo.push_back(int'(ret_ptr));
      tick();
    end
    k = 0;
    while ((u_dut.snap_valid_r || u_dut.wt_count_r != '0) && k < 5000) begin
      tick();
      k++;
    end
    v = read_line(line);
    if (v[32*slot+:32] == '0) fail("keep resume: tail line not written whole");

    // Stop: nothing in flight, then the clear
    while (!u_mram.idle() || ar_valid || aw_valid || w_valid) tick();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int j = 0; j < kr_redo.size(); j++) begin
      state[kr_redo[j]] = HELD;
      held_list[held_count] = kr_redo[j];
      held_count = held_count + 1;
    end
    for (int j = 0; j < 15; j++) begin
      pend[j] = (j < slot && !bad) ? kr_saved[j] : 0;
      img[line][j] = pend[j];
    end
    tail_abs = t_abs;
    head_abs = committed_head;
    if (bad) begin
      for (int j = 0; j < slot; j++) begin
        if (kr_saved[j] != 0 && state[kr_saved[j]] == FREE) begin
          state[kr_saved[j]] = LOST;
          lost_count = lost_count + 1;
        end
      end
      u_mram.flip(RING_BASE + ma_t'(line * 64 + 16 * int'(rnd() % 4)), int'(rnd() % 128));
      corrupt[line] = 1'b1;
      report_due[line] = 1'b1;
      ring_bad_expected = ring_bad_expected + 1;
    end

    // Resume
    @(negedge clk);
    head_reset = 1'b1;
    head_value = abs_to_fpos(committed_head);
    tail_load  = 1'b1;
    tail_value = abs_to_fpos(t_abs);
    tail_fetch = 1'b1;
    tick();
    if (ret_ready) fail("keep resume: returns taken before the tail line was read");
    wait_idle("the tail line fetch");
    if (fpos_to_abs(tail, t_abs) != t_abs) fail("keep resume: tail moved");

    // The same returns again, then the limit past the tail line
    while (tail_abs < t_abs + 20 && held_count > 0) begin
      while (!ret_ready) tick();
      do_return();
      tick();
    end
    commit();
    commit();
    if (bad && report_due[line]) fail("keep resume: bad tail line not reported");
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  int seed;
  int line_s;
  int n;
  int t0;
  int stalls;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    debug = $test$plusargs("debug");
    rng_state = 32'(seed) * 32'h9E37_79B9 + 32'h1;
    u_mram.rng_state = rng_state ^ 32'h5A5A_0F0F;
    u_mram.tear_pct = 50;
    errors = 0;
    cyc = 0;
    cfg = '0;
    cfg.mram_ring_base = RING_BASE;
    cfg.mram_ring_pages = 18'(RING_PAGES);
    cfg.mram_pool_lines = 24'(POOL_LINES);
    format = 1'b0;
    alloc_take = 1'b0;
    head_reset = 1'b0;
    head_value = '0;
    tail_load = 1'b0;
    tail_value = '0;
    tail_fetch = 1'b0;
    limit = '0;
    ret_valid = 1'b0;
    ret_ptr = '0;
    ret_flush = 1'b0;
    take_pending = 1'b0;
    held_count = 0;
    new_count = 0;
    takes = 0;
    returns = 0;
    commits = 0;
    aborts = 0;
    exhausted_seen = 0;
    ring_bad_seen = 0;
    ring_bad_expected = 0;
    mram_err_seen = 0;
    mram_err_expected = 0;
    lost_count = 0;
    hazard_rd = 0;
    hazard_wr = 0;
    for (int k = 0; k < POOL_LINES; k++) state[k] = FREE;
    for (int line = 0; line < RING_LINES; line++) begin
      img_valid[line] = 1'b0;
      corrupt[line] = 1'b0;
      report_due[line] = 1'b0;
      read_failed[line] = 1'b0;
      reported[line] = 1'b0;
      marked[line] = 1'b0;
      for (int s = 0; s < 15; s++) img[line][s] = 0;
    end
    for (int s = 0; s < 15; s++) pend[s] = 0;

    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) tick();

    // Nothing is held for the ring after reset
    if (!ret_idle) begin
      $display("FAIL: o_ret_idle low after reset with nothing returned");
      $fatal(1);
    end

    // Format
    format = 1'b1;
    tick();
    n = 0;
    while (!format_done) begin
      tick();
      n = n + 1;
      if (n > 20000) begin
        $display("FAIL: format did not finish");
        $fatal(1);
      end
    end
    for (int p = 1; p <= N; p++) begin
      img[(p-1)/15][(p-1)%15] = p;
      img_valid[(p-1)/15] = 1'b1;
    end
    tail_abs = N;
    for (int s = 0; s < N % 15; s++) pend[s] = ((N / 15) * 15) + s + 1;
    head_abs = 0;
    if (fpos_to_abs(head, 0) != 0) fail("head not at (0, 0) after the format");
    if (fpos_to_abs(tail, N) != N) fail($sformatf("tail %0d after the format", fpos_to_abs(tail, N)));
    check_image();
    $display("  format: %0d pointers in %0d ring lines, %0d cycles", N, (N + 14) / 15, n);
    set_limit(tail_abs);
    last_sb_tail = tail_abs;
    committed_head = 0;
    tick();

    // Prefetch rate: a full queue gives a pointer every cycle
    repeat (200) tick();
    if (free_places != 32'(N)) fail($sformatf("free places %0d, expected %0d", free_places, N));
    n = 0;
    t0 = 0;
    for (int k = 0; k < 16; k++) begin
      if (alloc_valid) n = n + 1;
      do_take();
      tick();
    end
    $display("  rate: %0d pointers taken in 16 cycles from a full queue", n);
    if (n != 16) fail("prefetch queue did not give a pointer every cycle");
    for (int k = 0; k < 200 && new_count < 60; k++) begin
      do_take();
      tick();
    end
    commit();

    // Ring-line hazard: the tail line fills while a read of it waits in MRAM
    u_mram.lat_min = 150;
    u_mram.lat_max = 150;
    while (held_count > 20 && ((tail_abs % 15) < 3 || (tail_abs % 15) > 8)) begin
      do_return();
      tick();
    end
    commit();
    commit();
    line_s = place_line(tail_abs);
    n = 0;
    while (!tail_read_busy(line_s) && n < 3000) begin
      do_take();
      tick();
      n = n + 1;
    end
    if (!tail_read_busy(line_s)) fail("no read of the tail line for the hazard case");
    while ((tail_abs % 15) != 0) begin
      while (!ret_ready) tick();
      do_return();
      tick();
    end
    wait_idle("hazard case");
    if (hazard_wr == 0) fail("the tail-line write never waited for a read");
    u_mram.lat_min = 20;
    u_mram.lat_max = 60;
    commit();

    // Return rate: the packer takes a return every cycle
    stalls = 0;
    for (int k = 0; k < 45 && held_count > 0; k++) begin
      if (!ret_ready) stalls = stalls + 1;
      while (!ret_ready) tick();
      do_return();
      tick();
    end
    $display("  rate: 45 returns with %0d stall cycles", stalls);
    if (stalls > 2) fail("return packer stalled");
    commit();
    commit();

    // Random traffic
    for (int c = 0; c < RUN_CYCLES; c++) begin
      n = int'(rnd() % 1000);
      // A second superblock with no returns in between puts the limit into
      // the tail line, so the reader meets the rewrite of that line
      if (n < 5) begin
        commit();
        if (rnd() % 3 == 0) commit();
      end
      else if (n < 6 && new_count > 0) abort();
      else if (n < 12 && lost_count < 90) begin
        line_s = line_ahead();
        if (line_s >= 0) lose_line(line_s, int'(rnd() % 3));
        tick();
      end else if (n == 12 && c % 5 == 0 && (tail_abs % 15) != 0) begin
        u_mram.fail_write(RING_BASE + ma_t'(place_line(tail_abs) * 64));
        mram_err_expected = mram_err_expected + 1;
        commit();
      end else if (n < 400) begin
        do_take();
        tick();
      end else if (n < 900) begin
        do_return();
        tick();
      end else tick();
    end

    keep_resume(1'b0);
    keep_resume(1'b1);
    $display("  keep resume: tail line read back, once good and once bad");

    // Drain: two superblocks move the limit to the tail, then take all
    commit();
    commit();
    tick();
    n = 0;
    while (!(alloc_exhausted && !alloc_valid) && n < 20000) begin
      do_take();
      tick();
      n = n + 1;
    end
    tick();
    tick();
    if (debug) begin
      $display("  drain: head %0d limit %0d tail %0d, %0d cycles", head_abs, limit_abs, tail_abs, n);
      for (int a = head_abs - RP; a < tail_abs; a++) begin
        if (a >= 0 && place_ptr(a) != 0 && state[place_ptr(a)] == FREE)
          $display("  place %0d line %0d holds free pointer %0d corrupt %0d", a, place_line(a),
                   place_ptr(a), corrupt[place_line(a)]);
      end
    end
    for (int p = 1; p <= N; p++) begin
      if (state[p] == FREE) fail($sformatf("pointer %0d never handed out after the drain", p));
    end
    for (int line = 0; line < RING_LINES; line++) begin
      if (report_due[line]) fail($sformatf("bad ring line %0d never reported", line));
    end

    // Pointers of a failed read that never came back were lost with their line
    for (int k = 0; k < read_fail_line.size(); k++) begin
      if (!reported[read_fail_line[k]] && state[read_fail_ptr[k]] == MAYBE_LOST)
        fail($sformatf("ring line %0d lost to a read error and never reported",
                       read_fail_line[k]));
    end
    if (mram_err_seen < mram_err_expected)
      fail($sformatf("%0d error pulses for %0d injected errors", mram_err_seen, mram_err_expected));
    if (u_mram.bad_access != 0) fail("MRAM model saw a protocol error");

    $display("  takes %0d, returns %0d, commits %0d, aborts %0d, exhausted %0d cycles",
             takes, returns, commits, aborts, exhausted_seen);
    $display("  hazard waits: %0d cycles for reads, %0d cycles for writes", hazard_rd, hazard_wr);
    $display("  bad lines %0d injected, %0d reports; error responses %0d injected, %0d seen; %0d pointers lost",
             ring_bad_expected, ring_bad_seen, mram_err_expected, mram_err_seen, lost_count);

    // A format of a pool with no free line leaves nothing held for the ring
    wait_idle("the last return");
    cfg.mram_pool_lines = 24'd1;
    format = 1'b1;
    tick();
    n = 0;
    while (!format_done && n < 1000) begin
      tick();
      n = n + 1;
    end
    if (!format_done) fail("format of an empty pool did not finish");
    repeat (4) tick();
    if (!ret_idle) fail("o_ret_idle low after the format of an empty pool");
    if (errors == 0) begin
      $display("PASS: tb_freelist seed %0d", seed);
      $finish;
    end else begin
      $display("FAIL: tb_freelist seed %0d, %0d errors", seed, errors);
      $fatal(1);
    end
  end

endmodule
