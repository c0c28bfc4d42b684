// Final accumulators and the acc beat serializer. Layer two goes out as soon
// as it is final because it sets the trigger latency. In the 64-channel build
// layer one is final two cycles earlier, so its beats wait until layer two has
// gone. Each beat is built a cycle early and leaves from its own register.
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
  localparam int unsigned N_BEATS = n_in_lanes(CFG);

  // Cycles from a period's first act beat to its final accumulators
  localparam int unsigned L1_READY = N_BEATS - 1 + MAC_DEPTH;
  localparam int unsigned L2_READY = L2_FIRST_WORD + 1 + MAC_DEPTH;
  localparam int unsigned L1_WAIT  = (L1_READY + L1_BEATS <= L2_READY) ? 0
                                   : L2_READY + L2_BEATS - L1_READY;

  localparam int unsigned COUNT_W = 4;

  typedef struct packed {
    logic [COUNT_W-1:0] count;  // beats to send, plus cycles to wait first
    seq_t               seq;
  } serial_t;

  localparam int unsigned BEAT_LANES = 8;

  typedef struct packed {
    logic       valid;
    logic       first;
    logic       layer2;
    logic [1:0] index;
    seq_t       seq;
    logic       ded;
  } beat_t;

  logic l1_final;
  logic l2_final;

  assign l1_final = final_valid && !final_layer2;
  assign l2_final = final_valid && final_layer2;

  // Final values
  // Layer two keeps only the sums of its column pairs, which are all the beats
  // need.
  logic                            l1_load;
  logic                            l2_load;
  logic [     COLS-1:0][ACC_W-1:0] l1_value_d;
  logic [HALF_COLS-1:0][ACC_W-1:0] l2_sum_d;  // zero past the latent count
  logic                            l1_ded_q;
  logic                            l2_ded_q;
  logic                            l1_ded_d;
  logic                            l2_ded_d;

  logic                            l1_clk;
  logic                            l2_clk;

  assign l1_load = clk_en && l1_final;
  assign l2_load = clk_en && l2_final;

  sae_clock_gate u_l1_gate (
      .clk (clk),
      .en  (l1_load),
      .gclk(l1_clk)
  );

  sae_clock_gate u_l2_gate (
      .clk (clk),
      .en  (l2_load),
      .gclk(l2_clk)
  );

  for (genvar j = 0; j < COLS; j++) begin : g_col
    logic [ACC_W-1:0] l1_keep_q;

    always_ff @(posedge l1_clk) begin
      if (l1_load) l1_keep_q <= total[j];
    end

    assign l1_value_d[j] = l1_load ? total[j] : l1_keep_q;
  end

  for (genvar k = 0; k < HALF_COLS; k++) begin : g_pair
    if (latent_used(k, CFG.n_latent)) begin : g_used
      logic [ACC_W-1:0] sum;
      logic [ACC_W-1:0] l2_keep_q;

      assign sum = total[k] + total[HALF_COLS+k];

      always_ff @(posedge l2_clk) begin
        if (l2_load) l2_keep_q <= sum;
      end

      assign l2_sum_d[k] = l2_load ? sum : l2_keep_q;
    end else begin : g_unused
      assign l2_sum_d[k] = '0;
    end
  end

  assign l1_ded_d = l1_load ? total_ded : l1_ded_q;
  assign l2_ded_d = l2_load ? total_ded : l2_ded_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l1_ded_q <= 1'b0;
      l2_ded_q <= 1'b0;
    end else begin
      l1_ded_q <= l1_ded_d;
      l2_ded_q <= l2_ded_d;
    end
  end

  // Serializers
  serial_t    l1_q;
  serial_t    l2_q;
  serial_t    l1_d;
  serial_t    l2_d;
  logic [1:0] serial_upset;

  always_comb begin
    l1_d = l1_q;
    l2_d = l2_q;
    if (l1_final) begin
      l1_d = '{count: COUNT_W'(L1_WAIT + L1_BEATS), seq: final_seq};
    end else if (l1_q.count != '0) begin
      l1_d.count = l1_q.count - 1'b1;
    end
    if (l2_final) begin
      l2_d = '{count: COUNT_W'(L2_BEATS), seq: final_seq};
    end else if (l2_q.count != '0) begin
      l2_d.count = l2_q.count - 1'b1;
    end
  end

  sae_tmr_reg #(
      .T(serial_t)
  ) u_l1_serial (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (l1_final || l1_q.count != '0),
      .d        (l1_d),
      .q        (l1_q),
      .upset    (serial_upset[0])
  );

  sae_tmr_reg #(
      .T(serial_t)
  ) u_l2_serial (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (l2_final || l2_q.count != '0),
      .d        (l2_d),
      .q        (l2_q),
      .upset    (serial_upset[1])
  );

  // Beat of the next cycle
  // The beat is built from the serializer and value states that the next edge
  // loads, so it leaves from a register in the same cycle as an unregistered
  // beat would. Requantization reads the bias words in that cycle.
  logic       l1_send;
  logic       l2_send;
  logic [1:0] l1_index;
  logic [1:0] l2_index;

  assign l1_send  = l1_d.count != '0 && int'(l1_d.count) <= L1_BEATS;
  assign l2_send  = l2_d.count != '0;
  assign l1_index = 2'(L1_BEATS - int'(l1_d.count));
  assign l2_index = 2'(L2_BEATS - int'(l2_d.count));

  beat_t                             beat_d;
  beat_t                             beat_q;
  logic                              beat_upset;
  logic  [BEAT_LANES-1:0][ACC_W-1:0] acc_d;
  logic  [BEAT_LANES-1:0][ACC_W-1:0] acc_q;

  always_comb begin
    beat_d = '0;
    acc_d  = '0;
    if (l2_send) begin
      beat_d.valid  = 1'b1;
      beat_d.first  = l2_index == '0;
      beat_d.layer2 = 1'b1;
      beat_d.index  = l2_index;
      beat_d.seq    = l2_d.seq;
      beat_d.ded    = l2_ded_d;
      for (int l = 0; l < BEAT_LANES; l++) begin
        acc_d[l] = l2_sum_d[BEAT_LANES*l2_index[0]+l];
      end
    end else if (l1_send) begin
      beat_d.valid = 1'b1;
      beat_d.first = l1_index == '0;
      beat_d.index = l1_index;
      beat_d.seq   = l1_d.seq;
      beat_d.ded   = l1_ded_d;
      for (int l = 0; l < BEAT_LANES; l++) begin
        acc_d[l] = l1_value_d[BEAT_LANES*l1_index+l];
      end
    end
  end

  // The beat register follows the serializers, so it clears in the cycle
  // after the last beat and stays clear while they are idle
  sae_tmr_reg #(
      .T(beat_t)
  ) u_beat (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (l1_final || l2_final || l1_q.count != '0 || l2_q.count != '0),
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

  assign busy  = l1_q.count != '0 || l2_q.count != '0;
  assign upset = |serial_upset || beat_upset;

`ifndef SYNTHESIS
  a_one_beat :
  assert property (@(posedge clk) disable iff (!rst_n) !(l1_send && l2_send));

  a_l1_drained :
  assert property (@(posedge clk) disable iff (!rst_n) l1_final |-> l1_q.count == '0);

  a_l2_drained :
  assert property (@(posedge clk) disable iff (!rst_n) l2_final |-> l2_q.count == '0);

  // Control fields are clear between beats, as requantization expects
  a_idle_clear :
  assert property (@(posedge clk) disable iff (!rst_n) !beat_q.valid |-> beat_q == '0);
`endif

endmodule
