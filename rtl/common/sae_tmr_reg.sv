// Triplicated register with majority voter and refresh. The copies load only
// on a write or when they disagree, and a register of three bits or more sits
// behind its own clock gate, so a quiet register draws no clock. Each copy has
// its own reset so that one upset reset synchronizer cannot clear all three.
module sae_tmr_reg #(
    parameter type T     = logic,
    parameter T    RESET = T'(0),
    parameter bit  GATED = 1'b1
) (
    input  logic       clk,
    input  logic [2:0] rst_tmr_n,
    input  logic       we,
    input  T           d,
    output T           q,
    output logic       upset
);

  // The gate's three latches see every clock edge, so registers of one or two
  // bits (six flops or fewer) keep the load-enable mux instead. A register
  // written in every cycle passes GATED = 0, because its gate could never shut
  // and synthesis would drop the latches of its constant enable.
  localparam int unsigned GATE_MIN_BITS = 3;

  (* keep *)T     copy0;
  (* keep *)T     copy1;
  (* keep *)T     copy2;

  T     voted;
  logic mismatch;
  logic load;
  T     next;

  assign voted    = T'((copy0 & copy1) | (copy0 & copy2) | (copy1 & copy2));
  assign mismatch = (copy0 != copy1) || (copy0 != copy2);
  assign load     = we || mismatch;
  assign next     = we ? d : voted;

  if (GATED && $bits(T) >= GATE_MIN_BITS) begin : g_gated
    logic copies_clk;

    // Copy clock
    sae_clock_gate u_gate_copies (
        .clk (clk),
        .en  (load),
        .gclk(copies_clk)
    );

    always_ff @(posedge copies_clk or negedge rst_tmr_n[0]) begin
      if (!rst_tmr_n[0]) copy0 <= RESET;
      else copy0 <= next;
    end

    always_ff @(posedge copies_clk or negedge rst_tmr_n[1]) begin
      if (!rst_tmr_n[1]) copy1 <= RESET;
      else copy1 <= next;
    end

    always_ff @(posedge copies_clk or negedge rst_tmr_n[2]) begin
      if (!rst_tmr_n[2]) copy2 <= RESET;
      else copy2 <= next;
    end
  end else begin : g_enabled
    always_ff @(posedge clk or negedge rst_tmr_n[0]) begin
      if (!rst_tmr_n[0]) copy0 <= RESET;
      else if (load) copy0 <= next;
    end

    always_ff @(posedge clk or negedge rst_tmr_n[1]) begin
      if (!rst_tmr_n[1]) copy1 <= RESET;
      else if (load) copy1 <= next;
    end

    always_ff @(posedge clk or negedge rst_tmr_n[2]) begin
      if (!rst_tmr_n[2]) copy2 <= RESET;
      else if (load) copy2 <= next;
    end
  end

  assign q     = voted;
  assign upset = mismatch;

`ifndef SYNTHESIS
  // Copies agree again one cycle after a mismatch
  property p_refresh;
    @(posedge clk) disable iff (rst_tmr_n != 3'b111) mismatch && !we |=> copy0 == copy1 && copy1 == copy2;
  endproperty
  a_refresh :
  assert property (p_refresh);

  // A write lands, so the gate opened for it
  a_write :
  assert property (@(posedge clk) disable iff (rst_tmr_n != 3'b111) we |=> q == $past(d));
`endif

endmodule
