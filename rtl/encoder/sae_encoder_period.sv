// Period counter and the crossings of this period and the one before. This
// stays on the free clock because act beats arrive in every mode, and the
// crossings must have shifted out by the time the encoder clock comes back.
// The sequencer gets the cycle of the next cycle, which the next act beat
// decides, the crossing whose layer two is due in it and the crossing of the
// current period for the layer-one bias reads.
module sae_encoder_period
  import sae_pkg::*;
  import sae_encoder_pkg::*;
#(
    parameter sae_cfg_t CFG = SAE_CFG_DEFAULT
) (
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] rst_tmr_n,

    input sae_act_beat_t act_beat,
    input sae_act_beat_t act_next,

    output logic         [CYCLE_W-1:0] cycle_next,
    output sae_pending_t               xing_now,
    output sae_pending_t               xing_next,
    output logic                       upset
);

  localparam int unsigned N_BEATS = n_in_lanes(CFG);

  // Period counter
  logic               period_start;
  logic               next_start;
  logic [CYCLE_W-1:0] cycle_now;
  logic [CYCLE_W-1:0] cycle_q;
  logic [CYCLE_W-1:0] cycle_d;
  logic               cycle_upset;

  assign period_start = act_beat.valid && act_beat.first;
  assign cycle_now    = period_start ? '0 : cycle_q;
  assign cycle_d      = (cycle_now == CYCLE_IDLE) ? CYCLE_IDLE : cycle_now + 1'b1;
  assign next_start   = act_next.valid && act_next.first;
  assign cycle_next   = next_start ? '0 : cycle_d;

  sae_tmr_reg #(
      .T    (logic [CYCLE_W-1:0]),
      .RESET(CYCLE_IDLE)
  ) u_cycle (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (cycle_d != cycle_q),
      .d        (cycle_d),
      .q        (cycle_q),
      .upset    (cycle_upset)
  );

  // Crossings of this period and the one before
  // The empty beat starts a period too, so the crossing before it still gets
  // its layer two, and the full period after it finds nothing pending.
  sae_pending_t xing_now_d;
  sae_pending_t xing_prev_q;
  logic [1:0] pending_upset;

  assign xing_now_d = '{valid: act_beat.encode, seq: act_beat.seq};

  sae_tmr_reg #(
      .T(sae_pending_t)
  ) u_xing_now (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (period_start),
      .d        (xing_now_d),
      .q        (xing_now),
      .upset    (pending_upset[0])
  );

  sae_tmr_reg #(
      .T(sae_pending_t)
  ) u_xing_prev (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (period_start),
      .d        (xing_now),
      .q        (xing_prev_q),
      .upset    (pending_upset[1])
  );

  // Cycles 8 and 9 never fall on a period start
  assign xing_next = xing_prev_q;

  assign upset = cycle_upset || |pending_upset;

  logic unused_act;

  assign unused_act = ^act_beat.act ^ ^act_next.act ^ act_next.encode ^ ^act_next.index ^
                      ^act_next.seq;

`ifndef SYNTHESIS
  // Act beats come on consecutive cycles from the first one
  a_beat_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    act_beat.valid && !act_beat.first |-> act_beat.index == 3'(cycle_q));

  a_beat_index :
  assert property (@(posedge clk) disable iff (!rst_n)
    act_beat.valid |-> int'(act_beat.index) < N_BEATS);

  a_next_start :
  assert property (@(posedge clk) disable iff (!rst_n) next_start |=> period_start);

  // A new period never cuts short the layer-two cycles of the one before
  a_layer_two_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    period_start && xing_prev_q.valid |-> cycle_q > CYCLE_W'(L2_FIRST_WORD + 1));
`endif

endmodule
