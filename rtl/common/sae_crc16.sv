// CRC-16 (0x1021) over one to WORDS words per cycle, word 0 first
module sae_crc16 #(
    parameter int unsigned WORDS = 4
) (
    input  logic [               15:0]       crc_in,
    input  logic [          WORDS-1:0][15:0] data,
    input  logic [$clog2(WORDS+1)-1:0]       count,
    output logic [               15:0]       crc_out
);

  always_comb begin
    crc_out = crc_in;
    for (int w = 0; w < WORDS; w++) begin
      if (w < int'(count)) crc_out = sae_pkg::crc16_word(crc_out, data[w]);
    end
  end

endmodule
