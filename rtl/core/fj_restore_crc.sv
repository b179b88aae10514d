// =============================================================================
// fj_restore_crc.sv : CRC-32C step over one beat
// =============================================================================

// The package masks are taken with constant selects here, because Icarus
// rebuilds the whole 4 Kbit mask constant on every call of crc32c_beat.
module fj_restore_crc
  import fj_cpr_pkg::*;
(
    input  crc_t  i_crc,
    input  beat_t i_data,
    output crc_t  o_crc
);

  for (genvar j = 0; j < 32; j++) begin : g_bit
    assign o_crc[j] = ^(i_crc & CRC_MASK_CRC[j*32+:32]) ^
        ^(i_data & CRC_MASK_DATA[j*DATA_W+:DATA_W]);
  end

endmodule
