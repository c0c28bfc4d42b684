// One lane of requantization. The bias stage adds the lane's bias word with
// 24-bit saturation and ReLU, the next two stages multiply by the 16-bit
// multiplier in two halves and sum them, and the last shifts with round half
// to even into INT8. The stage clocks and enables come from the unit's stage
// gates, and a value that is not live skips the multiply stages.
module sae_requant_lane
  import sae_pkg::*;
(
    // The free clock samples only the assertions
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 clk_en,
    input  logic                                 operand_gclk,
    input  logic                                 part_gclk,
    input  logic                                 product_gclk,
    input  logic                                 out_gclk,
    input  logic              [REQUANT_STAGES:1] stage_en,
    input  logic                                 used,
    input  logic              [  BEAT_ACC_W-1:0] acc,
    input  sae_requant_word_t                    word,
    output logic              [       ACT_W-1:0] value
);

  localparam int unsigned STAGES = REQUANT_STAGES;
  localparam int unsigned HALF_W = MULT_W / 2;
  localparam int unsigned PART_W = BIAS_W + HALF_W;
  localparam int unsigned PRODUCT_W = BIAS_W + MULT_W;

  localparam logic signed [BIAS_W:0] T_MAX = (BIAS_W + 1)'(2 ** (BIAS_W - 1) - 1);
  localparam logic signed [BIAS_W:0] T_MIN = -(BIAS_W + 1)'(2 ** (BIAS_W - 1));
  localparam logic signed [ACT_W-1:0] Q_MAX = ACT_W'(2 ** (ACT_W - 1) - 1);
  localparam logic signed [ACT_W-1:0] Q_MIN = ACT_W'(2 ** (ACT_W - 1));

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

  logic [STAGES:1] stage_clk;

  assign stage_clk = {out_gclk, product_gclk, part_gclk, operand_gclk};

  // Live flags
  // A flag is only meaningful while its stage holds a beat, so it is loaded as
  // the beat enters and left alone afterwards.
  logic [STAGES-1:0] live;

  for (genvar s = 1; s < STAGES; s++) begin : g_live
    logic live_q;

    always_ff @(posedge stage_clk[s] or negedge rst_n) begin
      if (!rst_n) live_q <= 1'b0;
      else if (stage_en[s]) live_q <= live[s-1];
    end

    assign live[s] = live_q;
  end

  // Bias, saturation and ReLU
  logic signed [  BIAS_W:0] biased;
  logic signed [BIAS_W-1:0] clipped;
  logic signed [BIAS_W-1:0] rectified;

  assign biased = (BIAS_W + 1)'($signed(acc)) + (BIAS_W + 1)'($signed(word.bias));
  assign clipped   = (biased > T_MAX) ? BIAS_W'(T_MAX)
                   : (biased < T_MIN) ? BIAS_W'(T_MIN) : BIAS_W'(biased);
  assign rectified = (word.relu && clipped < 0) ? '0 : clipped;
  assign live[0] = used && rectified != '0 && word.mult != '0;

  // Multiplier operands
  logic        operand_en;
  rq_operand_t operand_d;
  rq_operand_t operand_q;

  assign operand_en = clk_en && live[0];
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

  assign part_en = stage_en[2] && live[1];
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

  assign product_en = stage_en[3] && live[2];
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

  // Output value
  logic [ACT_W-1:0] out_d;
  logic [ACT_W-1:0] out_q;

  assign out_d = live[STAGES-1] ? rounded : '0;

  always_ff @(posedge stage_clk[STAGES]) begin
    if (stage_en[STAGES]) out_q <= out_d;
  end

  assign value = out_q;

`ifndef SYNTHESIS
  a_tree_operand :
  assert property (@(posedge clk) disable iff (!rst_n) operand_en |-> stage_en[1]);

  a_tree_part :
  assert property (@(posedge clk) disable iff (!rst_n) part_en |-> stage_en[2]);

  a_tree_product :
  assert property (@(posedge clk) disable iff (!rst_n) product_en |-> stage_en[3]);
`endif

endmodule
