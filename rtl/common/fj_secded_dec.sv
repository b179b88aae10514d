// =============================================================================
// fj_secded_dec.sv : extended Hamming SECDED decoder
// =============================================================================

module fj_secded_dec #(
    parameter  int unsigned DATA_W = 64,
    localparam int unsigned ECC_W  = fj_cpr_pkg::ecc_bits(DATA_W)
) (
    input  logic [DATA_W-1:0] i_data,
    input  logic [ ECC_W-1:0] i_ecc,
    output logic [DATA_W-1:0] o_data,
    output logic              o_syndrome_nz,
    output logic              o_single,
    output logic              o_double
);

  localparam int unsigned HAM_W = ECC_W - 1;
  localparam int unsigned CODE_W = DATA_W + HAM_W;

  // Codeword position of each data bit, as in the encoder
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

  logic [ECC_W-1:0] ecc_local;
  logic [HAM_W-1:0] syndrome;
  logic             parity_error;
  logic             in_range;

  fj_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .i_data(i_data),
      .o_ecc (ecc_local)
  );

  assign syndrome      = ecc_local[HAM_W-1:0] ^ i_ecc[HAM_W-1:0];
  assign parity_error  = ecc_local[HAM_W] ^ i_ecc[HAM_W] ^ (^syndrome);
  assign in_range      = ({{(32 - HAM_W) {1'b0}}, syndrome} <= 32'(CODE_W));

  // Classify
  // An odd error count whose syndrome points past the codeword is at least
  // three bits wrong, so it is reported as uncorrectable.
  assign o_syndrome_nz = parity_error || (syndrome != '0);
  assign o_single      = parity_error && in_range;
  assign o_double      = o_syndrome_nz && !o_single;

  // Correct
  always_comb begin
    o_data = i_data;
    for (int unsigned i = 0; i < DATA_W; i++) begin
      if (o_single && syndrome == DATA_POS[i*HAM_W+:HAM_W]) o_data[i] = ~i_data[i];
    end
  end

endmodule
