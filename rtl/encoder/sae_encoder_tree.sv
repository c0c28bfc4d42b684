// Eight-input adder tree of one column, two pipeline stages
module sae_encoder_tree
  import sae_pkg::*;
  import sae_encoder_pkg::*;
(
    input  logic                                 data_clk,
    input  logic                                 rst_n,
    input  logic                                 clk_en,
    input  logic        [  ROWS-1:0][PROD_W-1:0] product,
    input  logic        [  ROWS-1:0]             active,
    output logic signed [TREE_W-1:0]             sum,
    output logic                                 sum_active,
    output logic                                 busy
);

  localparam int unsigned PAIRS = ROWS / 2;

  // Isolation gates
  logic signed [PROD_W-1:0] gated[ROWS];

  for (genvar r = 0; r < ROWS; r++) begin : g_gate
    assign gated[r] = active[r] ? $signed(product[r]) : '0;
  end

  // Pair sums
  logic signed [PAIR_W-1:0] pair_q        [PAIRS];
  logic        [ PAIRS-1:0] pair_active_q;

  for (genvar p = 0; p < PAIRS; p++) begin : g_pair
    logic pair_active;

    assign pair_active = active[2*p] || active[2*p+1];

    always_ff @(posedge data_clk or negedge rst_n) begin
      if (!rst_n) pair_active_q[p] <= 1'b0;
      else if (clk_en) pair_active_q[p] <= pair_active;
    end

    always_ff @(posedge data_clk) begin
      if (clk_en && pair_active) begin
        pair_q[p] <= PAIR_W'(gated[2*p]) + PAIR_W'(gated[2*p+1]);
      end
    end
  end

  // Column sum
  logic signed [TREE_W-1:0] quad       [2];
  logic                     any_active;

  for (genvar h = 0; h < 2; h++) begin : g_quad
    logic signed [PAIR_W-1:0] left;
    logic signed [PAIR_W-1:0] right;

    assign left    = pair_active_q[2*h] ? pair_q[2*h] : '0;
    assign right   = pair_active_q[2*h+1] ? pair_q[2*h+1] : '0;
    assign quad[h] = TREE_W'(left) + TREE_W'(right);
  end

  assign any_active = |pair_active_q;

  always_ff @(posedge data_clk or negedge rst_n) begin
    if (!rst_n) sum_active <= 1'b0;
    else if (clk_en) sum_active <= any_active;
  end

  always_ff @(posedge data_clk) begin
    if (clk_en && any_active) sum <= quad[0] + quad[1];
  end

  assign busy = any_active;

endmodule
