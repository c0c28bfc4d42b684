// Final accumulators and the acc beat serializer. Layer two goes out as soon
// as it is final because it sets the trigger latency. In the 64-channel build
// layer one is final two cycles earlier, so its beats wait until layer two has
// gone.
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

  logic l1_final;
  logic l2_final;

  assign l1_final = final_valid && !final_layer2;
  assign l2_final = final_valid && final_layer2;

  // Final values
  logic [COLS-1:0][ACC_W-1:0] l1_value_q;
  logic [COLS-1:0][ACC_W-1:0] l2_value_q;  // zero past the latent count
  logic                       l1_ded_q;
  logic                       l2_ded_q;

  logic                       l1_clk;
  logic                       l2_clk;

  sae_clock_gate u_l1_gate (
      .clk (clk),
      .en  (clk_en && l1_final),
      .gclk(l1_clk)
  );

  sae_clock_gate u_l2_gate (
      .clk (clk),
      .en  (clk_en && l2_final),
      .gclk(l2_clk)
  );

  for (genvar j = 0; j < COLS; j++) begin : g_col
    logic [ACC_W-1:0] l1_keep_q;

    always_ff @(posedge l1_clk) begin
      if (clk_en && l1_final) l1_keep_q <= total[j];
    end

    assign l1_value_q[j] = l1_keep_q;

    if (latent_used(j, CFG.n_latent)) begin : g_used
      logic [ACC_W-1:0] l2_keep_q;

      always_ff @(posedge l2_clk) begin
        if (clk_en && l2_final) l2_keep_q <= total[j];
      end

      assign l2_value_q[j] = l2_keep_q;
    end else begin : g_unused
      assign l2_value_q[j] = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l1_ded_q <= 1'b0;
      l2_ded_q <= 1'b0;
    end else if (clk_en) begin
      if (l1_final) l1_ded_q <= total_ded;
      if (l2_final) l2_ded_q <= total_ded;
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

  // Acc beats
  logic       l1_send;
  logic       l2_send;
  logic [1:0] l1_index;
  logic [1:0] l2_index;

  assign l1_send  = l1_q.count != '0 && int'(l1_q.count) <= L1_BEATS;
  assign l2_send  = l2_q.count != '0;
  assign l1_index = 2'(L1_BEATS - int'(l1_q.count));
  assign l2_index = 2'(L2_BEATS - int'(l2_q.count));

  always_comb begin
    acc_beat        = '0;
    acc_beat.encode = 1'b1;
    if (l2_send) begin
      acc_beat.valid  = 1'b1;
      acc_beat.first  = l2_index == '0;
      acc_beat.layer2 = 1'b1;
      acc_beat.index  = l2_index;
      acc_beat.seq    = l2_q.seq;
      acc_beat.ded    = l2_ded_q;
      for (int l = 0; l < 8; l++) begin
        acc_beat.acc[l] = l2_value_q[8*l2_index[0]+l] + l2_value_q[HALF_COLS+8*l2_index[0]+l];
      end
    end else if (l1_send) begin
      acc_beat.valid = 1'b1;
      acc_beat.first = l1_index == '0;
      acc_beat.index = l1_index;
      acc_beat.seq   = l1_q.seq;
      acc_beat.ded   = l1_ded_q;
      for (int l = 0; l < 8; l++) begin
        acc_beat.acc[l] = l1_value_q[8*l1_index+l];
      end
    end
  end

  assign busy  = l1_q.count != '0 || l2_q.count != '0;
  assign upset = |serial_upset;

`ifndef SYNTHESIS
  a_one_beat :
  assert property (@(posedge clk) disable iff (!rst_n) !(l1_send && l2_send));

  a_l1_drained :
  assert property (@(posedge clk) disable iff (!rst_n) l1_final |-> l1_q.count == '0);

  a_l2_drained :
  assert property (@(posedge clk) disable iff (!rst_n) l2_final |-> l2_q.count == '0);
`endif

endmodule
