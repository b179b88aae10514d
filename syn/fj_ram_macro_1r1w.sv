// =============================================================================
// fj_ram_macro_1r1w.sv : two-port SRAM macro tiling
// =============================================================================

// Port A of every tile writes and port B reads. BIST and delay pins are tied
// off as the kit datasheet requires (A_DLY and B_DLY high).
`define FJ_TILE_2P(NAME)                        \
  NAME u_macro (                                \
      .A_CLK (i_clk),                           \
      .A_MEN (bank_write[bank]),                \
      .A_WEN (bank_write[bank]),                \
      .A_REN (1'b0),                            \
      .A_ADDR(write_row),                       \
      .A_DIN (write_pad[slice*TILE_W+:WIDTH]),  \
      .A_DLY (1'b1),                            \
      .A_DOUT(),                                \
      .B_CLK (i_clk),                           \
      .B_MEN (bank_read[bank]),                 \
      .B_WEN (1'b0),                            \
      .B_REN (bank_read[bank]),                 \
      .B_ADDR(read_row),                        \
      .B_DIN ('0),                              \
      .B_DLY (1'b1),                            \
      .B_DOUT(bank_dout[bank][slice*TILE_W+:WIDTH]) \
  );

`define FJ_TILE_2P_BIST(NAME)                   \
  NAME u_macro (                                \
      .A_CLK      (i_clk),                      \
      .A_MEN      (bank_write[bank]),           \
      .A_WEN      (bank_write[bank]),           \
      .A_REN      (1'b0),                       \
      .A_ADDR     (write_row),                  \
      .A_DIN      (write_pad[slice*TILE_W+:WIDTH]), \
      .A_DLY      (1'b1),                       \
      .A_DOUT     (),                           \
      .A_BM       ('1),                         \
      .A_BIST_CLK (1'b0),                       \
      .A_BIST_EN  (1'b0),                       \
      .A_BIST_MEN (1'b0),                       \
      .A_BIST_WEN (1'b0),                       \
      .A_BIST_REN (1'b0),                       \
      .A_BIST_ADDR('0),                         \
      .A_BIST_DIN ('0),                         \
      .A_BIST_BM  ('0),                         \
      .B_CLK      (i_clk),                      \
      .B_MEN      (bank_read[bank]),            \
      .B_WEN      (1'b0),                       \
      .B_REN      (bank_read[bank]),            \
      .B_ADDR     (read_row),                   \
      .B_DIN      ('0),                         \
      .B_DLY      (1'b1),                       \
      .B_DOUT     (bank_dout[bank][slice*TILE_W+:WIDTH]), \
      .B_BM       ('0),                         \
      .B_BIST_CLK (1'b0),                       \
      .B_BIST_EN  (1'b0),                       \
      .B_BIST_MEN (1'b0),                       \
      .B_BIST_WEN (1'b0),                       \
      .B_BIST_REN (1'b0),                       \
      .B_BIST_ADDR('0),                         \
      .B_BIST_DIN ('0),                         \
      .B_BIST_BM  ('0)                          \
  );

module fj_ram_macro_1r1w #(
    parameter  int unsigned WORD_W = 64,
    parameter  int unsigned DEPTH  = 512,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_write_en,
    input  logic [ADDR_W-1:0] i_write_addr,
    input  logic [WORD_W-1:0] i_write_word,
    input  logic              i_read_en,
    input  logic [ADDR_W-1:0] i_read_addr,
    output logic [WORD_W-1:0] o_read_word
);

  // ---------------------------------------------------------------------------
  // Tile geometry
  // ---------------------------------------------------------------------------
  function automatic int unsigned last_width(int unsigned depth, int unsigned bits);
    if (depth == 64) return (bits <= 22) ? 22 : 32;
    if (depth == 1024) return (bits <= 16) ? 16 : 32;
    if (bits <= 8) return 8;
    if (bits <= 16) return 16;
    return 32;
  endfunction

  localparam int unsigned TILE_D = (DEPTH <= 64) ? 64 : (DEPTH <= 256) ? 256 :
      (DEPTH <= 512) ? 512 : 1024;
  localparam int unsigned ROW_W = $clog2(TILE_D);
  localparam int unsigned TILE_W = 32;
  localparam int unsigned SLICES = (WORD_W + TILE_W - 1) / TILE_W;
  localparam int unsigned LAST_W = last_width(TILE_D, WORD_W - (SLICES - 1) * TILE_W);
  localparam int unsigned PAD_W = (SLICES - 1) * TILE_W + LAST_W;
  localparam int unsigned BANKS = (DEPTH + TILE_D - 1) / TILE_D;
  localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;

  // ---------------------------------------------------------------------------
  // Bank decode
  // ---------------------------------------------------------------------------
  logic [ROW_W-1:0] write_row;
  logic [ROW_W-1:0] read_row;
  logic [BANK_W-1:0] write_bank;
  logic [BANK_W-1:0] read_bank;
  logic [BANK_W-1:0] read_bank_r;
  logic [BANKS-1:0] bank_write;
  logic [BANKS-1:0] bank_read;
  logic [PAD_W-1:0] write_pad;
  logic [PAD_W-1:0] bank_dout[BANKS];

  if (BANKS > 1) begin : g_banked
    assign write_row  = i_write_addr[ROW_W-1:0];
    assign read_row   = i_read_addr[ROW_W-1:0];
    assign write_bank = i_write_addr[ADDR_W-1:ROW_W];
    assign read_bank  = i_read_addr[ADDR_W-1:ROW_W];
  end else begin : g_single
    assign write_row  = ROW_W'(i_write_addr);
    assign read_row   = ROW_W'(i_read_addr);
    assign write_bank = '0;
    assign read_bank  = '0;
  end

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      bank_write[b] = i_write_en && (write_bank == BANK_W'(b));
      bank_read[b]  = i_read_en && (read_bank == BANK_W'(b));
    end
  end

  assign write_pad = PAD_W'(i_write_word);

  // ---------------------------------------------------------------------------
  // Tiles
  // ---------------------------------------------------------------------------
  // Port A only writes, so its read data is left open
  /* verilator lint_off PINCONNECTEMPTY */
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
      localparam int unsigned WIDTH = (slice == SLICES - 1) ? LAST_W : TILE_W;

      if (TILE_D == 64 && WIDTH == 22) begin : g_64x22
        `FJ_TILE_2P(RM_IHPSG13_2P_64x22_c2)
      end else if (TILE_D == 64) begin : g_64x32
        `FJ_TILE_2P(RM_IHPSG13_2P_64x32_c2)
      end else if (TILE_D == 256 && WIDTH == 8) begin : g_256x8
        `FJ_TILE_2P_BIST(RM_IHPSG13_2P_256x8_c2_bm_bist)
      end else if (TILE_D == 256 && WIDTH == 16) begin : g_256x16
        `FJ_TILE_2P_BIST(RM_IHPSG13_2P_256x16_c2_bm_bist)
      end else if (TILE_D == 256) begin : g_256x32
        `FJ_TILE_2P_BIST(RM_IHPSG13_2P_256x32_c2_bm_bist)
      end else if (TILE_D == 512 && WIDTH == 8) begin : g_512x8
        `FJ_TILE_2P_BIST(RM_IHPSG13_2P_512x8_c2_bm_bist)
      end else if (TILE_D == 512 && WIDTH == 16) begin : g_512x16
        `FJ_TILE_2P_BIST(RM_IHPSG13_2P_512x16_c2_bm_bist)
      end else if (TILE_D == 512) begin : g_512x32
        `FJ_TILE_2P_BIST(RM_IHPSG13_2P_512x32_c2_bm_bist)
      end else if (WIDTH == 16) begin : g_1024x16
        `FJ_TILE_2P_BIST(RM_IHPSG13_2P_1024x16_c2_bm_bist)
      end else begin : g_1024x32
        `FJ_TILE_2P_BIST(RM_IHPSG13_2P_1024x32_c2_bm_bist)
      end
    end
  end
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // Read mux
  // ---------------------------------------------------------------------------
  // The tiles hold their output between reads, so only the bank select needs
  // a register to keep the word stable as the behavioural array does.
  always_ff @(posedge i_clk) begin
    if (i_read_en) read_bank_r <= read_bank;
  end

  assign o_read_word = WORD_W'(bank_dout[read_bank_r]);

endmodule

`undef FJ_TILE_2P
`undef FJ_TILE_2P_BIST
