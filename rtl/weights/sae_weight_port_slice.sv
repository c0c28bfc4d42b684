// One slice of the array port: the read word of the tagged bank, its
// decoder, the data register to the array and the write-back codeword
module sae_weight_port_slice
  import sae_pkg::*;
  import sae_weight_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Read word of both banks and the tags of its read
    input codeword_t [BANKS-1:0] code,
    input logic                  bank,
    input logic                  read,
    input logic                  used,
    input logic                  repeat_read,

    // Decoded word of the read of the previous cycle
    output dataword_t data,
    output logic      err_single,
    output logic      err_double,
    output logic      load,

    output dataword_t data_q,
    output codeword_t code_q
);

  codeword_t corrected;

  sae_secded_dec u_dec (
      .code      (code[bank]),
      .data      (data),
      .corrected (corrected),
      .err_single(err_single),
      .err_double(err_double)
  );

  // Data to the array, clocked only when the operand asked for the slice.
  // Forced refresh and capture reads leave this register alone, so that the
  // multipliers behind a zero operand do not toggle.
  sae_gated_reg #(
      .T(dataword_t)
  ) u_data (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (used),
      .d    (data),
      .q    (data_q)
  );

  // Write-back codeword, clocked only for a new single error
  assign load = read && err_single && !repeat_read;

  sae_gated_reg #(
      .T(codeword_t)
  ) u_code (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (load),
      .d    (corrected),
      .q    (code_q)
  );

endmodule
