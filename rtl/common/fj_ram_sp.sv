// =============================================================================
// fj_ram_sp.sv : single-port RAM with SECDED and scrubber
// =============================================================================

module fj_ram_sp #(
    parameter  int unsigned DATA_W  = 64,
    parameter  int unsigned DEPTH   = 512,
    parameter  bit          OUT_REG = 1'b0,
    localparam int unsigned ADDR_W  = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_req,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [DATA_W-1:0] i_wdata,
    output logic [DATA_W-1:0] o_rdata,
    output logic [DATA_W-1:0] o_rdata_raw,
    output logic              o_rd_single,
    output logic              o_rd_double,
    output logic              o_init_done,
    input  logic              i_scrub_tick,
    output logic              o_scrub_corr,
    output logic              o_scrub_uncorr
);

  localparam int unsigned ECC_W = fj_cpr_pkg::ecc_bits(DATA_W);
  localparam int unsigned WORD_W = DATA_W + ECC_W;
  localparam int unsigned BIT_W = $clog2(WORD_W);
  localparam int unsigned HAM_W = ECC_W - 1;
  localparam logic [ADDR_W-1:0] LAST_ADDR = ADDR_W'(DEPTH - 1);

  // Codeword position of each data bit, as in fj_secded_enc
  function automatic logic [DATA_W*HAM_W-1:0] data_positions();
    logic [DATA_W*HAM_W-1:0] positions;
    int unsigned pos;
    pos = 3;
    for (int unsigned i = 0; i < DATA_W; i++) begin
      if ((pos & (pos - 1)) == 0) pos++;
      positions[i*HAM_W+:HAM_W] = HAM_W'(pos);
      pos++;
    end
    return positions;
  endfunction

  localparam logic [DATA_W*HAM_W-1:0] DATA_POS = data_positions();

  // ---------------------------------------------------------------------------
  // Array
  // ---------------------------------------------------------------------------
  logic              array_we;
  logic [ADDR_W-1:0] array_waddr;
  logic [WORD_W-1:0] array_wword;

