// Operand flag register, clocked only in cycles where a flag changes
module sae_encoder_flags #(
    parameter type T = logic
) (
    input  logic clk,
    input  logic rst_n,
    input  logic clk_en,
    input  T     d,
    output T     q
);

  logic flags_en;
  logic flags_clk;

  assign flags_en = clk_en && (d != q);

  sae_clock_gate u_gate (
      .clk (clk),
      .en  (flags_en),
      .gclk(flags_clk)
  );

  always_ff @(posedge flags_clk or negedge rst_n) begin
    if (!rst_n) q <= T'(0);
    else if (clk_en) q <= d;
  end

`ifndef SYNTHESIS
  a_flags_held :
  assert property (@(posedge clk) disable iff (!rst_n) !flags_en |=> $stable(q));
`endif

endmodule
