// Clock gate of a unit, or of a group inside it that holds triplicated
// registers. It opens on the group's own activity, on a copy mismatch of any
// triplicated register below it and while reset is asserted.
// After a mismatch it stays open for one more cycle, so the refresh is always
// followed by an edge at which the copies are seen to agree.
module sae_unit_gate (
    input  logic clk,
    input  logic rst_n,
    input  logic active,
    input  logic upset,
    output logic en,
    output logic gclk
);

  logic upset_q;

  // Hazard: the refresh and write checks of sae_tmr_reg sample on the gated
  // clock. Without the extra cycle their next sample could fall on an edge
  // opened much later by another mismatch.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) upset_q <= 1'b0;
    else upset_q <= upset;
  end

  // Open in reset, so that a write check started just before a reset is
  // judged at an edge inside the reset, where it is disabled.
  assign en = active || upset || upset_q || !rst_n;

  sae_clock_gate u_gate (
      .clk (clk),
      .en  (en),
      .gclk(gclk)
  );

endmodule
