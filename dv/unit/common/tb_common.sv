// =============================================================================
// tb_common.sv : unit testbench for the common library
// =============================================================================

module tb_common;

  localparam int unsigned WATCHDOG_CYCLES = 200000;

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

  task automatic step();
    @(negedge clk);
  endtask

  // ===========================================================================
  // SECDED
  // ===========================================================================
  localparam int unsigned SD_W = 64;
  localparam int unsigned SD_ECC = fj_cpr_pkg::ecc_bits(SD_W);

  logic [SD_W-1:0] sd_data;
  logic [SD_ECC-1:0] sd_ecc;
  logic [SD_W-1:0] sd_rx_data;
  logic [SD_ECC-1:0] sd_rx_ecc;
  logic [SD_W-1:0] sd_out;
  logic sd_nz;
  logic sd_single;
  logic sd_double;

  fj_secded_enc #(
      .DATA_W(SD_W)
  ) u_enc (
      .i_data(sd_data),
      .o_ecc (sd_ecc)
  );

  fj_secded_dec #(
      .DATA_W(SD_W)
  ) u_dec (
      .i_data       (sd_rx_data),
      .i_ecc        (sd_rx_ecc),
      .o_data       (sd_out),
      .o_syndrome_nz(sd_nz),
      .o_single     (sd_single),
      .o_double     (sd_double)
  );

  // Expected flags follow from the number of flipped bits alone
  task automatic test_secded();
    logic [SD_W+SD_ECC-1:0] code;
    int unsigned first;
    int unsigned second;
    for (int n = 0; n < 400; n++) begin
      sd_data = {$urandom, $urandom};
      #1;
      code = {sd_ecc, sd_data};

      {sd_rx_ecc, sd_rx_data} = code;
      #1;
      check(!sd_nz && !sd_single && !sd_double && sd_out == sd_data, "secded clean word");

      for (int b = 0; b < SD_W + SD_ECC; b++) begin
        {sd_rx_ecc, sd_rx_data} = code ^ ((SD_W + SD_ECC)'(1) << b);
        #1;
        check(sd_nz && sd_single && !sd_double && sd_out == sd_data, $sformatf(
              "secded single flip bit %0d", b));
      end

      first  = $urandom_range(SD_W + SD_ECC - 1);
      second = $urandom_range(SD_W + SD_ECC - 2);
      if (second >= first) second++;
      {sd_rx_ecc, sd_rx_data} = code ^ ((SD_W + SD_ECC)'(1) << first) ^
          ((SD_W + SD_ECC)'(1) << second);
      #1;
      check(sd_nz && !sd_single && sd_double, $sformatf("secded double flip %0d %0d", first, second
            ));
    end
    $display("secded: done");
  endtask

  // ===========================================================================
  // FIFO
  // ===========================================================================
  localparam int unsigned FF_DEPTH = 3;
  localparam int unsigned FF_W = 16;

  logic ff_in_valid;
  logic ff_in_ready;
  logic [FF_W-1:0] ff_in_data;
  logic ff_out_valid;
  logic ff_out_ready;
  logic [FF_W-1:0] ff_out_data;
  logic [1:0] ff_count;

  fj_fifo #(
      .WIDTH(FF_W),
      .DEPTH(FF_DEPTH)
  ) u_fifo (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(ff_in_valid),
      .o_ready(ff_in_ready),
      .i_data (ff_in_data),
      .o_valid(ff_out_valid),
      .i_ready(ff_out_ready),
      .o_data (ff_out_data),
      .o_count(ff_count)
  );

  logic [FF_W-1:0] ff_model[$];

  task automatic test_fifo();
    logic push;
    logic pop;
    int   pushes;
    int   pops;
    pushes = 0;
    pops   = 0;
    for (int n = 0; n < 4000; n++) begin
      ff_in_valid  = ($urandom_range(99) < 60);
      ff_in_data   = FF_W'($urandom);
      ff_out_ready = ($urandom_range(99) < ((n / 500) % 2 == 0 ? 30 : 80));
      #1;
      check(ff_count == 2'(ff_model.size()), $sformatf(
            "fifo count %0d vs %0d", ff_count, ff_model.size()));
      check(ff_in_ready == (ff_model.size() < FF_DEPTH), "fifo ready");
      check(ff_out_valid == (ff_model.size() > 0), "fifo valid");
      if (ff_model.size() > 0) check(ff_out_data == ff_model[0], "fifo data order");
      pop  = ff_out_valid && ff_out_ready;
      push = ff_in_valid && ff_in_ready;
      @(posedge clk);
      if (pop) begin
        void'(ff_model.pop_front());
        pops++;
      end
      if (push) begin
        ff_model.push_back(ff_in_data);
        pushes++;
      end
      step();
    end
    ff_in_valid  = 1'b0;
    ff_out_ready = 1'b0;
    check(pushes > 1000 && pops > 1000, "fifo traffic");
    $display("fifo: %0d pushes, %0d pops", pushes, pops);
  endtask

  // ===========================================================================
  // Skid buffer
  // ===========================================================================
  logic sk_in_valid;
  logic sk_in_ready;
  logic [FF_W-1:0] sk_in_data;
  logic sk_out_valid;
  logic sk_out_ready;
  logic [FF_W-1:0] sk_out_data;

  fj_skid #(
      .WIDTH(FF_W)
  ) u_skid (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(sk_in_valid),
      .o_ready(sk_in_ready),
      .i_data (sk_in_data),
      .o_valid(sk_out_valid),
      .i_ready(sk_out_ready),
      .o_data (sk_out_data)
  );

  logic [FF_W-1:0] sk_model[$];

  task automatic test_skid();
    logic            push;
    logic            pop;
    logic [FF_W-1:0] next_data;
    logic            held_valid;
    logic [FF_W-1:0] held_data;
    int              moved;
    int              full_rate;
    next_data  = '0;
    held_valid = 1'b0;
    held_data  = '0;
    moved      = 0;
    full_rate  = 0;
    sk_in_data = '0;
    for (int n = 0; n < 4000; n++) begin
      // Upstream holds its word until taken
      if (!sk_in_valid || sk_in_ready) begin
        sk_in_valid = ($urandom_range(99) < 70);
        sk_in_data  = next_data;
      end
      sk_out_ready = (n >= 3000) || ($urandom_range(99) < 50);
      #1;
      check(sk_in_ready == (sk_model.size() < 2), "skid ready follows occupancy");
      check(sk_out_valid == (sk_model.size() > 0), "skid valid");
      if (sk_model.size() > 0) check(sk_out_data == sk_model[0], "skid data order");
      if (held_valid) check(sk_out_valid && sk_out_data == held_data, "skid stall stability");
      pop        = sk_out_valid && sk_out_ready;
      push       = sk_in_valid && sk_in_ready;
      held_valid = sk_out_valid && !sk_out_ready;
      held_data  = sk_out_data;
      @(posedge clk);
      if (pop) begin
        void'(sk_model.pop_front());
        moved++;
        if (n >= 3000) full_rate++;
      end
      if (push) begin
        sk_model.push_back(sk_in_data);
        next_data = next_data + 1'b1;
      end
      step();
    end
    sk_in_valid  = 1'b0;
    sk_out_ready = 1'b0;
    check(moved > 1000, "skid traffic");
    // With ready always high and valid at 70 percent, one word per cycle must pass
    check(full_rate > 600, $sformatf("skid throughput %0d", full_rate));
    $display("skid: %0d words", moved);
  endtask

  // ===========================================================================
  // Round-robin arbiter
  // ===========================================================================
  localparam int unsigned ARB_N = 4;

  logic [ARB_N-1:0] arb_req;
  logic arb_take;
  logic [ARB_N-1:0] arb_grant;
  logic [1:0] arb_idx;

  fj_rr_arb #(
      .N(ARB_N)
  ) u_arb (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_req      (arb_req),
      .i_take     (arb_take),
      .o_grant    (arb_grant),
      .o_grant_idx(arb_idx)
  );

  task automatic test_arb();
    int last;
    int expected;
    int wins[ARB_N];
    last = ARB_N - 1;
    for (int i = 0; i < ARB_N; i++) wins[i] = 0;
    for (int n = 0; n < 3000; n++) begin
      arb_req = ARB_N'($urandom);
      #1;
      expected = -1;
      for (int k = 1; k <= ARB_N; k++) begin
        int candidate;
        candidate = (last + k) % ARB_N;
        if (expected < 0 && arb_req[candidate]) expected = candidate;
      end
      if (expected < 0) begin
        check(arb_grant == '0, "arb grant without request");
      end else begin
        check(arb_grant == (ARB_N'(1) << expected) && arb_idx == 2'(expected), $sformatf(
              "arb grant %b idx %0d, expected %0d", arb_grant, arb_idx, expected));
      end
      arb_take = (expected >= 0) && ($urandom_range(99) < 60);
      @(posedge clk);
      if (arb_take) begin
        last = expected;
        wins[expected]++;
      end
      step();
      arb_take = 1'b0;
    end
    arb_req = '0;
    for (int i = 0; i < ARB_N; i++) check(wins[i] > 200, "arb fairness");
    $display("arb: wins %0d %0d %0d %0d", wins[0], wins[1], wins[2], wins[3]);
  endtask

  // ===========================================================================
  // RAM wrappers
  // ===========================================================================
  localparam int unsigned RAM_W = 20;
  localparam int unsigned RAM_DEPTH = 16;
  localparam int unsigned RAM_ECC = fj_cpr_pkg::ecc_bits(RAM_W);

  logic             sp_req;
  logic             sp_we;
  logic [      3:0] sp_addr;
  logic [RAM_W-1:0] sp_wdata;
  logic [RAM_W-1:0] sp_rdata;
  logic [RAM_W-1:0] sp_raw;
  logic             sp_single;
  logic             sp_double;
  logic             sp_init_done;
  logic             sp_tick;
  logic             sp_corr;
  logic             sp_uncorr;

  fj_ram_sp #(
      .DATA_W(RAM_W),
      .DEPTH (RAM_DEPTH)
  ) u_sp (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_req         (sp_req),
      .i_we          (sp_we),
      .i_addr        (sp_addr),
      .i_wdata       (sp_wdata),
      .o_rdata       (sp_rdata),
      .o_rdata_raw   (sp_raw),
      .o_rd_single   (sp_single),
      .o_rd_double   (sp_double),
      .o_init_done   (sp_init_done),
      .i_scrub_tick  (sp_tick),
      .o_scrub_corr  (sp_corr),
      .o_scrub_uncorr(sp_uncorr)
  );

  logic             tp_wr_en;
  logic [      3:0] tp_wr_addr;
  logic [RAM_W-1:0] tp_wdata;
  logic             tp_rd_en;
  logic [      3:0] tp_rd_addr;
  logic [RAM_W-1:0] tp_rdata;
  logic [RAM_W-1:0] tp_raw;
  logic             tp_single;
  logic             tp_double;
  logic             tp_init_done;
  logic             tp_tick;
  logic             tp_corr;
  logic             tp_uncorr;

  fj_ram_1r1w #(
      .DATA_W(RAM_W),
      .DEPTH (RAM_DEPTH)
  ) u_tp (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_wr_en       (tp_wr_en),
      .i_wr_addr     (tp_wr_addr),
      .i_wdata       (tp_wdata),
      .i_rd_en       (tp_rd_en),
      .i_rd_addr     (tp_rd_addr),
      .o_rdata       (tp_rdata),
      .o_rdata_raw   (tp_raw),
      .o_rd_single   (tp_single),
      .o_rd_double   (tp_double),
      .o_init_done   (tp_init_done),
      .i_scrub_tick  (tp_tick),
      .o_scrub_corr  (tp_corr),
      .o_scrub_uncorr(tp_uncorr)
  );

  int sp_corr_count;
  int sp_uncorr_count;
  int tp_corr_count;
  int tp_uncorr_count;

  always @(posedge clk) begin
    if (sp_corr) sp_corr_count <= sp_corr_count + 1;
    if (sp_uncorr) sp_uncorr_count <= sp_uncorr_count + 1;
    if (tp_corr) tp_corr_count <= tp_corr_count + 1;
    if (tp_uncorr) tp_uncorr_count <= tp_uncorr_count + 1;
  end

  logic [RAM_W-1:0] sp_model[RAM_DEPTH];
  logic [RAM_W-1:0] tp_model[RAM_DEPTH];

  task automatic sp_idle();
    sp_req  = 1'b0;
    sp_we   = 1'b0;
    sp_tick = 1'b0;
  endtask

  task automatic sp_write(input int addr, input logic [RAM_W-1:0] data);
    sp_req   = 1'b1;
    sp_we    = 1'b1;
    sp_addr  = 4'(addr);
    sp_wdata = data;
    step();
    sp_idle();
    sp_model[addr] = data;
  endtask

  // Read one word and check it against the model, returning the flags
  task automatic sp_read(input int addr, output logic single, output logic double,
                         output logic [RAM_W-1:0] raw);
    sp_req  = 1'b1;
    sp_we   = 1'b0;
    sp_addr = 4'(addr);
    step();
    sp_idle();
    check(sp_rdata == sp_model[addr] || sp_double, $sformatf(
          "sp read %0d: %h vs %h", addr, sp_rdata, sp_model[addr]));
    single = sp_single;
    double = sp_double;
    raw    = sp_raw;
  endtask

  task automatic sp_scrub_all();
    for (int n = 0; n < RAM_DEPTH; n++) begin
      sp_tick = 1'b1;
      step();
      sp_tick = 1'b0;
      repeat (4) step();
    end
  endtask

  task automatic test_ram_sp();
    logic single;
    logic double;
    logic [RAM_W-1:0] raw;
    int base_corr;
    int base_uncorr;

    // Init sweep
    sp_idle();
    for (int n = 0; n < RAM_DEPTH; n++) begin
      check(!sp_init_done, "sp init done early");
      step();
    end
    check(sp_init_done, "sp init done after DEPTH cycles");
    for (int a = 0; a < RAM_DEPTH; a++) sp_model[a] = '0;
    for (int a = 0; a < RAM_DEPTH; a++) begin
      sp_read(a, single, double, raw);
      check(!single && !double, "sp init word has valid ECC");
    end

    // Random traffic; the read data must stay held over idle and scrub cycles
    for (int n = 0; n < 2000; n++) begin
      int a;
      a = $urandom_range(RAM_DEPTH - 1);
      if ($urandom_range(1)) sp_write(a, RAM_W'($urandom));
      else begin
        sp_read(a, single, double, raw);
        check(!single && !double && raw == sp_model[a], "sp clean read");
        sp_tick = 1'($urandom_range(1));
        step();
        sp_tick = 1'b0;
        check(sp_rdata == sp_model[a], "sp read data held");
      end
    end
    repeat (5) step();

    // Single error: corrected on read, then scrubbed in place
    base_corr = sp_corr_count;
    sp_write(5, 20'h5A5A5);
    u_sp.flip_bit(4'd5, 5'd3);
    step();
    sp_read(5, single, double, raw);
    check(single && !double && raw == (20'h5A5A5 ^ 20'h8), "sp single error seen");
    sp_scrub_all();
    check(sp_corr_count == base_corr + 1, "sp scrub corrected one word");
    sp_read(5, single, double, raw);
    check(!single && !double && raw == 20'h5A5A5, "sp word clean after scrub");

    // Error in a check bit
    base_corr = sp_corr_count;
    u_sp.flip_bit(4'd9, 5'(RAM_W + 2));
    step();
    sp_read(9, single, double, raw);
    check(single && !double && raw == sp_model[9], "sp check-bit error");
    sp_scrub_all();
    check(sp_corr_count == base_corr + 1, "sp check-bit scrubbed");
    sp_read(9, single, double, raw);
    check(!single && !double, "sp check bit clean after scrub");

    // Every codeword bit, data, check and overall parity, is written back
    for (int k = 0; k < RAM_W + RAM_ECC; k++) begin
      base_corr = sp_corr_count;
      sp_write(12, RAM_W'($urandom));
      u_sp.flip_bit(4'd12, 5'(k));
      step();
      sp_scrub_all();
      check(sp_corr_count == base_corr + 1, $sformatf("sp bit %0d scrubbed", k));
      sp_read(12, single, double, raw);
      check(!single && !double && raw == sp_model[12], $sformatf(
            "sp bit %0d clean after scrub", k));
    end

    // Double error: reported, never written back
    base_uncorr = sp_uncorr_count;
    u_sp.flip_bit(4'd7, 5'd0);
    u_sp.flip_bit(4'd7, 5'd11);
    step();
    sp_read(7, single, double, raw);
    check(!single && double, "sp double error seen");
    sp_scrub_all();
    check(sp_uncorr_count == base_uncorr + 1, "sp scrub uncorrectable count");
    sp_read(7, single, double, raw);
    check(double, "sp double error stays");
    sp_write(7, 20'h12345);

    // User write between scrub read and write-back must survive
    u_sp.flip_bit(4'd0, 5'd1);
    step();
    scrub_to(0);
    sp_tick = 1'b1;
    step();
    sp_tick = 1'b0;
    sp_write(0, 20'hBEEF0);
    repeat (4) step();
    sp_read(0, single, double, raw);
    check(!single && !double && raw == 20'hBEEF0, "sp user write wins over scrub");
    $display("sp ram: done");
  endtask

  // Advance the scrubber until its next word is the one given
  task automatic scrub_to(input int addr);
    while (int'(u_sp.scrub_next_r) != addr) begin
      sp_tick = 1'b1;
      step();
      sp_tick = 1'b0;
      repeat (3) step();
    end
  endtask

  task automatic tp_idle();
    tp_wr_en = 1'b0;
    tp_rd_en = 1'b0;
    tp_tick  = 1'b0;
  endtask

  task automatic test_ram_1r1w();
    logic [RAM_W-1:0] expect_data;
    logic             expect_valid;
    int               base_corr;

    tp_idle();
    for (int n = 0; n < RAM_DEPTH; n++) begin
      check(!tp_init_done, "1r1w init done early");
      step();
    end
    check(tp_init_done, "1r1w init done after DEPTH cycles");
    for (int a = 0; a < RAM_DEPTH; a++) tp_model[a] = '0;

    // Random reads and writes on both ports, with scrub ticks
    expect_valid = 1'b0;
    expect_data  = '0;
    for (int n = 0; n < 4000; n++) begin
      tp_wr_en   = 1'($urandom_range(1));
      tp_wr_addr = 4'($urandom);
      tp_wdata   = RAM_W'($urandom);
      tp_rd_en   = 1'($urandom_range(1));
      tp_rd_addr = 4'($urandom);
      tp_tick    = ($urandom_range(3) == 0);
      // Users never read the word written in the same cycle
      if (tp_wr_en && tp_rd_addr == tp_wr_addr) tp_rd_addr = tp_wr_addr + 4'd1;
      // Often write the word the scrubber reads next
      if ($urandom_range(3) == 0) tp_wr_addr = u_tp.scrub_next_r;
      if (tp_wr_en && tp_rd_addr == tp_wr_addr) tp_rd_en = 1'b0;
      #1;
      if (expect_valid) begin
        check(tp_rdata == expect_data && !tp_single && !tp_double, $sformatf(
              "1r1w read %h vs %h", tp_rdata, expect_data));
      end
      if (tp_rd_en) begin
        expect_valid = 1'b1;
        expect_data  = tp_model[tp_rd_addr];
      end
      @(posedge clk);
      if (tp_wr_en) tp_model[tp_wr_addr] = tp_wdata;
      step();
    end
    tp_idle();
    repeat (4) step();

    // Single error, found by the scrubber and written back
    base_corr = tp_corr_count;
    u_tp.flip_bit(4'd3, 5'd17);
    step();
    tp_rd_en   = 1'b1;
    tp_rd_addr = 4'd3;
    step();
    tp_idle();
    check(tp_single && tp_rdata == tp_model[3] && tp_raw != tp_model[3], "1r1w single seen");
    for (int n = 0; n < RAM_DEPTH; n++) begin
      tp_tick = 1'b1;
      step();
      tp_tick = 1'b0;
      repeat (3) step();
    end
    check(tp_corr_count == base_corr + 1, "1r1w scrub corrected one word");
    tp_rd_en   = 1'b1;
    tp_rd_addr = 4'd3;
    step();
    tp_idle();
    check(!tp_single && tp_raw == tp_model[3], "1r1w word clean after scrub");

    // Every codeword bit, data, check and overall parity, is written back
    for (int k = 0; k < RAM_W + RAM_ECC; k++) begin
      base_corr  = tp_corr_count;
      tp_wr_en   = 1'b1;
      tp_wr_addr = 4'd12;
      tp_wdata   = RAM_W'($urandom);
      step();
      tp_idle();
      tp_model[12] = tp_wdata;
      u_tp.flip_bit(4'd12, 5'(k));
      step();
      for (int n = 0; n < RAM_DEPTH; n++) begin
        tp_tick = 1'b1;
        step();
        tp_tick = 1'b0;
        repeat (3) step();
      end
      check(tp_corr_count == base_corr + 1, $sformatf("1r1w bit %0d scrubbed", k));
      tp_rd_en   = 1'b1;
      tp_rd_addr = 4'd12;
      step();
      tp_idle();
      check(!tp_single && !tp_double && tp_raw == tp_model[12], $sformatf(
            "1r1w bit %0d clean after scrub", k));
    end

    // Write in the scrub read cycle skips the step
    base_corr = tp_corr_count;
    u_tp.flip_bit(4'd6, 5'd2);
    step();
    while (int'(u_tp.scrub_next_r) != 6) begin
      tp_tick = 1'b1;
      step();
      tp_tick = 1'b0;
      repeat (3) step();
    end
    tp_tick    = 1'b1;
    tp_wr_en   = 1'b1;
    tp_wr_addr = 4'd6;
    tp_wdata   = 20'hC0FFE;
    step();
    tp_idle();
    tp_model[6] = 20'hC0FFE;
    repeat (4) step();
    tp_rd_en   = 1'b1;
    tp_rd_addr = 4'd6;
    step();
    tp_idle();
    check(!tp_single && !tp_double && tp_raw == 20'hC0FFE, "1r1w same-cycle write survives");
    check(tp_corr_count == base_corr && tp_uncorr_count == 0, "1r1w skipped step reports nothing");

    // A user read of the word due for write-back holds the write-back off
    base_corr = tp_corr_count;
    u_tp.flip_bit(4'd9, 5'd5);
    step();
    while (int'(u_tp.scrub_next_r) != 9) begin
      tp_tick = 1'b1;
      step();
      tp_tick = 1'b0;
      repeat (3) step();
    end
    tp_tick = 1'b1;
    step();
    tp_tick    = 1'b0;
    tp_rd_en   = 1'b1;
    tp_rd_addr = 4'd9;
    repeat (6) begin
      step();
      check(tp_single && tp_rdata == tp_model[9], "1r1w read during held write-back");
    end
    tp_idle();
    repeat (3) step();
    check(tp_corr_count == base_corr + 1, "1r1w held write-back counted once");
    tp_rd_en   = 1'b1;
    tp_rd_addr = 4'd9;
    step();
    tp_idle();
    check(!tp_single && !tp_double && tp_raw == tp_model[9], "1r1w write-back after the reads");

`ifndef FJ_ASSERT
    // Collision model: a read of the word written in the same cycle is unknown
    tp_wr_en   = 1'b1;
    tp_wr_addr = 4'd2;
    tp_wdata   = 20'h2468A;
    tp_rd_en   = 1'b1;
    tp_rd_addr = 4'd2;
    step();
    tp_idle();
    tp_model[2] = 20'h2468A;
`ifdef VERILATOR
    check(tp_double, "1r1w collision flagged as a double error");
`else
    check($isunknown(tp_raw), "1r1w collision returns X");
`endif
    tp_rd_en   = 1'b1;
    tp_rd_addr = 4'd2;
    step();
    tp_idle();
    check(!tp_single && !tp_double && tp_raw == 20'h2468A, "1r1w word intact after collision");
`endif
    $display("1r1w ram: done");
  endtask

  // ===========================================================================
  // RAM wrappers with registered read data
  // ===========================================================================
  logic             sq_req;
  logic             sq_we;
  logic [      3:0] sq_addr;
  logic [RAM_W-1:0] sq_wdata;
  logic [RAM_W-1:0] sq_rdata;
  logic [RAM_W-1:0] sq_raw;
  logic             sq_single;
  logic             sq_double;
  logic             sq_init_done;
  logic             sq_tick;
  logic             sq_corr;
  logic             sq_uncorr;

  fj_ram_sp #(
      .DATA_W (RAM_W),
      .DEPTH  (RAM_DEPTH),
      .OUT_REG(1'b1)
  ) u_sq (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_req         (sq_req),
      .i_we          (sq_we),
      .i_addr        (sq_addr),
      .i_wdata       (sq_wdata),
      .o_rdata       (sq_rdata),
      .o_rdata_raw   (sq_raw),
      .o_rd_single   (sq_single),
      .o_rd_double   (sq_double),
      .o_init_done   (sq_init_done),
      .i_scrub_tick  (sq_tick),
      .o_scrub_corr  (sq_corr),
      .o_scrub_uncorr(sq_uncorr)
  );

  logic             tq_wr_en;
  logic [      3:0] tq_wr_addr;
  logic [RAM_W-1:0] tq_wdata;
  logic             tq_rd_en;
  logic [      3:0] tq_rd_addr;
  logic [RAM_W-1:0] tq_rdata;
  logic [RAM_W-1:0] tq_raw;
  logic             tq_single;
  logic             tq_double;
  logic             tq_init_done;
  logic             tq_tick;
  logic             tq_corr;
  logic             tq_uncorr;

  fj_ram_1r1w #(
      .DATA_W (RAM_W),
      .DEPTH  (RAM_DEPTH),
      .OUT_REG(1'b1)
  ) u_tq (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_wr_en       (tq_wr_en),
      .i_wr_addr     (tq_wr_addr),
      .i_wdata       (tq_wdata),
      .i_rd_en       (tq_rd_en),
      .i_rd_addr     (tq_rd_addr),
      .o_rdata       (tq_rdata),
      .o_rdata_raw   (tq_raw),
      .o_rd_single   (tq_single),
      .o_rd_double   (tq_double),
      .o_init_done   (tq_init_done),
      .i_scrub_tick  (tq_tick),
      .o_scrub_corr  (tq_corr),
      .o_scrub_uncorr(tq_uncorr)
  );

  int sq_corr_count;
  int tq_corr_count;
  int tq_uncorr_count;

  always @(posedge clk) begin
    if (sq_corr) sq_corr_count <= sq_corr_count + 1;
    if (tq_corr) tq_corr_count <= tq_corr_count + 1;
    if (tq_uncorr) tq_uncorr_count <= tq_uncorr_count + 1;
  end

  logic [RAM_W-1:0] sq_model[RAM_DEPTH];
  logic [RAM_W-1:0] tq_model[RAM_DEPTH];

  task automatic sq_idle();
    sq_req  = 1'b0;
    sq_we   = 1'b0;
    sq_tick = 1'b0;
  endtask

  task automatic sq_write(input int addr, input logic [RAM_W-1:0] data);
    sq_req   = 1'b1;
    sq_we    = 1'b1;
    sq_addr  = 4'(addr);
    sq_wdata = data;
    step();
    sq_idle();
    sq_model[addr] = data;
  endtask

  // The word is checked two cycles after the request, and the cycle before
  // that must still show the word of the previous read
  task automatic sq_read(input int addr, output logic single, output logic [RAM_W-1:0] raw);
    logic [RAM_W-1:0] held_word;
    held_word = sq_rdata;
    sq_req = 1'b1;
    sq_we = 1'b0;
    sq_addr = 4'(addr);
    step();
    sq_idle();
    check(sq_rdata == held_word, "sq word held in the cycle after the read");
    step();
    check(sq_rdata == sq_model[addr] || sq_double, $sformatf(
          "sq read %0d: %h vs %h", addr, sq_rdata, sq_model[addr]));
    single = sq_single;
    raw    = sq_raw;
  endtask

  task automatic sq_scrub_all();
    for (int n = 0; n < RAM_DEPTH; n++) begin
      sq_tick = 1'b1;
      step();
      sq_tick = 1'b0;
      repeat (4) step();
    end
  endtask

  task automatic test_ram_sp_out_reg();
    logic single;
    logic [RAM_W-1:0] raw;
    int base_corr;

    sq_idle();
    while (!sq_init_done) step();
    for (int a = 0; a < RAM_DEPTH; a++) sq_model[a] = '0;

    for (int n = 0; n < 2000; n++) begin
      int a;
      a = $urandom_range(RAM_DEPTH - 1);
      if ($urandom_range(1)) sq_write(a, RAM_W'($urandom));
      else begin
        sq_read(a, single, raw);
        check(!single && !sq_double && raw == sq_model[a], "sq clean read");
        sq_tick = 1'($urandom_range(1));
        step();
        sq_tick = 1'b0;
        check(sq_rdata == sq_model[a], "sq read data held");
      end
    end
    repeat (5) step();

    base_corr = sq_corr_count;
    sq_write(4, 20'h3C3C3);
    u_sq.flip_bit(4'd4, 5'd6);
    step();
    sq_read(4, single, raw);
    check(single && !sq_double && raw == (20'h3C3C3 ^ 20'h40), "sq single error seen");
    sq_scrub_all();
    check(sq_corr_count == base_corr + 1, "sq scrub corrected one word");
    sq_read(4, single, raw);
    check(!single && !sq_double && raw == 20'h3C3C3, "sq word clean after scrub");
    $display("sp ram with registered output: done");
  endtask

  task automatic tq_idle();
    tq_wr_en = 1'b0;
    tq_rd_en = 1'b0;
    tq_tick  = 1'b0;
  endtask

  task automatic test_ram_1r1w_out_reg();
    logic [RAM_W-1:0] next_data;
    logic             next_valid;
    logic [RAM_W-1:0] shown_data;
    logic             shown_valid;
    int               base_corr;

    tq_idle();
    while (!tq_init_done) step();
    for (int a = 0; a < RAM_DEPTH; a++) tq_model[a] = '0;

    // A read shows its word two cycles later and holds it until the word of
    // the next read replaces it
    next_valid  = 1'b0;
    next_data   = '0;
    shown_valid = 1'b0;
    shown_data  = '0;
    for (int n = 0; n < 4000; n++) begin
      tq_wr_en   = 1'($urandom_range(1));
      tq_wr_addr = 4'($urandom);
      tq_wdata   = RAM_W'($urandom);
      tq_rd_en   = 1'($urandom_range(1));
      tq_rd_addr = 4'($urandom);
      tq_tick    = ($urandom_range(3) == 0);
      // Often write the word the scrubber reads next or has just read
      case ($urandom_range(
          5
      ))
        0: tq_wr_addr = u_tq.scrub_next_r;
        1: tq_wr_addr = u_tq.scrub_addr_r;
        default: ;
      endcase
      if (tq_wr_en && tq_rd_addr == tq_wr_addr) tq_rd_en = 1'b0;
      #1;
      if (shown_valid) begin
        check(tq_rdata == shown_data && !tq_single && !tq_double, $sformatf(
              "1r1w registered read %h vs %h", tq_rdata, shown_data));
      end
      if (next_valid) begin
        shown_valid = 1'b1;
        shown_data  = next_data;
      end
      next_valid = tq_rd_en;
      if (tq_rd_en) next_data = tq_model[tq_rd_addr];
      @(posedge clk);
      if (tq_wr_en) tq_model[tq_wr_addr] = tq_wdata;
      step();
    end
    tq_idle();
    repeat (4) step();
    for (int a = 0; a < RAM_DEPTH; a++) begin
      tq_rd_en   = 1'b1;
      tq_rd_addr = 4'(a);
      step();
      tq_idle();
      step();
      check(!tq_single && !tq_double && tq_raw == tq_model[a], "1r1w registered word intact");
    end

    base_corr = tq_corr_count;
    u_tq.flip_bit(4'd11, 5'd9);
    step();
    tq_rd_en   = 1'b1;
    tq_rd_addr = 4'd11;
    step();
    tq_idle();
    step();
    check(tq_single && tq_rdata == tq_model[11] && tq_raw != tq_model[11],
          "1r1w registered single seen");
    for (int n = 0; n < RAM_DEPTH; n++) begin
      tq_tick = 1'b1;
      step();
      tq_tick = 1'b0;
      repeat (3) step();
    end
    check(tq_corr_count == base_corr + 1 && tq_uncorr_count == 0,
          "1r1w registered scrub corrected one word");
    tq_rd_en   = 1'b1;
    tq_rd_addr = 4'd11;
    step();
    tq_idle();
    step();
    check(!tq_single && tq_raw == tq_model[11], "1r1w registered word clean after scrub");
    $display("1r1w ram with registered output: done");
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    errors          = 0;
    cycle           = 0;
    sp_corr_count   = 0;
    sp_uncorr_count = 0;
    tp_corr_count   = 0;
    tp_uncorr_count = 0;
    rst_n           = 1'b0;
    ff_in_valid     = 1'b0;
    ff_in_data      = '0;
    ff_out_ready    = 1'b0;
    sk_in_valid     = 1'b0;
    sk_in_data      = '0;
    sk_out_ready    = 1'b0;
    arb_req         = '0;
    arb_take        = 1'b0;
    sp_req          = 1'b0;
    sp_we           = 1'b0;
    sp_addr         = '0;
    sp_wdata        = '0;
    sp_tick         = 1'b0;
    tp_wr_en        = 1'b0;
    tp_wr_addr      = '0;
    tp_wdata        = '0;
    tp_rd_en        = 1'b0;
    tp_rd_addr      = '0;
    tp_tick         = 1'b0;
    sq_corr_count   = 0;
    tq_corr_count   = 0;
    tq_uncorr_count = 0;
    sq_req          = 1'b0;
    sq_we           = 1'b0;
    sq_addr         = '0;
    sq_wdata        = '0;
    sq_tick         = 1'b0;
    tq_wr_en        = 1'b0;
    tq_wr_addr      = '0;
    tq_wdata        = '0;
    tq_rd_en        = 1'b0;
    tq_rd_addr      = '0;
    tq_tick         = 1'b0;
    repeat (3) step();
    rst_n = 1'b1;

    fork
      test_ram_sp();
      test_ram_1r1w();
      test_ram_sp_out_reg();
      test_ram_1r1w_out_reg();
    join
    test_secded();
    test_fifo();
    test_skid();
    test_arb();

    if (errors == 0) begin
      $display("PASS: tb_common");
      $finish;
    end else begin
      $display("FAIL: tb_common, %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
