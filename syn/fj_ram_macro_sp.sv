// =============================================================================
// fj_ram_macro_sp.sv : single-port SRAM macro tiling
// =============================================================================

// A_DLY must be tied high and BIST is tied off, as the kit datasheet requires.
`define FJ_TILE_1P(NAME)                        \
  NAME u_macro (                                \
      .A_CLK      (i_clk),                      \
      .A_MEN      (bank_enable[bank]),          \
      .A_WEN      (bank_write[bank]),           \
      .A_REN      (bank_read[bank]),            \
      .A_ADDR     (row),                        \
      .A_DIN      (write_pad[slice*TILE_W+:WIDTH]), \
      .A_DLY      (1'b1),                       \
      .A_DOUT     (bank_dout[bank][slice*TILE_W+:WIDTH]), \
      .A_BM       ('1),                         \
      .A_BIST_CLK (1'b0),                       \
      .A_BIST_EN  (1'b0),                       \
      .A_BIST_MEN (1'b0),                       \
      .A_BIST_WEN (1'b0),                       \
      .A_BIST_REN (1'b0),                       \
      .A_BIST_ADDR('0),                         \
      .A_BIST_DIN ('0),                         \
      .A_BIST_BM  ('0)                          \
  );

module fj_ram_macro_sp #(
    parameter  int unsigned WORD_W = 64,
    parameter  int unsigned DEPTH  = 512,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_write_en,
    input  logic [ADDR_W-1:0] i_write_addr,
    input  logic [WORD_W-1:0] i_write_word,
    input  logic              i_user_read,
    input  logic [ADDR_W-1:0] i_user_addr,
    output logic [WORD_W-1:0] o_user_word,
    input  logic              i_scrub_read,
    input  logic [ADDR_W-1:0] i_scrub_addr,
    output logic [WORD_W-1:0] o_scrub_word
);

  // ---------------------------------------------------------------------------
  // Tile geometry
  // ---------------------------------------------------------------------------
  function automatic int unsigned last_width(int unsigned depth, int unsigned bits);
    if (depth == 64) return 64;
    if (bits <= 8) return 8;
    if (bits <= 16) return 16;
    if (bits <= 32) return 32;
    if (bits <= 48 && depth == 256) return 48;
    return 64;
  endfunction

  localparam int unsigned TILE_D = (DEPTH <= 64) ? 64 : (DEPTH <= 256) ? 256 :
      (DEPTH <= 512) ? 512 : 1024;
  localparam int unsigned ROW_W = $clog2(TILE_D);
  localparam int unsigned TILE_W = 64;
  localparam int unsigned SLICES = (WORD_W + TILE_W - 1) / TILE_W;
  localparam int unsigned LAST_W = last_width(TILE_D, WORD_W - (SLICES - 1) * TILE_W);
  localparam int unsigned PAD_W = (SLICES - 1) * TILE_W + LAST_W;
  localparam int unsigned BANKS = (DEPTH + TILE_D - 1) / TILE_D;
  localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;

  // ---------------------------------------------------------------------------
  // Port select
  // ---------------------------------------------------------------------------
  // Writes, user reads and scrub reads never share a cycle in fj_ram_sp, so
  // one tile port serves all three.
  logic [ADDR_W-1:0] addr;
  logic              read;
  logic [ ROW_W-1:0] row;
  logic [BANK_W-1:0] bank_sel;
  logic [BANK_W-1:0] bank_sel_r;
  logic [ BANKS-1:0] bank_enable;
  logic [ BANKS-1:0] bank_write;
  logic [ BANKS-1:0] bank_read;
  logic [ PAD_W-1:0] write_pad;
  logic [ PAD_W-1:0] bank_dout   [BANKS];

  assign read = i_user_read || i_scrub_read;
  assign addr = i_write_en ? i_write_addr : i_user_read ? i_user_addr : i_scrub_addr;

  if (BANKS > 1) begin : g_banked
    assign row      = addr[ROW_W-1:0];
    assign bank_sel = addr[ADDR_W-1:ROW_W];
  end else begin : g_single
    assign row      = ROW_W'(addr);
    assign bank_sel = '0;
  end

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      bank_write[b]  = i_write_en && (bank_sel == BANK_W'(b));
      bank_read[b]   = read && !i_write_en && (bank_sel == BANK_W'(b));
      bank_enable[b] = bank_write[b] || bank_read[b];
    end
  end

  assign write_pad = PAD_W'(i_write_word);

  // ---------------------------------------------------------------------------
  // Tiles
  // ---------------------------------------------------------------------------
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
      localparam int unsigned WIDTH = (slice == SLICES - 1) ? LAST_W : TILE_W;

      if (TILE_D == 64) begin : g_64x64
        `FJ_TILE_1P(RM_IHPSG13_1P_64x64_c2_bm_bist)
      end else if (TILE_D == 256 && WIDTH == 8) begin : g_256x8
        `FJ_TILE_1P(RM_IHPSG13_1P_256x8_c3_bm_bist)
      end else if (TILE_D == 256 && WIDTH == 16) begin : g_256x16
        `FJ_TILE_1P(RM_IHPSG13_1P_256x16_c2_bm_bist)
      end else if (TILE_D == 256 && WIDTH == 32) begin : g_256x32
        `FJ_TILE_1P(RM_IHPSG13_1P_256x32_c2_bm_bist)
      end else if (TILE_D == 256 && WIDTH == 48) begin : g_256x48
        `FJ_TILE_1P(RM_IHPSG13_1P_256x48_c2_bm_bist)
      end else if (TILE_D == 256) begin : g_256x64
        `FJ_TILE_1P(RM_IHPSG13_1P_256x64_c2_bm_bist)
      end else if (TILE_D == 512 && WIDTH == 8) begin : g_512x8
        `FJ_TILE_1P(RM_IHPSG13_1P_512x8_c3_bm_bist)
      end else if (TILE_D == 512 && WIDTH == 16) begin : g_512x16
        `FJ_TILE_1P(RM_IHPSG13_1P_512x16_c2_bm_bist)
      end else if (TILE_D == 512 && WIDTH == 32) begin : g_512x32
        `FJ_TILE_1P(RM_IHPSG13_1P_512x32_c2_bm_bist)
      end else if (TILE_D == 512) begin : g_512x64
        `FJ_TILE_1P(RM_IHPSG13_1P_512x64_c2_bm_bist)
      end else if (WIDTH == 8) begin : g_1024x8
        `FJ_TILE_1P(RM_IHPSG13_1P_1024x8_c2_bm_bist)
      end else if (WIDTH == 16) begin : g_1024x16
        `FJ_TILE_1P(RM_IHPSG13_1P_1024x16_c2_bm_bist)
      end else if (WIDTH == 32) begin : g_1024x32
        `FJ_TILE_1P(RM_IHPSG13_1P_1024x32_c2_bm_bist)
      end else begin : g_1024x64
        `FJ_TILE_1P(RM_IHPSG13_1P_1024x64_c2_bm_bist)
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  // Scrub reads overwrite the tile output, so the user word is held in its
  // own register from the cycle after a user read. The scrub word is used
  // only in the cycle after its read and needs no hold.
  logic              user_read_r;
  logic [WORD_W-1:0] tile_word;
  logic [WORD_W-1:0] user_hold_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) user_read_r <= 1'b0;
    else user_read_r <= i_user_read;
  end

  always_ff @(posedge i_clk) begin
    if (read && !i_write_en) bank_sel_r <= bank_sel;
  end

  assign tile_word = WORD_W'(bank_dout[bank_sel_r]);

  always_ff @(posedge i_clk) begin
    if (user_read_r) user_hold_r <= tile_word;
  end

  assign o_user_word  = user_read_r ? tile_word : user_hold_r;
  assign o_scrub_word = tile_word;

endmodule

`undef FJ_TILE_1P
