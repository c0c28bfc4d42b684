// Triplicated register with majority voter and refresh. The copies are loaded
// only on a write or when they disagree, so a quiet register draws no clock.
// Each copy has its own reset so that one upset reset synchronizer cannot
// clear all three.
module sae_tmr_reg #(
  parameter type T     = logic,
  parameter T    RESET = T'(0)
) (
  input  logic       clk,
  input  logic [2:0] rst_tmr_n,
  input  logic       we,
  input  T           d,
  output T           q,
  output logic       upset
);

  (* keep *) T copy0;
  (* keep *) T copy1;
  (* keep *) T copy2;

  T     voted;
  logic mismatch;
  T     next;

  assign voted    = T'((copy0 & copy1) | (copy0 & copy2) | (copy1 & copy2));
  assign mismatch = (copy0 != copy1) || (copy0 != copy2);
  assign next     = we ? d : voted;

  always_ff @(posedge clk or negedge rst_tmr_n[0]) begin
    if (!rst_tmr_n[0]) copy0 <= RESET;
    else if (we || mismatch) copy0 <= next;
  end

  always_ff @(posedge clk or negedge rst_tmr_n[1]) begin
    if (!rst_tmr_n[1]) copy1 <= RESET;
    else if (we || mismatch) copy1 <= next;
  end

  always_ff @(posedge clk or negedge rst_tmr_n[2]) begin
    if (!rst_tmr_n[2]) copy2 <= RESET;
    else if (we || mismatch) copy2 <= next;
  end

  assign q     = voted;
  assign upset = mismatch;

`ifndef SYNTHESIS
  // Copies agree again one cycle after a mismatch
  property p_refresh;
    @(posedge clk) disable iff (rst_tmr_n != 3'b111) mismatch && !we |=> copy0 == copy1 && copy1 == copy2;
  endproperty
  a_refresh: assert property (p_refresh);
`endif

endmodule
