// Final accumulators and the acc beats. Layer one leaves as two beats of
// sixteen outputs right after its final sums, and layer two as one beat of the
// latent sums. With layer two one period behind layer one the two never want
// the same cycle, so nothing waits. Each beat is built a cycle early and leaves
// from its own register.
module sae_encoder_out
  import sae_pkg::*;
  import sae_encoder_pkg::*;
#(
    parameter sae_cfg_t CFG = SAE_CFG_DEFAULT
) (
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] rst_tmr_n,
    input logic       clk_en,

    input logic                               final_valid,
    input logic                               final_layer2,
    input seq_t                               final_seq,
    input logic [COLS-1:0][CFG.acc_width-1:0] total,
    input logic                               total_ded,

    output sae_acc_beat_t acc_beat,
    output logic          busy,
    output logic          upset
);

  localparam int unsigned ACC_W = CFG.acc_width;

  typedef struct packed {
    logic valid;
    seq_t seq;
  } second_t;

  typedef struct packed {
    logic valid;
    logic first;
    logic layer2;
    logic index;
    seq_t seq;
    logic ded;
  } beat_t;

  logic l1_final;
  logic l2_final;

  assign l1_final = final_valid && !final_layer2;
  assign l2_final = final_valid && final_layer2;

  // Held layer-one sums
  // Outputs 0 to 15 leave straight from the accumulators, so only the second
  // beat's columns are held.
  logic                             l1_load;
  logic                             l1_clk;
  logic [BEAT_LANES-1:0][ACC_W-1:0] l1_high_q;
  logic                             l1_ded_q;

  assign l1_load = clk_en && l1_final;

  sae_clock_gate u_l1_gate (
      .clk (clk),
      .en  (l1_load),
      .gclk(l1_clk)
  );

  for (genvar k = 0; k < BEAT_LANES; k++) begin : g_held
    always_ff @(posedge l1_clk) begin
      if (l1_load) l1_high_q[k] <= total[BEAT_LANES+k];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) l1_ded_q <= 1'b0;
    else if (l1_load) l1_ded_q <= total_ded;
  end

  // Latent sums of the column pairs, zero past the latent count
  logic [HALF_COLS-1:0][ACC_W-1:0] l2_sum;

  for (genvar k = 0; k < HALF_COLS; k++) begin : g_pair
    if (latent_used(k, CFG.n_latent)) begin : g_used
      assign l2_sum[k] = total[k] + total[HALF_COLS+k];
    end else begin : g_unused
      assign l2_sum[k] = '0;
    end
  end

  // Second layer-one beat
  second_t second_q;
  second_t second_d;
  logic    second_upset;

  assign second_d = '{valid: l1_final, seq: final_seq};

  sae_tmr_reg #(
      .T(second_t)
  ) u_second (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (l1_final || second_q.valid),
      .d        (second_d),
      .q        (second_q),
      .upset    (second_upset)
  );

  // Beat of the next cycle
  // The beat is built from the final sums of this cycle and the held second
  // half, so it leaves from a register in the same cycle as an unregistered
  // beat would.
  beat_t                             beat_d;
  beat_t                             beat_q;
  logic                              beat_upset;
  logic  [BEAT_LANES-1:0][ACC_W-1:0] acc_d;
  logic  [BEAT_LANES-1:0][ACC_W-1:0] acc_q;

  always_comb begin
    beat_d = '0;
    acc_d  = '0;
    if (l2_final) begin
      beat_d = '{
          valid: 1'b1,
          first: 1'b1,
          layer2: 1'b1,
          index: 1'b0,
          seq: final_seq,
          ded: total_ded
      };
      acc_d = l2_sum;
    end else if (l1_final) begin
      beat_d = '{
          valid: 1'b1,
          first: 1'b1,
          layer2: 1'b0,
          index: 1'b0,
          seq: final_seq,
          ded: total_ded
      };
      acc_d = total[BEAT_LANES-1:0];
    end else if (second_q.valid) begin
      beat_d = '{
          valid: 1'b1,
          first: 1'b0,
          layer2: 1'b0,
          index: 1'b1,
          seq: second_q.seq,
          ded: l1_ded_q
      };
      acc_d = l1_high_q;
    end
  end

  // The beat register clears in the cycle after a beat and stays clear while
  // idle
  sae_tmr_reg #(
      .T(beat_t)
  ) u_beat (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (beat_d.valid || beat_q.valid),
      .d        (beat_d),
      .q        (beat_q),
      .upset    (beat_upset)
  );

  sae_gated_reg #(
      .T        (logic [BEAT_LANES-1:0][ACC_W-1:0]),
      .HAS_RESET(1'b0)
  ) u_acc (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (beat_d.valid),
      .d    (acc_d),
      .q    (acc_q)
  );

  // Acc beat
  // The sums are held between beats and are only meaningful with valid
  always_comb begin
    acc_beat        = '0;
    acc_beat.valid  = beat_q.valid;
    acc_beat.encode = 1'b1;
    acc_beat.first  = beat_q.first;
    acc_beat.layer2 = beat_q.layer2;
    acc_beat.index  = beat_q.index;
    acc_beat.seq    = beat_q.seq;
    acc_beat.ded    = beat_q.ded;
    acc_beat.acc    = acc_q;
  end

  assign busy  = second_q.valid || beat_q.valid;
  assign upset = second_upset || beat_upset;

`ifndef SYNTHESIS
  // Layer two never needs the cycle of a layer-one beat
  a_one_beat :
  assert property (@(posedge clk) disable iff (!rst_n) !(l2_final && (l1_final || second_q.valid)));

  a_second_free :
  assert property (@(posedge clk) disable iff (!rst_n) !(l1_final && second_q.valid));

  // Control fields are clear between beats, as requantization expects
  a_idle_clear :
  assert property (@(posedge clk) disable iff (!rst_n) !beat_q.valid |-> beat_q == '0);
`endif

endmodule
