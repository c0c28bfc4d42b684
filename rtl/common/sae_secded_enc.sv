// Hsiao (72,64) encoder
module sae_secded_enc (
    input  sae_pkg::dataword_t data,
    output sae_pkg::codeword_t code
);

  import sae_secded_pkg::HSIAO_ROWS;

  logic [7:0] check;

  always_comb begin
    for (int r = 0; r < 8; r++) begin
      check[r] = ^(data & HSIAO_ROWS[r]);
    end
  end

  assign code = {check, data};

endmodule
