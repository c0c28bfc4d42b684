// Open cycles of one clock gate in the window
module sae_activity_gate (
    input logic clk,
    input logic en
);

  // The gate passes an edge exactly when en is high at a rising edge of its
  // own input clock, so this also counts the edges below a gated parent.
  longint open;

  always @(posedge clk) begin
    if (sae_activity_pkg::window && en) open++;
  end

  final begin
    $display("activity: gate %m %0d", open);
  end

endmodule
