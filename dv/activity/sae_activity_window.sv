// Window of the power scenario, taken from the testbench's vectors_window
module sae_activity_window (
    input logic clk,
    input bit   vectors_window
);

  longint cycles;
  int     windows;
  string  toggles;

  initial begin
    if (!$value$plusargs("activity_toggles=%s", toggles)) toggles = "";
  end

  // The testbench changes vectors_window between rising edges, so we clear the
  // toggle counts at its rise and write them at its fall, and every flop update
  // of the window's cycles falls between the two.
  always @(vectors_window) begin
    sae_activity_pkg::window = vectors_window;
    if (vectors_window) begin
      windows++;
      $c("Verilated::threadContextp()->coveragep()->zero();");
    end else if (windows > 0 && toggles != "") begin
      // Without this the file merges the instances of a module, as the generated main only sets
      // it before its own write at the end
      $c("Verilated::threadContextp()->coveragep()->forcePerInstance(true);");
      $c("Verilated::threadContextp()->coveragep()->write(", toggles, ");");
    end
  end

  always @(posedge clk) begin
    if (sae_activity_pkg::window) cycles++;
  end

  final begin
    $display("activity: window %0d %0d", windows, cycles);
  end

endmodule
