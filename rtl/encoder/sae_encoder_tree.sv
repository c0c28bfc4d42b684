// Pair stage of one column's adder tree. The rest of the tree is added into
// the accumulator.
module sae_encoder_tree
  import sae_pkg::*;
  import sae_encoder_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 clk_en,
    input  logic        [  ROWS-1:0][PROD_W-1:0] product,
    input  logic        [  ROWS-1:0]             active,
    output logic signed [PAIR_W-1:0]             pair   [ROWS/2],
    output logic                                 busy
);

  localparam int unsigned PAIRS = ROWS / 2;

  // Isolation gates
  logic signed [PROD_W-1:0] gated[ROWS];

  for (genvar r = 0; r < ROWS; r++) begin : g_gate
    assign gated[r] = active[r] ? $signed(product[r]) : '0;
  end

  // Pair sums
  logic [PAIRS-1:0] pair_active_q;

  for (genvar p = 0; p < PAIRS; p++) begin : g_pair
    logic                     pair_active;
    logic                     pair_clk;
    logic signed [PAIR_W-1:0] sum_q;

    assign pair_active = active[2*p] || active[2*p+1];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) pair_active_q[p] <= 1'b0;
      else if (clk_en) pair_active_q[p] <= pair_active;
    end

    // At low occupancy a cycle usually has one nonzero row, so each pair sum
    // has its own gate
    sae_clock_gate u_pair_gate (
        .clk (clk),
        .en  (clk_en && pair_active),
        .gclk(pair_clk)
    );

    always_ff @(posedge pair_clk) begin
      if (clk_en && pair_active) begin
        sum_q <= PAIR_W'(gated[2*p]) + PAIR_W'(gated[2*p+1]);
      end
    end

    assign pair[p] = pair_active_q[p] ? sum_q : '0;
  end

  assign busy = |pair_active_q;

endmodule
