// Register behind its own clock gate, loaded on the cycles that en is high
module sae_gated_reg #(
    parameter type T         = logic,
    parameter bit  HAS_RESET = 1'b1,
    parameter T    RESET     = T'(0)
) (
    input  logic clk,
    input  logic rst_n,
    input  logic en,
    input  T     d,
    output T     q
);

  logic gated_clk;

  sae_clock_gate u_gate (
      .clk (clk),
      .en  (en),
      .gclk(gated_clk)
  );

  if (HAS_RESET) begin : g_reset
    always_ff @(posedge gated_clk or negedge rst_n) begin
      if (!rst_n) q <= RESET;
      else if (en) q <= d;
    end
  end else begin : g_no_reset
    always_ff @(posedge gated_clk) begin
      if (en) q <= d;
    end
  end

`ifndef SYNTHESIS
  // Held while the gate is shut
  a_held :
  assert property (@(posedge clk) disable iff (!rst_n) !en |=> $stable(q));
`endif

endmodule
