// One column of the array: eight INT8 multipliers, the adder tree and the
// column accumulator
module sae_encoder_column
  import sae_pkg::*;
  import sae_encoder_pkg::*;
#(
    parameter sae_cfg_t CFG = SAE_CFG_DEFAULT
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                clk_en,
    input  logic [         ROWS-1:0][ACT_W-1:0] operand,
    input  logic [         ROWS-1:0][ACT_W-1:0] weight,
    input  logic [         ROWS-1:0]            active,
    input  logic                                sum_first,
    input  logic                                sum_keep,
    output logic [CFG.acc_width-1:0]            total,
    output logic                                held
);

  localparam int unsigned ACC_W = CFG.acc_width;

  // Multipliers
  logic [ROWS-1:0][PROD_W-1:0] product;

  for (genvar r = 0; r < ROWS; r++) begin : g_mul
    assign product[r] = PROD_W'($signed(operand[r]) * $signed(weight[r]));
  end

  logic signed [TREE_W-1:0] sum;
  logic                     sum_active;
  logic                     tree_busy;
  logic                     acc_load;
  logic                     data_en;
  logic                     data_clk;

  // The column is clocked only while an operand or a sum is in it. The
  // activity flags of the tree share this clock, so a set sum_active must keep
  // it open for the cycle that clears it.
  assign data_en = clk_en && (|active || tree_busy || sum_active || acc_load);

  assign held = tree_busy || sum_active;

  sae_clock_gate u_gate (
      .clk (clk),
      .en  (data_en),
      .gclk(data_clk)
  );

  sae_encoder_tree u_tree (
      .data_clk  (data_clk),
      .rst_n     (rst_n),
      .clk_en    (clk_en),
      .product   (product),
      .active    (active),
      .sum       (sum),
      .sum_active(sum_active),
      .busy      (tree_busy)
  );

  // Accumulator, cleared by the first operation of each layer. The last one
  // goes straight to the output registers.
  logic signed [ACC_W-1:0] acc_q;
  logic signed [ACC_W-1:0] base;
  logic signed [ACC_W-1:0] addend;

  assign base     = sum_first ? '0 : acc_q;
  assign addend   = sum_active ? ACC_W'(sum) : '0;
  assign total    = base + addend;
  assign acc_load = clk_en && sum_keep && (sum_first || sum_active);

  always_ff @(posedge data_clk) begin
    if (acc_load) acc_q <= total;
  end

endmodule
