// =============================================================================
// fj_secded_enc.sv : extended Hamming SECDED encoder
// =============================================================================

module fj_secded_enc #(
    parameter  int unsigned DATA_W = 64,
    localparam int unsigned ECC_W  = fj_cpr_pkg::ecc_bits(DATA_W)
) (
    input  logic [DATA_W-1:0] i_data,
    output logic [ ECC_W-1:0] o_ecc
);

  localparam int unsigned HAM_W = ECC_W - 1;

  // Data bit i sits at the i-th codeword position that is not a power of
  // two, and check bit j covers every position with bit j set.
  function automatic logic [HAM_W*DATA_W-1:0] check_masks();
    logic [HAM_W*DATA_W-1:0] masks;
    int unsigned pos;
    masks = '0;
    pos   = 3;
    for (int unsigned i = 0; i < DATA_W; i++) begin
      if ((pos & (pos - 1)) == 0) pos++;
      for (int unsigned j = 0; j < HAM_W; j++) masks[j*DATA_W+i] = ((pos >> j) & 1) != 0;
      pos++;
    end
    return masks;
  endfunction

  localparam logic [HAM_W*DATA_W-1:0] CHECK_MASK = check_masks();

  logic [HAM_W-1:0] check;

  always_comb begin
    for (int unsigned j = 0; j < HAM_W; j++) check[j] = ^(i_data & CHECK_MASK[j*DATA_W+:DATA_W]);
  end

  // Overall parity over data and check bits
  assign o_ecc = {(^i_data) ^ (^check), check};

endmodule
