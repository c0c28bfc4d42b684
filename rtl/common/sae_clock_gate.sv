// Latch-based clock gate. The enable is held in three latches and voted ahead
// of the AND, so one upset latch can neither open nor close the gate.
module sae_clock_gate (
    input  logic clk,
    input  logic en,
    output logic gclk
);

  (* keep *)logic en_latch0;
  (* keep *)logic en_latch1;
  (* keep *)logic en_latch2;
  logic en_voted;

  always_latch begin
    if (!clk) en_latch0 = en;
  end

  always_latch begin
    if (!clk) en_latch1 = en;
  end

  always_latch begin
    if (!clk) en_latch2 = en;
  end

  assign en_voted = (en_latch0 & en_latch1) | (en_latch0 & en_latch2) | (en_latch1 & en_latch2);
  assign gclk     = clk & en_voted;

endmodule
