// Hsiao (72,64) decoder. A single flip in data or check bits is corrected.
// Any other nonzero syndrome is reported as uncorrectable and the data pass
// through unchanged.
module sae_secded_dec (
    input  sae_pkg::codeword_t code,
    output sae_pkg::dataword_t data,
    output sae_pkg::codeword_t corrected,
    output logic               err_single,
    output logic               err_double
);

  import sae_secded_pkg::HSIAO_ROWS;
  import sae_secded_pkg::HSIAO_COLUMNS;

  logic [ 7:0] syndrome;
  logic [63:0] data_flip;
  logic [ 7:0] check_flip;

  always_comb begin
    for (int r = 0; r < 8; r++) begin
      syndrome[r] = (^(code[63:0] & HSIAO_ROWS[r])) ^ code[64+r];
    end

    for (int d = 0; d < 64; d++) begin
      data_flip[d] = (syndrome == HSIAO_COLUMNS[d]);
    end

    for (int c = 0; c < 8; c++) begin
      check_flip[c] = (syndrome == 8'(1 << c));
    end
  end

  assign err_single = |{data_flip, check_flip};
  assign err_double = (syndrome != 8'h00) && !err_single;
  assign corrected  = code ^ {check_flip, data_flip};
  assign data       = corrected[63:0];

endmodule
