// Requantization of eight accumulators per cycle. The bias words are read when
// an acc beat arrives and meet it two cycles later. Each lane then adds the
// bias with 24-bit saturation, applies ReLU, multiplies by the 16-bit
// multiplier over two stages and shifts with round half to even into INT8.
module sae_requant
  import sae_pkg::*;
#(
    parameter sae_cfg_t CFG = SAE_CFG_DEFAULT
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic          [            2:0]             rst_tmr_n,
    input  logic                                        clk_en,
    input  sae_acc_beat_t                               acc_beat,
    output sae_bias_rd_t                                bias_rd,
    input  logic          [BIAS_SLICES-1:0][DATA_W-1:0] bias_data,
    input  logic                                        bias_ded,
    output sae_q_beat_t                                 q_beat,
    output logic                                        upset
);

  localparam int unsigned LANES = BIAS_SLICES;
  localparam int unsigned ACC_W = $bits(acc_beat.acc[0]);
  localparam int unsigned HALF_W = MULT_W / 2;
  localparam int unsigned PART_W = BIAS_W + HALF_W;
  localparam int unsigned PRODUCT_W = BIAS_W + MULT_W;
  localparam int unsigned STAGES = 6;
  localparam int unsigned L2_WORD = 4;

  localparam logic signed [BIAS_W:0] T_MAX = (BIAS_W + 1)'(2 ** (BIAS_W - 1) - 1);
  localparam logic signed [BIAS_W:0] T_MIN = -(BIAS_W + 1)'(2 ** (BIAS_W - 1));
  localparam logic signed [ACT_W-1:0] Q_MAX = ACT_W'(2 ** (ACT_W - 1) - 1);
  localparam logic signed [ACT_W-1:0] Q_MIN = ACT_W'(2 ** (ACT_W - 1));

  typedef struct packed {
    logic       valid;
    logic       encode;
    logic       first;
    logic       layer2;
    logic [1:0] index;
    seq_t       seq;
  } rq_tag_t;

  // Lanes of a beat that carry an output of the build
  function automatic logic [LANES-1:0] lanes_used(logic valid, logic layer2, logic [1:0] index);
    logic [LANES-1:0] lanes;
    for (int l = 0; l < LANES; l++) begin
      lanes[l] = valid && (!layer2 || 8 * int'(index) + l < int'(CFG.n_latent));
    end
    return lanes;
  endfunction

  // Tags down the pipeline
  rq_tag_t [STAGES:0] tag;
  logic [STAGES-1:0] tag_upset;
  logic [STAGES:0] tag_valid;

  for (genvar s = 0; s <= STAGES; s++) begin : g_valid
    assign tag_valid[s] = tag[s].valid;
  end

  // Unit and pipeline clocks
  // The encoder clock enable stays high for the whole of encoder mode, so the
  // root alone would clock every stage gate in every cycle. We add a second
  // gate under it that opens only while a beat or a weight flag is in the
  // pipeline.
  logic unit_en;
  logic unit_clk;
  logic pipe_en;
  logic pipe_clk;
  logic ded_change;

  // Every triplicated register of the unit is a tag under the pipeline gate,
  // so that gate carries the mismatch hold. Its hold flop runs on the unit
  // clock, which is open whenever the pipeline gate is.
  assign unit_en = clk_en || pipe_en;

  sae_clock_gate u_unit_gate (
      .clk (clk),
      .en  (unit_en),
      .gclk(unit_clk)
  );

  sae_unit_gate u_pipe_gate (
      .clk   (unit_clk),
      .rst_n (rst_n),
      .active(|tag_valid || ded_change),
      .upset (|tag_upset),
      .en    (pipe_en),
      .gclk  (pipe_clk)
  );

  assign tag[0] = '{
          valid: acc_beat.valid,
          encode: acc_beat.encode,
          first: acc_beat.first,
          layer2: acc_beat.layer2,
          index: acc_beat.index,
          seq: acc_beat.seq
      };

  for (genvar s = 0; s < STAGES; s++) begin : g_tag
    sae_tmr_reg #(
        .T(rq_tag_t)
    ) u_tag (
        .clk      (pipe_clk),
        .rst_tmr_n(rst_tmr_n),
        .we       (tag[s].valid || tag[s+1].valid),
        .d        (tag[s]),
        .q        (tag[s+1]),
        .upset    (tag_upset[s])
    );
  end

  // Bias reads
  logic [LANES-1:0] used[STAGES+1];

  for (genvar s = 0; s <= STAGES; s++) begin : g_used
    assign used[s] = lanes_used(tag[s].valid, tag[s].layer2, tag[s].index);
  end

  always_comb begin
    bias_rd = '0;
    if (acc_beat.valid) begin
      bias_rd.en = used[0];
      bias_rd.word = acc_beat.layer2 ? 3'(L2_WORD + int'(acc_beat.index)) : {1'b0, acc_beat.index};
      bias_rd.first = acc_beat.first;
      bias_rd.layer2 = acc_beat.layer2;
      bias_rd.seq = acc_beat.seq;
    end
  end

  // Weight flags
  // The flags load only when one of them changes, so that a crossing without
  // weight errors leaves them unclocked.
  logic [STAGES:1] ded_d;
  logic [STAGES:1] ded_q;

  always_comb begin
    ded_d    = ded_q << 1;
    ded_d[1] = acc_beat.valid && acc_beat.ded;
    ded_d[3] = ded_q[2] || (tag[2].valid && bias_ded);
  end

  assign ded_change = ded_d != ded_q;

  sae_gated_reg #(
      .T(logic [STAGES:1])
  ) u_ded (
      .clk  (pipe_clk),
      .rst_n(rst_n),
      .en   (clk_en && ded_change),
      .d    (ded_d),
      .q    (ded_q)
  );

  // Stage clocks
  // Each stage has one gate for all lanes that opens as a beat enters it, so
  // a stage sees one edge per beat instead of the whole pipeline's span.
  // The multiply stages add a gate per lane below that, because a value that
  // ReLU or a zero multiplier clears skips them.
  logic [STAGES:1] stage_en;
  logic [STAGES:1] stage_clk;

  for (genvar s = 1; s <= STAGES; s++) begin : g_stage
    assign stage_en[s] = clk_en && |used[s-1];

    sae_clock_gate u_gate (
        .clk (pipe_clk),
        .en  (stage_en[s]),
        .gclk(stage_clk[s])
    );
  end

  // Live flags
  // A flag is only meaningful while its stage holds a beat, so it is loaded as
  // the beat enters and left alone afterwards.
  logic [LANES-1:0] live;
  logic [LANES-1:0] live3_q;
  logic [LANES-1:0] live4_q;
  logic [LANES-1:0] live5_q;

  always_ff @(posedge stage_clk[3] or negedge rst_n) begin
    if (!rst_n) live3_q <= '0;
    else if (stage_en[3]) live3_q <= live;
  end

  always_ff @(posedge stage_clk[4] or negedge rst_n) begin
    if (!rst_n) live4_q <= '0;
    else if (stage_en[4]) live4_q <= live3_q;
  end

  always_ff @(posedge stage_clk[5] or negedge rst_n) begin
    if (!rst_n) live5_q <= '0;
    else if (stage_en[5]) live5_q <= live4_q;
  end

  // Lanes
  logic [LANES-1:0][ACT_W-1:0] lane_value;

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    sae_bias_word_t word;

    assign word = sae_bias_word_t'(bias_data[l]);

    logic unused_reserved;

    assign unused_reserved = ^word.reserved;

    // Wait for the bias word
    logic [ACC_W-1:0] acc1_q;
    logic [ACC_W-1:0] acc2_q;

    always_ff @(posedge stage_clk[1]) begin
      if (stage_en[1] && used[0][l]) acc1_q <= acc_beat.acc[l];
    end

    always_ff @(posedge stage_clk[2]) begin
      if (stage_en[2] && used[1][l]) acc2_q <= acc1_q;
    end

    // Bias, saturation and ReLU
    logic signed [  BIAS_W:0] biased;
    logic signed [BIAS_W-1:0] clipped;
    logic signed [BIAS_W-1:0] rectified;

    assign biased = (BIAS_W + 1)'($signed(acc2_q)) + (BIAS_W + 1)'($signed(word.bias));
    assign clipped   = (biased > T_MAX) ? BIAS_W'(T_MAX)
                     : (biased < T_MIN) ? BIAS_W'(T_MIN) : BIAS_W'(biased);
    assign rectified = (word.relu && clipped < 0) ? '0 : clipped;
    assign live[l] = used[2][l] && rectified != '0 && word.mult != '0;

    // Multiplier operands
    logic                      operand_en;
    logic                      operand_clk;
    logic signed [ BIAS_W-1:0] t_q;
    logic        [ MULT_W-1:0] mult_q;
    logic        [SHIFT_W-1:0] shift3_q;

    assign operand_en = clk_en && live[l];

    sae_clock_gate u_operand_gate (
        .clk (stage_clk[3]),
        .en  (operand_en),
        .gclk(operand_clk)
    );

    always_ff @(posedge operand_clk) begin
      if (operand_en) begin
        t_q      <= rectified;
        mult_q   <= word.mult;
        shift3_q <= word.shift;
      end
    end

    // Multiply, two partial products then their sum
    logic                      part_en;
    logic                      part_clk;
    logic signed [ PART_W-1:0] part_low_q;
    logic signed [ PART_W-1:0] part_high_q;
    logic        [SHIFT_W-1:0] shift4_q;

    assign part_en = stage_en[4] && live3_q[l];

    sae_clock_gate u_part_gate (
        .clk (stage_clk[4]),
        .en  (part_en),
        .gclk(part_clk)
    );

    always_ff @(posedge part_clk) begin
      if (part_en) begin
        part_low_q  <= PART_W'(t_q) * $signed({1'b0, mult_q[HALF_W-1:0]});
        part_high_q <= PART_W'(t_q) * $signed({1'b0, mult_q[MULT_W-1:HALF_W]});
        shift4_q    <= shift3_q;
      end
    end

    logic                        product_en;
    logic                        product_clk;
    logic signed [PRODUCT_W-1:0] product_q;
    logic        [  SHIFT_W-1:0] shift5_q;

    assign product_en = stage_en[5] && live4_q[l];

    sae_clock_gate u_product_gate (
        .clk (stage_clk[5]),
        .en  (product_en),
        .gclk(product_clk)
    );

    always_ff @(posedge product_clk) begin
      if (product_en) begin
        product_q <= PRODUCT_W'(part_low_q) + (PRODUCT_W'(part_high_q) <<< HALF_W);
        shift5_q  <= shift4_q;
      end
    end

    // Shift with round half to even, then INT8 saturation
    logic        [PRODUCT_W-1:0] below;
    logic signed [PRODUCT_W-1:0] floor_value;
    logic                        guard;
    logic                        sticky;
    logic                        round_up;
    logic                        in_range;
    logic signed [    ACT_W-1:0] rounded;

    assign below = ~({PRODUCT_W{1'b1}} << shift5_q);
    assign floor_value = product_q >>> shift5_q;
    assign guard = |(product_q & (below ^ (below >> 1)));
    assign sticky = |(product_q & (below >> 1));
    assign round_up = guard && (sticky || floor_value[0]);
    assign in_range    = floor_value[PRODUCT_W-1:ACT_W-1] == '0
                      || floor_value[PRODUCT_W-1:ACT_W-1] == '1;

    always_comb begin
      if (!in_range) rounded = floor_value[PRODUCT_W-1] ? Q_MIN : Q_MAX;
      else if (round_up && floor_value[ACT_W-1:0] == Q_MAX) rounded = Q_MAX;
      else rounded = floor_value[ACT_W-1:0] + ACT_W'(round_up);
    end

    logic [ACT_W-1:0] out_q;

    always_ff @(posedge stage_clk[6]) begin
      if (stage_en[6] && used[5][l]) out_q <= live5_q[l] ? rounded : '0;
    end

    assign lane_value[l] = out_q;
  end

  // Output beat
  always_comb begin
    q_beat        = '0;
    q_beat.valid  = tag[STAGES].valid;
    q_beat.encode = tag[STAGES].encode;
    q_beat.first  = tag[STAGES].first;
    q_beat.layer2 = tag[STAGES].layer2;
    q_beat.index  = tag[STAGES].index;
    q_beat.seq    = tag[STAGES].seq;
    q_beat.ded    = tag[STAGES].valid && ded_q[STAGES];
    for (int l = 0; l < LANES; l++) begin
      if (used[STAGES][l]) q_beat.value[l] = lane_value[l];
    end
  end

  assign upset = |tag_upset;

`ifndef SYNTHESIS
  a_bias_ded :
  assert property (@(posedge clk) disable iff (!rst_n) bias_ded |-> tag[2].valid);

  a_tree_pipe :
  assert property (@(posedge clk) disable iff (!rst_n) pipe_en |-> unit_en);

  a_tree_ded :
  assert property (@(posedge clk) disable iff (!rst_n) u_ded.en |-> pipe_en);

  for (genvar s = 1; s <= STAGES; s++) begin : g_stage_check
    a_tree_stage :
    assert property (@(posedge clk) disable iff (!rst_n) stage_en[s] |-> pipe_en);
  end

  for (genvar l = 0; l < LANES; l++) begin : g_lane_check
    a_tree_operand :
    assert property (@(posedge clk) disable iff (!rst_n) g_lane[l].operand_en |-> stage_en[3]);

    a_tree_part :
    assert property (@(posedge clk) disable iff (!rst_n) g_lane[l].part_en |-> stage_en[4]);

    a_tree_product :
    assert property (@(posedge clk) disable iff (!rst_n) g_lane[l].product_en |-> stage_en[5]);
  end
`endif

endmodule
