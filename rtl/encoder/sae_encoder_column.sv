// One column of the array: eight INT8 multipliers, the pair stage of the adder
// tree and the column accumulator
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
    input  logic                                acc_valid,
    input  logic                                acc_first,
    output logic [CFG.acc_width-1:0]            total,
    output logic                                held
);

  localparam int unsigned ACC_W = CFG.acc_width;
  localparam int unsigned PAIRS = ROWS / 2;

  // Multipliers
  logic [ROWS-1:0][PROD_W-1:0] product;

  for (genvar r = 0; r < ROWS; r++) begin : g_mul
    assign product[r] = PROD_W'($signed(operand[r]) * $signed(weight[r]));
  end

  logic signed [PAIR_W-1:0] pair      [PAIRS];
  logic                     tree_busy;
  logic                     acc_load;

  assign held = tree_busy;

  sae_encoder_tree u_tree (
      .clk    (clk),
      .rst_n  (rst_n),
      .clk_en (clk_en),
      .product(product),
      .active (active),
      .pair   (pair),
      .busy   (tree_busy)
  );

  // Accumulator
  // The four pair sums go into the accumulator in the same stage, so that the
  // total leaves the column from its register. It is cleared by the first
  // operation of each layer, and an operation without products keeps it.
  logic signed [ACC_W-1:0] acc_q;
  logic signed [ACC_W-1:0] base;
  logic                    acc_clk;

  assign base     = acc_first ? '0 : acc_q;
  assign acc_load = clk_en && acc_valid && (acc_first || tree_busy);

  sae_clock_gate u_acc_gate (
      .clk (clk),
      .en  (acc_load),
      .gclk(acc_clk)
  );

  always_ff @(posedge acc_clk) begin
    if (acc_load) begin
      acc_q <= base + ACC_W'(pair[0]) + ACC_W'(pair[1]) + ACC_W'(pair[2]) + ACC_W'(pair[3]);
    end
  end

  assign total = acc_q;

`ifndef SYNTHESIS
  initial begin
    assert (PAIRS == 4)
    else $fatal(1, "the accumulator adds four pair sums");
  end
`endif

endmodule
