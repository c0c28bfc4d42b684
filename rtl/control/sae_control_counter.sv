// Saturating 32-bit event counter, triplicated, cleared by a register write
module sae_control_counter #(
    parameter int unsigned STEP_W = 1
) (
    input  logic                           clk,
    input  logic [                    2:0] rst_tmr_n,
    input  logic                           clear,
    input  logic [             STEP_W-1:0] step,
    output logic [sae_pkg::CSR_DATA_W-1:0] value,
    output logic                           upset
);

  localparam int unsigned COUNT_W = sae_pkg::CSR_DATA_W;

  typedef logic [COUNT_W-1:0] count_t;

  logic   [COUNT_W:0] sum;
  logic               saturated;
  count_t             count_next;
  logic               load;

  assign saturated = &value;
  assign sum       = {1'b0, value} + (COUNT_W + 1)'(step);

  always_comb begin
    count_next = sum[COUNT_W] ? '1 : sum[COUNT_W-1:0];
    if (clear) count_next = '0;
  end

  // Load only on a change to keep a quiet counter unclocked
  assign load = clear || (step != '0 && !saturated);

  sae_tmr_reg #(
      .T    (count_t),
      .RESET('0)
  ) u_count (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (load),
      .d        (count_next),
      .q        (value),
      .upset    (upset)
  );

`ifndef SYNTHESIS
  a_clear :
  assert property (@(posedge clk) disable iff (rst_tmr_n != 3'b111) clear |=> value == '0);
  a_monotonic :
  assert property (@(posedge clk) disable iff (rst_tmr_n != 3'b111)
    !clear && !upset |=> value >= $past(
      value
  ));
`endif

endmodule
