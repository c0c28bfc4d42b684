// Scrub pacing of the weight store. A timer on the free clock raises the due
// flag once per scrub interval, and the flag holds until the scrubber's grant.
module sae_weight_scrub_pacing
  import sae_weight_pkg::*;
(
    input  logic               clk,
    input  logic [        2:0] rst_tmr_n,
    input  logic [SCRUB_W-1:0] scrub_interval,
    input  logic               scrub_grant,
    output logic               scrub_due,
    output logic               upset
);

  // The low timer bits and the due flag change in almost every cycle. The high
  // bits change once in 16 cycles at most, so they sit behind a gate of their own.
  localparam int unsigned TIMER_LOW_W = 4;

  typedef logic [SCRUB_W-TIMER_LOW_W-1:0] timer_high_t;

  typedef struct packed {
    logic [TIMER_LOW_W-1:0] timer_low;
    logic                   due;
  } pacing_t;

  pacing_t                   pacing;
  pacing_t                   pacing_next;
  timer_high_t               timer_high;
  logic        [SCRUB_W-1:0] timer;
  logic        [SCRUB_W-1:0] timer_next;
  logic        [SCRUB_W-1:0] scrub_period;
  logic                      scrub_expire;
  logic        [        1:0] pacing_upsets;

  assign timer                 = {timer_high, pacing.timer_low};
  assign scrub_period          = (scrub_interval == '0) ? SCRUB_W'(1) : scrub_interval;
  assign scrub_expire          = timer + 1'b1 >= scrub_period;
  assign timer_next            = scrub_expire ? '0 : timer + 1'b1;

  assign pacing_next.timer_low = timer_next[TIMER_LOW_W-1:0];
  assign pacing_next.due       = scrub_expire || (pacing.due && !scrub_grant);
  assign scrub_due             = pacing.due;

  // Free clock, so scrubs fall due in bypass
  sae_tmr_reg #(
      .T    (pacing_t),
      .RESET(pacing_t'(0)),
      .GATED(1'b0)
  ) u_pacing (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (1'b1),
      .d        (pacing_next),
      .q        (pacing),
      .upset    (pacing_upsets[0])
  );

  sae_tmr_reg #(
      .T    (timer_high_t),
      .RESET(timer_high_t'(0))
  ) u_pacing_high (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (timer_next[SCRUB_W-1:TIMER_LOW_W] != timer_high),
      .d        (timer_next[SCRUB_W-1:TIMER_LOW_W]),
      .q        (timer_high),
      .upset    (pacing_upsets[1])
  );

  assign upset = |pacing_upsets;

endmodule
