// Correction and detection counters of both banks, saturating, cleared by a write
module sae_weight_counters
  import sae_pkg::*;
  import sae_weight_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic [      2:0]              rst_tmr_n,
    input  logic [BANKS-1:0][  INC_W-1:0] array_corr,
    input  logic [BANKS-1:0][  INC_W-1:0] array_ded,
    input  logic [BANKS-1:0]              maint_corr,
    input  logic [BANKS-1:0]              maint_ded,
    input  logic [BANKS-1:0]              clear_corr,
    input  logic [BANKS-1:0]              clear_ded,
    output logic [BANKS-1:0][COUNT_W-1:0] corr,
    output logic [BANKS-1:0][COUNT_W-1:0] ded,
    output logic                          upset
);

  typedef logic [COUNT_W-1:0] count_t;

  logic [2*BANKS-1:0] count_upset;
  logic [2*BANKS-1:0] count_we;

  function automatic count_t saturating_add(count_t count, logic [INC_W-1:0] inc, logic extra);
    logic [COUNT_W:0] sum;
    sum = {1'b0, count} + (COUNT_W + 1)'(inc) + (COUNT_W + 1)'(extra);
    return sum[COUNT_W] ? '1 : sum[COUNT_W-1:0];
  endfunction

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    count_t corr_next;
    count_t ded_next;

    // A clear wins over the count of the same cycle
    assign corr_next = clear_corr[b] ? '0 : saturating_add(corr[b], array_corr[b], maint_corr[b]);
    assign ded_next = clear_ded[b] ? '0 : saturating_add(ded[b], array_ded[b], maint_ded[b]);

    assign count_we[2*b] = clear_corr[b] || array_corr[b] != '0 || maint_corr[b];
    assign count_we[2*b+1] = clear_ded[b] || array_ded[b] != '0 || maint_ded[b];

    sae_tmr_reg #(
        .T    (count_t),
        .RESET(count_t'(0))
    ) u_corr (
        .clk      (clk),
        .rst_tmr_n(rst_tmr_n),
        .we       (count_we[2*b]),
        .d        (corr_next),
        .q        (corr[b]),
        .upset    (count_upset[2*b])
    );

    sae_tmr_reg #(
        .T    (count_t),
        .RESET(count_t'(0))
    ) u_ded (
        .clk      (clk),
        .rst_tmr_n(rst_tmr_n),
        .we       (count_we[2*b+1]),
        .d        (ded_next),
        .q        (ded[b]),
        .upset    (count_upset[2*b+1])
    );
  end

  assign upset = |count_upset;

`ifndef SYNTHESIS
  a_corr_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n) !clear_corr[0] |=> corr[0] >= $past(
      corr[0]
  ));
`endif

endmodule