`ifndef FJ_SRAM_MACRO
  // Each word is {ecc, data}. The testbench may flip bits of mem directly.
  logic [WORD_W-1:0] mem[DEPTH];

  always_ff @(posedge i_clk) begin
    if (array_we) mem[array_waddr] <= array_wword;
  end
`endif

  // ---------------------------------------------------------------------------
  // Init sweep
  // ---------------------------------------------------------------------------
  logic              init_done_r;
  logic [ADDR_W-1:0] init_addr_r;
  logic [ ECC_W-1:0] zero_ecc;

  fj_secded_enc #(
      .DATA_W(DATA_W)
  ) u_zero_enc (
      .i_data('0),
      .o_ecc (zero_ecc)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r <= 1'b0;
      init_addr_r <= '0;
    end else if (!init_done_r) begin
      init_addr_r <= init_addr_r + 1'b1;
      if (init_addr_r == LAST_ADDR) init_done_r <= 1'b1;
    end
  end

  assign o_init_done = init_done_r;

  // ---------------------------------------------------------------------------
  // User port
  // ---------------------------------------------------------------------------
  logic              user_rd;
  logic              user_wr;
  logic [WORD_W-1:0] read_word_r;
  logic [WORD_W-1:0] user_word;
  logic [ ECC_W-1:0] user_ecc;

  assign user_rd = i_req && !i_we;
  assign user_wr = i_req && i_we;

  fj_secded_enc #(
      .DATA_W(DATA_W)
  ) u_user_enc (
      .i_data(i_wdata),
      .o_ecc (user_ecc)
  );

`ifndef FJ_SRAM_MACRO
  always_ff @(posedge i_clk) begin
    if (user_rd) read_word_r <= mem[i_addr];
  end
`endif

  // With OUT_REG the word is registered once more after the array and
  // decoded from there, two cycles after the read.
  if (OUT_REG) begin : g_out_reg
    logic              user_rd_r;
    logic [WORD_W-1:0] user_word_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) user_rd_r <= 1'b0;
      else user_rd_r <= user_rd;
    end

    always_ff @(posedge i_clk) begin
      if (user_rd_r) user_word_r <= read_word_r;
    end

    assign user_word = user_word_r;
  end else begin : g_out_direct
    assign user_word = read_word_r;
  end

  // The any-error flag is not needed here, single and double cover it
  /* verilator lint_off PINCONNECTEMPTY */
  fj_secded_dec #(
      .DATA_W(DATA_W)
  ) u_read_dec (
      .i_data       (user_word[DATA_W-1:0]),
      .i_ecc        (user_word[WORD_W-1:DATA_W]),
      .o_data       (o_rdata),
      .o_syndrome_nz(),
      .o_single     (o_rd_single),
      .o_double     (o_rd_double)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign o_rdata_raw = user_word[DATA_W-1:0];

  // ---------------------------------------------------------------------------
  // Scrubber
  // ---------------------------------------------------------------------------
  logic              tick_pending_r;
  logic [ADDR_W-1:0] scrub_next_r;
  logic              scrub_rd;
  logic              scrub_load_r;
  logic              scrub_check_r;
  logic [ADDR_W-1:0] scrub_addr_r;
  logic              scrub_hit_r;
  logic [WORD_W-1:0] scrub_rword;
  logic [WORD_W-1:0] scrub_word_r;
  logic              user_hits_scrub;
  logic              scrub_single;
  logic              scrub_double;
  logic [ ECC_W-1:0] scrub_ecc;
  logic              scrub_parity_unused;
  logic [ HAM_W-1:0] scrub_syndrome;
  logic [WORD_W-1:0] scrub_flip;
  logic              wb_pending_r;
  logic [WORD_W-1:0] wb_word_r;
  logic              wb_go;

  assign scrub_rd = init_done_r && (tick_pending_r || i_scrub_tick) && !i_req &&
      !scrub_load_r && !scrub_check_r && !wb_pending_r;
  assign user_hits_scrub = user_wr && (i_addr == scrub_addr_r);
  assign wb_go = wb_pending_r && !i_req;

  // Only the error class is taken from the decoder here
  /* verilator lint_off PINCONNECTEMPTY */
  fj_secded_dec #(
      .DATA_W(DATA_W)
  ) u_scrub_dec (
      .i_data       (scrub_word_r[DATA_W-1:0]),
      .i_ecc        (scrub_word_r[WORD_W-1:DATA_W]),
      .o_data       (),
      .o_syndrome_nz(),
      .o_single     (scrub_single),
      .o_double     (scrub_double)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Write-back word
  // A single error is repaired by flipping the codeword bit that the syndrome
  // names, data or check bit, with the overall parity bit for a zero syndrome.
  // This gives the re-encoded word without an encoder after the correction.
  fj_secded_enc #(
      .DATA_W(DATA_W)
  ) u_scrub_enc (
      .i_data(scrub_word_r[DATA_W-1:0]),
      .o_ecc (scrub_ecc)
  );

  assign scrub_syndrome      = scrub_ecc[HAM_W-1:0] ^ scrub_word_r[DATA_W+:HAM_W];
  assign scrub_parity_unused = scrub_ecc[HAM_W];

  always_comb begin
    for (int unsigned i = 0; i < DATA_W; i++) begin
      scrub_flip[i] = (scrub_syndrome == DATA_POS[i*HAM_W+:HAM_W]);
    end
    for (int unsigned j = 0; j < HAM_W; j++) begin
      scrub_flip[DATA_W+j] = (scrub_syndrome == HAM_W'(1 << j));
    end
    scrub_flip[WORD_W-1] = (scrub_syndrome == '0);
  end

`ifndef FJ_SRAM_MACRO
  always_ff @(posedge i_clk) begin
    if (scrub_rd) scrub_rword <= mem[scrub_next_r];
  end
`endif

  // The scrub word is registered before its check, so no SECDED logic
  // follows the macro access in one cycle.
  always_ff @(posedge i_clk) begin
    if (scrub_load_r) scrub_word_r <= scrub_rword;
  end

  always_ff @(posedge i_clk) begin
    if (scrub_check_r) wb_word_r <= scrub_word_r ^ scrub_flip;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tick_pending_r <= 1'b0;
      scrub_next_r   <= '0;
      scrub_load_r   <= 1'b0;
      scrub_check_r  <= 1'b0;
      scrub_addr_r   <= '0;
      scrub_hit_r    <= 1'b0;
      wb_pending_r   <= 1'b0;
      o_scrub_corr   <= 1'b0;
      o_scrub_uncorr <= 1'b0;
    end else begin
      o_scrub_corr   <= scrub_check_r && scrub_single;
      o_scrub_uncorr <= scrub_check_r && scrub_double;

      // Step request
      if (scrub_rd) tick_pending_r <= 1'b0;
      else if (i_scrub_tick && init_done_r) tick_pending_r <= 1'b1;

      // Read, then load
      scrub_load_r  <= scrub_rd;
      scrub_check_r <= scrub_load_r;
      if (scrub_rd) begin
        scrub_addr_r <= scrub_next_r;
        scrub_next_r <= (scrub_next_r == LAST_ADDR) ? '0 : scrub_next_r + 1'b1;
      end
      if (scrub_load_r) scrub_hit_r <= user_hits_scrub;

      // Check, then write back unless the user got there first
      if (scrub_check_r) begin
        wb_pending_r <= scrub_single && !scrub_hit_r && !user_hits_scrub;
      end else if (wb_go || user_hits_scrub) begin
        wb_pending_r <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Write mux
  // ---------------------------------------------------------------------------
  always_comb begin
    array_we    = 1'b0;
    array_waddr = i_addr;
    array_wword = {user_ecc, i_wdata};
    if (!init_done_r) begin
      array_we    = 1'b1;
      array_waddr = init_addr_r;
      array_wword = {zero_ecc, {DATA_W{1'b0}}};
    end else if (user_wr) begin
      array_we = 1'b1;
    end else if (wb_go) begin
      array_we    = 1'b1;
      array_waddr = scrub_addr_r;
      array_wword = wb_word_r;
    end
  end

`ifndef SYNTHESIS
  // Testbench hook: invert one stored bit (data bits first, then ecc bits)
  task automatic flip_bit(input logic [ADDR_W-1:0] addr, input logic [BIT_W-1:0] bit_index);
    mem[addr][bit_index] <= ~mem[addr][bit_index];
  endtask
`endif

  // ---------------------------------------------------------------------------
  // SRAM macro
  // ---------------------------------------------------------------------------
`ifdef FJ_SRAM_MACRO
  fj_ram_macro_sp #(
      .WORD_W(WORD_W),
      .DEPTH (DEPTH)
  ) u_macro (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_write_en  (array_we),
      .i_write_addr(array_waddr),
      .i_write_word(array_wword),
      .i_user_read (user_rd),
      .i_user_addr (i_addr),
      .o_user_word (read_word_r),
      .i_scrub_read(scrub_rd),
      .i_scrub_addr(scrub_next_r),
      .o_scrub_word(scrub_rword)
  );
`endif

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FJ_ASSERT
  a_no_access_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_req && !init_done_r))
  else $error("fj_ram_sp: access before init done");

  a_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(array_we && (user_rd || scrub_rd)) && !(user_rd && scrub_rd))
  else $error("fj_ram_sp: two array accesses in one cycle");
`endif

endmodule
