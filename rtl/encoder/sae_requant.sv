// Requantization of sixteen accumulators per cycle. The encoder reads the bias
// words ahead of the acc beats, and we keep each word row in a read-ahead
// register from the cycle its data arrives until the beat that uses it. A beat
// then adds its bias with 24-bit saturation and ReLU, multiplies by the 16-bit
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
    input  sae_bias_rd_t                                bias_rd,
    input  logic          [BIAS_SLICES-1:0][DATA_W-1:0] bias_data,
    input  logic                                        bias_ded,
    output sae_q_beat_t                                 q_beat,
    output logic                                        upset
);

  localparam int unsigned LANES = BEAT_LANES;
  localparam int unsigned WORD_ROWS = BIAS_WORDS;
  localparam int unsigned HALF_W = MULT_W / 2;
  localparam int unsigned PART_W = BIAS_W + HALF_W;
  localparam int unsigned PRODUCT_W = BIAS_W + MULT_W;
  localparam int unsigned STAGES = 4;
  localparam int unsigned L2_ROW = 4;

  localparam logic signed [BIAS_W:0] T_MAX = (BIAS_W + 1)'(2 ** (BIAS_W - 1) - 1);
  localparam logic signed [BIAS_W:0] T_MIN = -(BIAS_W + 1)'(2 ** (BIAS_W - 1));
  localparam logic signed [ACT_W-1:0] Q_MAX = ACT_W'(2 ** (ACT_W - 1) - 1);
  localparam logic signed [ACT_W-1:0] Q_MIN = ACT_W'(2 ** (ACT_W - 1));

  typedef struct packed {
    logic valid;
    logic encode;
    logic first;
    logic layer2;
    logic index;
    seq_t seq;
  } rq_tag_t;

  // Bias word without its reserved bits
  typedef struct packed {
    logic               relu;
    logic [SHIFT_W-1:0] shift;
    logic [MULT_W-1:0]  mult;
    logic [BIAS_W-1:0]  bias;
  } rq_word_t;

  typedef rq_word_t [BIAS_SLICES-1:0] rq_row_t;
  typedef logic [WORD_ROWS-1:0] rq_rows_t;

  typedef struct packed {
    logic signed [BIAS_W-1:0] t;
    logic [MULT_W-1:0]        mult;
    logic [SHIFT_W-1:0]       shift;
  } rq_operand_t;

  typedef struct packed {
    logic signed [PART_W-1:0] low;
    logic signed [PART_W-1:0] high;
    logic [SHIFT_W-1:0]       shift;
  } rq_part_t;

  typedef struct packed {
    logic signed [PRODUCT_W-1:0] value;
    logic [SHIFT_W-1:0]          shift;
  } rq_product_t;

  // Lanes of a beat that carry an output of the build
  function automatic logic [LANES-1:0] lanes_used(logic valid, logic layer2);
    logic [LANES-1:0] lanes;
    for (int l = 0; l < LANES; l++) begin
      lanes[l] = valid && (!layer2 || l < int'(CFG.n_latent));
    end
    return lanes;
  endfunction

  // Word rows that the beats of a layer and index read
  function automatic rq_rows_t rows_used(logic layer2, logic index);
    rq_rows_t rows;
    rows = '0;
    if (layer2) begin
      rows[L2_ROW]   = 1'b1;
      rows[L2_ROW+1] = CFG.n_latent > BIAS_SLICES;
    end else begin
      rows[2*index]   = 1'b1;
      rows[2*index+1] = 1'b1;
    end
    return rows;
  endfunction

  // Tags down the pipeline
  rq_tag_t [STAGES:0] tag;
  logic [STAGES-1:0] tag_upset;
  logic [STAGES:0] tag_valid;

  for (genvar s = 0; s <= STAGES; s++) begin : g_valid
    assign tag_valid[s] = tag[s].valid;
  end

  // Bias reads on their way from the store
  rq_rows_t [WT_RD_LAT:0] request;
  logic [WT_RD_LAT-1:0] request_upset;
  logic [WT_RD_LAT:0] request_valid;

  for (genvar d = 0; d <= WT_RD_LAT; d++) begin : g_request_valid
    assign request_valid[d] = request[d] != '0;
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
      .active(|tag_valid || |request_valid || ded_change),
      .upset (|tag_upset || |request_upset),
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

  // Read delay
  // Only the row that a read fills has to wait for its data. The slices that
  // a layer-two read leaves out are loaded too, because no lane reads them.
  for (genvar w = 0; w < WORD_ROWS; w++) begin : g_request_row
    assign request[0][w] = bias_rd.en != '0 && int'(bias_rd.word) == w;
  end

  for (genvar d = 0; d < WT_RD_LAT; d++) begin : g_request
    sae_tmr_reg #(
        .T(rq_rows_t)
    ) u_request (
        .clk      (pipe_clk),
        .rst_tmr_n(rst_tmr_n),
        .we       (request_valid[d] || request_valid[d+1]),
        .d        (request[d]),
        .q        (request[d+1]),
        .upset    (request_upset[d])
    );
  end

  // Read-ahead rows
  rq_rows_t row_en;
  rq_row_t  row_d;
  rq_row_t  row_q  [WORD_ROWS];

  assign row_en = clk_en ? request[WT_RD_LAT] : '0;

  for (genvar l = 0; l < BIAS_SLICES; l++) begin : g_row_slice
    sae_bias_word_t word;
    logic           unused_reserved;

    assign word = sae_bias_word_t'(bias_data[l]);
    assign row_d[l] = '{relu: word.relu, shift: word.shift, mult: word.mult, bias: word.bias};
    assign unused_reserved = ^word.reserved;
  end

  for (genvar w = 0; w < WORD_ROWS; w++) begin : g_row
    sae_gated_reg #(
        .T        (rq_row_t),
        .HAS_RESET(1'b0)
    ) u_row (
        .clk  (pipe_clk),
        .rst_n(rst_n),
        .en   (row_en[w]),
        .d    (row_d),
        .q    (row_q[w])
    );
  end

  // Weight flags of the rows
  // A row's flag changes only as its data arrives, so the pending read keeps
  // the pipeline gate open for it.
  rq_rows_t row_ded_d;
  rq_rows_t row_ded_q;
  logic     row_ded_change;

  for (genvar w = 0; w < WORD_ROWS; w++) begin : g_row_ded
    assign row_ded_d[w] = row_en[w] ? bias_ded : row_ded_q[w];
  end

  assign row_ded_change = row_ded_d != row_ded_q;

  sae_gated_reg #(
      .T(rq_rows_t)
  ) u_row_ded (
      .clk  (pipe_clk),
      .rst_n(rst_n),
      .en   (row_ded_change),
      .d    (row_ded_d),
      .q    (row_ded_q)
  );

  // Weight flags of the beats
  // The flags load only when one of them changes, so that a crossing without
  // weight errors leaves them unclocked.
  logic     [STAGES:1] ded_d;
  logic     [STAGES:1] ded_q;
  rq_rows_t            beat_rows;

  assign beat_rows = rows_used(acc_beat.layer2, acc_beat.index);

  always_comb begin
    ded_d    = ded_q << 1;
    ded_d[1] = acc_beat.valid && (acc_beat.ded || (row_ded_q & beat_rows) != '0);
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

  // Live flags
  // A flag is only meaningful while its stage holds a beat, so it is loaded as
  // the beat enters and left alone afterwards.
  logic [LANES-1:0] live[STAGES];

  for (genvar s = 1; s < STAGES; s++) begin : g_live
    logic [LANES-1:0] live_q;

    always_ff @(posedge stage_clk[s] or negedge rst_n) begin
      if (!rst_n) live_q <= '0;
      else if (stage_en[s]) live_q <= live[s-1];
    end

    assign live[s] = live_q;
  end

  // Lanes
  logic [LANES-1:0][ACT_W-1:0] out_d;
  logic [LANES-1:0][ACT_W-1:0] out_q;

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    localparam int unsigned SLICE = l % BIAS_SLICES;
    localparam int unsigned HALF = l / BIAS_SLICES;

    // Word of the beat's own crossing
    rq_word_t word;

    if (l < CFG.n_latent) begin : g_latent
      always_comb begin
        if (tag[0].layer2) word = row_q[L2_ROW+HALF][SLICE];
        else if (tag[0].index) word = row_q[2+HALF][SLICE];
        else word = row_q[HALF][SLICE];
      end
    end else begin : g_hidden
      assign word = tag[0].index ? row_q[2+HALF][SLICE] : row_q[HALF][SLICE];
    end

    // Bias, saturation and ReLU
    logic signed [  BIAS_W:0] biased;
    logic signed [BIAS_W-1:0] clipped;
    logic signed [BIAS_W-1:0] rectified;

    assign biased = (BIAS_W + 1)'($signed(acc_beat.acc[l])) + (BIAS_W + 1)'($signed(word.bias));
    assign clipped   = (biased > T_MAX) ? BIAS_W'(T_MAX)
                     : (biased < T_MIN) ? BIAS_W'(T_MIN) : BIAS_W'(biased);
    assign rectified = (word.relu && clipped < 0) ? '0 : clipped;
    assign live[0][l] = used[0][l] && rectified != '0 && word.mult != '0;

    // Multiplier operands
    logic        operand_en;
    rq_operand_t operand_d;
    rq_operand_t operand_q;

    assign operand_en = clk_en && live[0][l];
    assign operand_d  = '{t: rectified, mult: word.mult, shift: word.shift};

    sae_gated_reg #(
        .T        (rq_operand_t),
        .HAS_RESET(1'b0)
    ) u_operand (
        .clk  (stage_clk[1]),
        .rst_n(rst_n),
        .en   (operand_en),
        .d    (operand_d),
        .q    (operand_q)
    );

    // Multiply, two partial products then their sum
    logic     part_en;
    rq_part_t part_d;
    rq_part_t part_q;

    assign part_en = stage_en[2] && live[1][l];
    assign part_d.low = PART_W'(operand_q.t) * $signed({1'b0, operand_q.mult[HALF_W-1:0]});
    assign part_d.high = PART_W'(operand_q.t) * $signed({1'b0, operand_q.mult[MULT_W-1:HALF_W]});
    assign part_d.shift = operand_q.shift;

    sae_gated_reg #(
        .T        (rq_part_t),
        .HAS_RESET(1'b0)
    ) u_part (
        .clk  (stage_clk[2]),
        .rst_n(rst_n),
        .en   (part_en),
        .d    (part_d),
        .q    (part_q)
    );

    logic        product_en;
    rq_product_t product_d;
    rq_product_t product_q;

    assign product_en = stage_en[3] && live[2][l];
    assign product_d.value = PRODUCT_W'(part_q.low) + (PRODUCT_W'(part_q.high) <<< HALF_W);
    assign product_d.shift = part_q.shift;

    sae_gated_reg #(
        .T        (rq_product_t),
        .HAS_RESET(1'b0)
    ) u_product (
        .clk  (stage_clk[3]),
        .rst_n(rst_n),
        .en   (product_en),
        .d    (product_d),
        .q    (product_q)
    );

    // Shift with round half to even, then INT8 saturation
    logic        [PRODUCT_W-1:0] below;
    logic signed [PRODUCT_W-1:0] floor_value;
    logic                        guard;
    logic                        sticky;
    logic                        round_up;
    logic                        in_range;
    logic signed [    ACT_W-1:0] rounded;

    assign below = ~({PRODUCT_W{1'b1}} << product_q.shift);
    assign floor_value = product_q.value >>> product_q.shift;
    assign guard = |(product_q.value & (below ^ (below >> 1)));
    assign sticky = |(product_q.value & (below >> 1));
    assign round_up = guard && (sticky || floor_value[0]);
    assign in_range    = floor_value[PRODUCT_W-1:ACT_W-1] == '0
                      || floor_value[PRODUCT_W-1:ACT_W-1] == '1;

    always_comb begin
      if (!in_range) rounded = floor_value[PRODUCT_W-1] ? Q_MIN : Q_MAX;
      else if (round_up && floor_value[ACT_W-1:0] == Q_MAX) rounded = Q_MAX;
      else rounded = floor_value[ACT_W-1:0] + ACT_W'(round_up);
    end

    assign out_d[l] = live[STAGES-1][l] ? rounded : '0;
  end

  // Output values
  always_ff @(posedge stage_clk[STAGES]) begin
    if (stage_en[STAGES]) out_q <= out_d;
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

  assign upset = |tag_upset || |request_upset;

  logic unused_request;
  assign unused_request = ^{bias_rd.first, bias_rd.layer2, bias_rd.seq};

`ifndef SYNTHESIS
  // Crossing and layer of the words in each row
  // The crossings after the encoder clock comes on are not defined until one
  // has run through with the clock on, so the check waits for enough enabled
  // cycles to cover a crossing from its first bias read to its layer two.
  localparam int unsigned SETTLE = 4 * PERIOD;

  int unsigned enabled_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) enabled_cycles <= 0;
    else if (!clk_en) enabled_cycles <= 0;
    else if (enabled_cycles < SETTLE) enabled_cycles <= enabled_cycles + 1;
  end

  typedef struct packed {
    logic loaded;
    logic layer2;
    seq_t seq;
  } rq_owner_t;

  rq_owner_t [  WT_RD_LAT:0] owner_request;
  rq_owner_t [WORD_ROWS-1:0] owner;

  assign owner_request[0] = '{loaded: 1'b1, layer2: bias_rd.layer2, seq: bias_rd.seq};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_request[WT_RD_LAT:1] <= '0;
      owner <= '0;
    end else begin
      owner_request[WT_RD_LAT:1] <= owner_request[WT_RD_LAT-1:0];
      for (int w = 0; w < WORD_ROWS; w++) begin
        if (row_en[w]) owner[w] <= owner_request[WT_RD_LAT];
      end
    end
  end

  // A beat reads only words loaded for its own crossing and layer
  for (genvar w = 0; w < WORD_ROWS; w++) begin : g_owner_check
    a_own_words :
    assert property (@(posedge clk) disable iff (!rst_n)
      clk_en && enabled_cycles == SETTLE && acc_beat.valid && beat_rows[w] |->
        owner[w].loaded && owner[w].seq == acc_beat.seq && owner[w].layer2 == acc_beat.layer2);
  end

  a_bias_ded :
  assert property (@(posedge clk) disable iff (!rst_n) bias_ded |-> request_valid[WT_RD_LAT]);

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) acc_beat.valid |-> ##STAGES q_beat.valid);

  a_tree_pipe :
  assert property (@(posedge clk) disable iff (!rst_n) pipe_en |-> unit_en);

  a_tree_ded :
  assert property (@(posedge clk) disable iff (!rst_n) u_ded.en || u_row_ded.en |-> pipe_en);

  for (genvar w = 0; w < WORD_ROWS; w++) begin : g_row_check
    a_tree_row :
    assert property (@(posedge clk) disable iff (!rst_n) row_en[w] |-> pipe_en);
  end

  for (genvar s = 1; s <= STAGES; s++) begin : g_stage_check
    a_tree_stage :
    assert property (@(posedge clk) disable iff (!rst_n) stage_en[s] |-> pipe_en);
  end

  for (genvar l = 0; l < LANES; l++) begin : g_lane_check
    a_tree_operand :
    assert property (@(posedge clk) disable iff (!rst_n) g_lane[l].operand_en |-> stage_en[1]);

    a_tree_part :
    assert property (@(posedge clk) disable iff (!rst_n) g_lane[l].part_en |-> stage_en[2]);

    a_tree_product :
    assert property (@(posedge clk) disable iff (!rst_n) g_lane[l].product_en |-> stage_en[3]);
  end
`endif

endmodule
