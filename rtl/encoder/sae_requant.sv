// Requantization of sixteen accumulators per cycle. The encoder reads the bias
// words ahead of the acc beats, and the read-ahead part keeps each word row
// until the beat that uses it. Each of the sixteen lanes then adds the bias
// with 24-bit saturation and ReLU, multiplies by the 16-bit multiplier over two
// stages and shifts with round half to even into INT8. The beat tags, the
// beat weight flags and the clock gates above the lanes are kept here.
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
    input  sae_bias_rd_t                                bias_rd,
    input  logic          [BIAS_SLICES-1:0][DATA_W-1:0] bias_data,
    input  logic                                        bias_ded,
    output sae_q_beat_t                                 q_beat,
    output logic                                        upset
);

  localparam int unsigned LANES = BEAT_LANES;
  localparam int unsigned STAGES = REQUANT_STAGES;

  typedef struct packed {
    logic valid;
    logic encode;
    logic first;
    logic layer2;
    logic index;
    seq_t seq;
  } rq_tag_t;

  // Lanes of a beat that carry an output of the build
  function automatic logic [LANES-1:0] lanes_used(logic valid, logic layer2);
    logic [LANES-1:0] lanes;
    for (int l = 0; l < LANES; l++) begin
      lanes[l] = valid && (!layer2 || l < int'(CFG.n_latent));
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
  // gate under it that opens only while a beat, a bias read or a weight flag
  // is in the pipeline.
  logic unit_en;
  logic unit_clk;
  logic pipe_en;
  logic pipe_clk;
  logic ded_change;
  logic readahead_busy;
  logic readahead_upset;

  // Every triplicated register of the unit sits under the pipeline gate, so
  // that gate carries the mismatch hold. Its hold flop runs on the unit clock,
  // which is open whenever the pipeline gate is.
  assign unit_en = clk_en || pipe_en;

  sae_clock_gate u_unit_gate (
      .clk (clk),
      .en  (unit_en),
      .gclk(unit_clk)
  );

  sae_unit_gate u_pipe_gate (
      .clk   (unit_clk),
      .rst_n (rst_n),
      .active(|tag_valid || readahead_busy || ded_change),
      .upset (|tag_upset || readahead_upset),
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

  // Bias read-ahead
  sae_requant_word_t [LANES-1:0] lane_word;
  logic                          word_ded;

  sae_requant_readahead #(
      .CFG(CFG)
  ) u_readahead (
      .clk        (clk),
      .rst_n      (rst_n),
      .rst_tmr_n  (rst_tmr_n),
      .clk_en     (clk_en),
      .pipe_gclk  (pipe_clk),
      .pipe_en    (pipe_en),
      .bias_rd    (bias_rd),
      .bias_data  (bias_data),
      .bias_ded   (bias_ded),
      .beat_valid (acc_beat.valid),
      .beat_layer2(acc_beat.layer2),
      .beat_index (acc_beat.index),
      .beat_seq   (acc_beat.seq),
      .lane_word  (lane_word),
      .word_ded   (word_ded),
      .busy       (readahead_busy),
      .upset      (readahead_upset)
  );

  // Weight flags of the beats
  // The flags load only when one of them changes, so that a crossing without
  // weight errors leaves them unclocked.
  logic [STAGES:1] ded_d;
  logic [STAGES:1] ded_q;

  always_comb begin
    ded_d    = ded_q << 1;
    ded_d[1] = acc_beat.valid && (acc_beat.ded || word_ded);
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
  logic [LANES-1:0] used      [STAGES+1];
  logic [ STAGES:1] stage_en;
  logic [ STAGES:1] stage_clk;

  for (genvar s = 0; s <= STAGES; s++) begin : g_used
    assign used[s] = lanes_used(tag[s].valid, tag[s].layer2);
  end

  for (genvar s = 1; s <= STAGES; s++) begin : g_stage
    assign stage_en[s] = clk_en && |used[s-1];

    sae_clock_gate u_gate (
        .clk (pipe_clk),
        .en  (stage_en[s]),
        .gclk(stage_clk[s])
    );
  end

  // Lanes
  logic [LANES-1:0][ACT_W-1:0] out_q;

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    sae_requant_lane u_lane (
        .clk         (clk),
        .rst_n       (rst_n),
        .clk_en      (clk_en),
        .operand_gclk(stage_clk[1]),
        .part_gclk   (stage_clk[2]),
        .product_gclk(stage_clk[3]),
        .out_gclk    (stage_clk[4]),
        .stage_en    (stage_en),
        .used        (used[0][l]),
        .acc         (acc_beat.acc[l]),
        .word        (lane_word[l]),
        .value       (out_q[l])
    );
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
      if (used[STAGES][l]) q_beat.value[l] = out_q[l];
    end
  end

  assign upset = |tag_upset || readahead_upset;

`ifndef SYNTHESIS
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) acc_beat.valid |-> ##STAGES q_beat.valid);

  a_tree_pipe :
  assert property (@(posedge clk) disable iff (!rst_n) pipe_en |-> unit_en);

  a_tree_ded :
  assert property (@(posedge clk) disable iff (!rst_n)
    u_ded.en || u_readahead.u_row_ded.en |-> pipe_en);

  for (genvar s = 1; s <= STAGES; s++) begin : g_stage_check
    a_tree_stage :
    assert property (@(posedge clk) disable iff (!rst_n) stage_en[s] |-> pipe_en);
  end
`endif

endmodule
