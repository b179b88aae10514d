// =============================================================================
// tb_filter.sv : unit testbench for the first-write filter
// =============================================================================

module tb_filter;
  import fj_cpr_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 120000;
  localparam int unsigned SETS = FLT_SETS;
  localparam int unsigned WAYS = FLT_WAYS;
  localparam int unsigned TAG_W = LINE_W - FLT_SET_W;
  localparam int unsigned SWEEP_LIMIT = 1024;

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
      if (errors < 20) $display("ERROR @%0d: %s", cycle, what);
    end
  endtask

  // ===========================================================================
  // DUT
  // ===========================================================================
  logic      dec_valid;
  logic      dec_ready;
  dec_req_t  dec;
  logic      rel_valid;
  ent_t      rel_ent;
  logic      miss_valid;
  logic      miss_ready;
  dec_req_t  miss;
  logic      fill_valid;
  flt_fill_t fill;
  logic      clear;
  logic      busy;
  logic      cnt_hit;
  logic      scrub_tick;
  logic      ecc_corr;
  logic      ecc_uncorr;

  fj_filter dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_dec_valid (dec_valid),
      .o_dec_ready (dec_ready),
      .i_dec       (dec),
      .o_rel_valid (rel_valid),
      .o_rel_ent   (rel_ent),
      .o_miss_valid(miss_valid),
      .i_miss_ready(miss_ready),
      .o_miss      (miss),
      .i_fill_valid(fill_valid),
      .i_fill      (fill),
      .i_clear     (clear),
      .o_busy      (busy),
      .o_cnt_hit   (cnt_hit),
      .i_scrub_tick(scrub_tick),
      .o_ecc_corr  (ecc_corr),
      .o_ecc_uncorr(ecc_uncorr)
  );

  // ===========================================================================
  // Reference model of the set contents
  // ===========================================================================
  logic             m_valid   [SETS] [WAYS];
  logic [TAG_W-1:0] m_tag     [SETS] [WAYS];
  logic [      7:0] m_itag    [SETS] [WAYS];
  logic             m_err     [SETS] [WAYS];
  int               m_ptr     [SETS];
  logic [      7:0] m_cur_tag;

  task automatic model_reset();
    for (int s = 0; s < SETS; s++) begin
      m_ptr[s] = 0;
      for (int w = 0; w < WAYS; w++) begin
        m_valid[s][w] = 1'b0;
        m_tag[s][w]   = '0;
        m_itag[s][w]  = '0;
        m_err[s][w]   = 1'b0;
      end
    end
    m_cur_tag = '0;
  endtask

  function automatic logic model_hit(input line_t line, input gin_t gin);
    int s;
    s = int'(line[FLT_SET_W-1:0]);
    model_hit = 1'b0;
    for (int w = 0; w < WAYS; w++) begin
      if (m_valid[s][w] && !m_err[s][w] && m_tag[s][w] == line[LINE_W-1:FLT_SET_W] &&
          m_itag[s][w] == gin[7:0]) begin
        model_hit = 1'b1;
      end
    end
  endfunction

  task automatic model_fill(input line_t line, input logic [7:0] tag);
    int s;
    s                    = int'(line[FLT_SET_W-1:0]);
    m_valid[s][m_ptr[s]] = 1'b1;
    m_tag[s][m_ptr[s]]   = line[LINE_W-1:FLT_SET_W];
    m_itag[s][m_ptr[s]]  = tag;
    m_err[s][m_ptr[s]]   = 1'b0;
    m_ptr[s]             = (m_ptr[s] + 1) % WAYS;
  endtask

  task automatic model_sweep(input logic [7:0] tag);
    m_cur_tag = tag;
    for (int s = 0; s < SETS; s++) begin
      for (int w = 0; w < WAYS; w++) begin
        if (m_itag[s][w] != tag || m_err[s][w]) m_valid[s][w] = 1'b0;
      end
    end
  endtask

  task automatic model_clear();
    for (int s = 0; s < SETS; s++) for (int w = 0; w < WAYS; w++) m_valid[s][w] = 1'b0;
  endtask

  // Stored entry of the DUT, through the behavioural RAM array
  function automatic logic [29:0] dut_entry(input int s, input int w);
    case (w)
      0: dut_entry = dut.g_way[0].u_ram.mem[s][29:0];
      1: dut_entry = dut.g_way[1].u_ram.mem[s][29:0];
      2: dut_entry = dut.g_way[2].u_ram.mem[s][29:0];
      default: dut_entry = dut.g_way[3].u_ram.mem[s][29:0];
    endcase
  endfunction

  // After a walk: current-tag entries match exactly, and an older entry may
  // survive only where the model also holds it (a fill after the mark)
  task automatic compare_contents(input string when);
    logic [29:0] d;
    logic [29:0] m;
    int          bad;
    bad = 0;
    for (int s = 0; s < SETS; s++) begin
      for (int w = 0; w < WAYS; w++) begin
        d = dut_entry(s, w);
        m = {m_valid[s][w], m_tag[s][w], m_itag[s][w]};
        if ((m_valid[s][w] && m_itag[s][w] == m_cur_tag) || (d[29] && d[7:0] == m_cur_tag)) begin
          if (d != m) bad++;
        end else if (d[29]) begin
          if (d != m) bad++;
        end
      end
    end
    check(bad == 0, $sformatf("%s: %0d entries differ from the model", when, bad));
  endtask

  // ===========================================================================
  // Stimulus and checking
  // ===========================================================================
  localparam int unsigned DEC_BITS = $bits(dec_req_t);

  logic     [DEC_BITS-1:0] exp_miss_q          [$];
  dec_req_t                exp_head;
  line_t                   fill_line_q         [$];
  logic     [         7:0] fill_tag_q          [$];

  gin_t                    gin;
  logic                    prev_fire;
  logic                    prev_hit;
  ent_t                    prev_ent;
  int                      hits;
  int                      misses;
  int                      marks;
  int                      fills;
  int                      stale_fills;
  logic     [         7:0] last_dec_tag = 8'd0;
  int                      cnt_hits;
  int                      corr_pulses;
  int                      uncorr_pulses;
  int                      hit_rate;
  int                      fill_rate;
  int                      miss_ready_rate;
  int                      mark_rate;
  logic                    allow_dec;
  logic                    allow_fill;
  logic                    sweep_seen;
  int                      sweep_start;
  int                      sweep_cycles_max;
  int                      marks_before;
  int                      light_sweep;
  int                      idle_sweep;

  always @(posedge clk) begin
    if (rst_n) begin
      if (cnt_hit) cnt_hits <= cnt_hits + 1;
      if (ecc_corr) corr_pulses <= corr_pulses + 1;
      if (ecc_uncorr) uncorr_pulses <= uncorr_pulses + 1;
    end
  end

  function automatic line_t random_line();
    line_t line;
    line = line_t'({$urandom, $urandom});
    // Few sets and tags, so lines meet in a set and get evicted
    line[FLT_SET_W-1:0] = FLT_SET_W'($urandom_range(15) * 37);
    line[LINE_W-1:FLT_SET_W] = TAG_W'($urandom_range(7) * 32'h0001_3579);
    return line;
  endfunction

  // One clock of traffic. Inputs change at the falling edge; the model is
  // updated at the rising edge in the same order as the hardware.
  task automatic cycle_step();
    logic           fire;
    logic           hit;
    logic           do_fill;
    line_t          f_line;
    logic     [7:0] f_tag;
    logic           ready_now;
    logic           pop_now;
    dec_req_t       miss_now;
    logic           busy_now;
    logic     [7:0] tag_seen;

    @(negedge clk);
    // Release for last cycle's handshake
    if (prev_fire && prev_hit) begin
      check(rel_valid && rel_ent == prev_ent, "hit not released one cycle after handshake");
    end else begin
      check(!rel_valid, "release without a hit");
    end
    check(cnt_hit == rel_valid, "hit counter pulse");

    dec_valid = allow_dec && ($urandom_range(99) < hit_rate);
    if (dec_valid) begin
      dec.epoch.gin = gin;
      if ($urandom_range(999) < mark_rate) begin
        dec.kind      = DEC_MARK;
        dec.line      = line_t'({$urandom, $urandom});
        dec.epoch.gin = gin + 1;
      end else begin
        if ($urandom_range(9) == 0) dec.kind = DEC_HINT;
        else dec.kind = DEC_WRITE;
        dec.line = random_line();
      end
      dec.ent         = ent_t'($urandom);
      dec.epoch.stamp = stamp_t'($urandom);
      dec.epoch.gen   = gen_t'($urandom);
    end
    miss_ready = ($urandom_range(99) < miss_ready_rate);
    do_fill    = allow_fill && (fill_line_q.size() > 0) && ($urandom_range(99) < fill_rate);
    fill_valid = do_fill;
    if (do_fill) begin
      fill.line = fill_line_q[0];
      fill.tag  = fill_tag_q[0];
    end
    scrub_tick = ($urandom_range(9) == 0);

    // Sample before the edge
    #1;
    ready_now = dec_ready;
    pop_now   = miss_valid && miss_ready;
    miss_now  = miss;
    busy_now  = busy;

    @(posedge clk);
    fire     = dec_valid && ready_now;
    hit      = 1'b0;
    tag_seen = last_dec_tag;

    // A fill written in this cycle is seen by a lookup in the same cycle
    if (do_fill) begin
      f_line = fill_line_q.pop_front();
      f_tag  = fill_tag_q.pop_front();
      // Fills older than the last decision's interval are dropped
      if (f_tag == tag_seen) begin
        model_fill(f_line, f_tag);
        fills++;
      end else begin
        stale_fills++;
      end
    end

    if (fire) last_dec_tag = dec.epoch.gin[7:0];
    if (fire) begin
      if (dec.kind == DEC_MARK) begin
        exp_miss_q.push_back(dec);
        gin = dec.epoch.gin;
        model_sweep(dec.epoch.gin[7:0]);
        marks++;
        if (!sweep_seen) begin
          sweep_seen  = 1'b1;
          sweep_start = cycle;
        end
      end else begin
        hit = model_hit(dec.line, dec.epoch.gin);
        if (hit) hits++;
        else begin
          misses++;
          exp_miss_q.push_back(dec);
        end
      end
    end
    prev_fire = fire;
    prev_hit  = hit;
    prev_ent  = dec.ent;

    if (pop_now) begin
      if (exp_miss_q.size() == 0) begin
        check(1'b0, "miss output with nothing expected");
      end else begin
        exp_head = dec_req_t'(exp_miss_q[0]);
        check(miss_now == exp_head, $sformatf(
              "miss order: got kind %0d line %h, expected kind %0d line %h",
              miss_now.kind,
              miss_now.line,
              exp_head.kind,
              exp_head.line
              ));
        void'(exp_miss_q.pop_front());
        // The trie walker answers most misses with a fill of the write's tag
        if (miss_now.kind != DEC_MARK && $urandom_range(9) != 0) begin
          fill_line_q.push_back(miss_now.line);
          fill_tag_q.push_back(miss_now.epoch.gin[7:0]);
        end
      end
    end

    if (sweep_seen && !busy_now && cycle > sweep_start + 2) begin
      if (cycle - sweep_start > sweep_cycles_max) sweep_cycles_max = cycle - sweep_start;
      sweep_seen = 1'b0;
    end
  endtask

  task automatic idle_inputs();
    dec_valid  = 1'b0;
    fill_valid = 1'b0;
    clear      = 1'b0;
    scrub_tick = 1'b0;
    miss_ready = 1'b1;
  endtask

  // Let the pipeline, the miss queue and the pending fills run dry
  task automatic drain();
    int guard;
    allow_dec       = 1'b0;
    allow_fill      = 1'b1;
    fill_rate       = 100;
    miss_ready_rate = 100;
    guard           = 0;
    while ((exp_miss_q.size() > 0 || fill_line_q.size() > 0 || busy) && guard < 5000) begin
      cycle_step();
      guard++;
    end
    repeat (3) cycle_step();
    check(exp_miss_q.size() == 0 && fill_line_q.size() == 0, "drain");
  endtask

  task automatic test_ecc();
    line_t        line;
    int           s;
    int           way;
    int           corr_before;
    logic         hit;
    logic  [29:0] entry;

    // Fill a line, then flip one of its check bits: the raw tag still matches,
    // so only the syndrome can turn the lookup into a miss
    line = random_line();
    s    = int'(line[FLT_SET_W-1:0]);
    way  = m_ptr[s];
    @(negedge clk);
    fill_valid = 1'b1;
    fill.line  = line;
    fill.tag   = gin[7:0];
    @(posedge clk);
    model_fill(line, gin[7:0]);
    @(negedge clk);
    fill_valid = 1'b0;
    case (way)
      0: dut.g_way[0].u_ram.flip_bit(9'(s), 6'd33);
      1: dut.g_way[1].u_ram.flip_bit(9'(s), 6'd33);
      2: dut.g_way[2].u_ram.flip_bit(9'(s), 6'd33);
      default: dut.g_way[3].u_ram.flip_bit(9'(s), 6'd33);
    endcase
    m_err[s][way] = 1'b1;
    // Keep other ways of the set from holding the same line
    for (int w = 0; w < WAYS; w++) begin
      if (w != way && m_tag[s][w] == line[LINE_W-1:FLT_SET_W]) begin
        check(!(m_valid[s][w] && m_itag[s][w] == gin[7:0]), "ecc test line present twice");
      end
    end

    // The damaged entry must read as a miss
    directed_lookup(line, 1'b0);

    // Scrub every word once; the entry is corrected in place
    corr_before = corr_pulses;
    for (int n = 0; n < SETS + 8; n++) begin
      @(negedge clk);
      scrub_tick = 1'b1;
      @(negedge clk);
      scrub_tick = 1'b0;
      @(negedge clk);
    end
    m_err[s][way] = 1'b0;
    check(corr_pulses == corr_before + 1, $sformatf(
          "ecc corrected pulses %0d", corr_pulses - corr_before));
    check(uncorr_pulses == 0, "no uncorrectable error expected");
    entry = dut_entry(s, way);
    check(entry == {1'b1, line[LINE_W-1:FLT_SET_W], gin[7:0]}, "entry corrected by scrub");

    // And now it hits again
    directed_lookup(line, 1'b1);
    $display("ecc: single-bit error gave a miss and was scrubbed");
  endtask

  // One decision handshake with a known answer; the hit must come exactly one
  // cycle later and a miss must reach the miss queue
  task automatic directed_lookup(input line_t line, input logic expect_hit);
    int guard;
    guard = 0;
    @(negedge clk);
    while (!dec_ready && guard < 100) begin
      @(negedge clk);
      guard++;
    end
    dec_valid       = 1'b1;
    dec.kind        = DEC_WRITE;
    dec.line        = line;
    dec.ent         = ent_t'(5'd9);
    dec.epoch.gin   = gin;
    dec.epoch.stamp = '0;
    dec.epoch.gen   = '0;
    check(model_hit(line, gin) == expect_hit, "directed lookup model disagrees with test");
    @(posedge clk);
    #1;
    dec_valid = 1'b0;
    check(rel_valid == expect_hit && (!expect_hit || rel_ent == 5'd9), $sformatf(
          "directed lookup: release %0d, expected %0d", rel_valid, expect_hit));
    @(posedge clk);
    #1;
    check(!rel_valid, "release held past one cycle");
    if (!expect_hit) begin
      check(miss_valid && miss.line == line, "directed miss queued");
      @(negedge clk);
      miss_ready = 1'b1;
      @(posedge clk);
      @(negedge clk);
    end
  endtask

  // Issue one mark, then run traffic at the given rate until the walk ends
  task automatic measure_sweep_body(input int rate, output int length);
    int start;
    allow_dec       = 1'b1;
    allow_fill      = 1'b1;
    fill_rate       = 30;
    miss_ready_rate = 100;
    hit_rate        = 100;
    mark_rate       = 1000;
    while (marks_before == marks) cycle_step();
    start     = cycle;
    hit_rate  = rate;
    mark_rate = 0;
    allow_dec = (rate > 0);
    cycle_step();
    while (busy && cycle - start < 8 * SWEEP_LIMIT) cycle_step();
    length = cycle - start;
  endtask

  task automatic test_clear();
    logic [29:0] entry;
    int start;
    int guard;
    @(negedge clk);
    clear = 1'b1;
    @(posedge clk);
    model_clear();
    start = cycle;
    @(negedge clk);
    clear = 1'b0;
    guard = 0;
    while (busy && guard < 4 * SWEEP_LIMIT) begin
      check(!dec_ready, "decision accepted during a clear");
      @(negedge clk);
      guard++;
    end
    check(guard < SWEEP_LIMIT, $sformatf("clear took %0d cycles", guard));
    for (int s = 0; s < SETS; s++) begin
      for (int w = 0; w < WAYS; w++) begin
        entry = dut_entry(s, w);
        check(!entry[29], "entry valid after clear");
      end
    end
    repeat (3) @(negedge clk);
    check(dec_ready, "ready after clear");
    $display("clear: %0d cycles", guard);
  endtask

  // Fill every way of a block of sets, mark, then fill one other set during
  // the sweep. A fill that lands while the walk reads a different set must
  // not keep the walk from invalidating that set.
  task automatic test_fill_during_sweep();
    localparam int unsigned FIRST_SET = 64;
    localparam int unsigned BLOCK_SETS = 128;
    localparam int unsigned FILL_SET = 5;
    line_t line;
    int    guard;
    int    sweep_fills;

    // Old-tag entries in every way
    for (int s = FIRST_SET; s < FIRST_SET + BLOCK_SETS; s++) begin
      for (int w = 0; w < WAYS; w++) begin
        line = line_t'({$urandom, $urandom});
        line[FLT_SET_W-1:0] = FLT_SET_W'(s);
        @(negedge clk);
        fill_valid = 1'b1;
        fill.line  = line;
        fill.tag   = gin[7:0];
        @(posedge clk);
        model_fill(line, gin[7:0]);
      end
    end
    @(negedge clk);
    fill_valid = 1'b0;

    // Mark
    guard = 0;
    while (!dec_ready && guard < 100) begin
      @(negedge clk);
      guard++;
    end
    dec_valid     = 1'b1;
    dec           = '0;
    dec.kind      = DEC_MARK;
    dec.epoch.gin = gin + 1;
    @(posedge clk);
    gin = gin + 1;
    model_sweep(gin[7:0]);
    last_dec_tag = gin[7:0];
    @(negedge clk);
    dec_valid   = 1'b0;

    // Random fills of one set while the walk runs
    guard       = 0;
    sweep_fills = 0;
    while (busy && guard < 8 * SWEEP_LIMIT) begin
      fill_valid = ($urandom_range(2) == 0);
      line = line_t'({$urandom, $urandom});
      line[FLT_SET_W-1:0] = FLT_SET_W'(FILL_SET);
      fill.line = line;
      fill.tag = gin[7:0];
      @(posedge clk);
      if (fill_valid) begin
        model_fill(line, gin[7:0]);
        sweep_fills++;
      end
      guard++;
      @(negedge clk);
    end
    fill_valid = 1'b0;
    check(!busy, "sweep with fills did not end");
    check(sweep_fills > 50, $sformatf("only %0d fills during the sweep", sweep_fills));
    repeat (3) @(negedge clk);
    compare_contents("after fills during a sweep");
    $display("fill during sweep: %0d fills in %0d cycles", sweep_fills, guard);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    int ready_early;
    errors           = 0;
    cycle            = 0;
    gin              = 32'h0000_00F0;
    prev_fire        = 1'b0;
    prev_hit         = 1'b0;
    prev_ent         = '0;
    hits             = 0;
    misses           = 0;
    marks            = 0;
    fills            = 0;
    cnt_hits         = 0;
    corr_pulses      = 0;
    uncorr_pulses    = 0;
    sweep_seen       = 1'b0;
    sweep_start      = 0;
    sweep_cycles_max = 0;
    allow_dec        = 1'b0;
    allow_fill       = 1'b0;
    hit_rate         = 0;
    fill_rate        = 0;
    miss_ready_rate  = 100;
    mark_rate        = 0;
    dec              = '0;
    fill             = '0;
    rst_n            = 1'b0;
    idle_inputs();
    model_reset();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // No decision before the arrays are initialised
    ready_early = 0;
    for (int n = 0; n < SETS; n++) begin
      @(negedge clk);
      if (dec_ready) ready_early++;
    end
    check(ready_early == 0, "ready before init done");
    repeat (4) @(negedge clk);
    check(dec_ready, "ready after init");

    // Random traffic with marks, fills and backpressure
    allow_dec  = 1'b1;
    allow_fill = 1'b1;
    for (int phase = 0; phase < 6; phase++) begin
      hit_rate        = (phase % 2 == 0) ? 90 : 30;
      fill_rate       = (phase % 3 == 0) ? 60 : 20;
      miss_ready_rate = (phase == 1) ? 20 : 70;
      mark_rate       = (phase >= 4) ? 0 : 3;
      for (int n = 0; n < 6000; n++) cycle_step();
      if (phase == 3) begin
        drain();
        compare_contents("after marks");
        allow_dec = 1'b1;
      end
    end
    drain();
    compare_contents("end of random traffic");

    // Sweep under light load: one decision every four cycles on average
    marks_before = marks;
    measure_sweep_body(25, light_sweep);
    drain();
    compare_contents("after light-load sweep");
    marks_before = marks;
    measure_sweep_body(0, idle_sweep);
    drain();
    compare_contents("after idle sweep");

    idle_inputs();
    test_ecc();
    test_clear();
    compare_contents("after clear");
    test_fill_during_sweep();

    $display("filter: %0d hits, %0d misses, %0d marks, %0d fills, %0d stale fills dropped", hits,
             misses, marks, fills, stale_fills);
    $display("sweep cycles: %0d idle, %0d at one decision in four, %0d longest under random load",
             idle_sweep, light_sweep, sweep_cycles_max);
    check(hits > 1000 && misses > 1000 && marks > 10 && fills > 1000, "traffic mix");
    check(cnt_hits == hits + 1, $sformatf("hit counter %0d vs %0d", cnt_hits, hits + 1));
    check(idle_sweep > 0 && idle_sweep < SWEEP_LIMIT, "idle sweep duration");
    check(light_sweep > 0 && light_sweep < SWEEP_LIMIT, "light-load sweep duration");

    if (errors == 0) begin
      $display("PASS: tb_filter");
      $finish;
    end else begin
      $display("FAIL: tb_filter, %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
