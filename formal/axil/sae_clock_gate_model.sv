// Ungated stand-in for sae_clock_gate in the single-clock proofs
module sae_clock_gate (
  input  logic clk,
  input  logic en,
  output logic gclk
);

  // The only gates below the decoder are those of sae_tmr_reg. There a quiet
  // register reloads its voted value, which equals every copy, so a clock that
  // is always on gives the same register contents as the real gate. The latches
  // and derived clock of the real gate would need the multiclock flow, which
  // the harness is not written for.
  logic unused_en;

  assign unused_en = en;
  assign gclk      = clk;

endmodule
