// The 8 x 32 MAC array. Operands meet their weight words here two cycles after
// the read, and each column multiplies, adds its rows in pairs and then adds
// the four pair sums into its accumulator. Products of a zero operand, and of layer-two columns past
// the latent count, enter the trees as zero. The trees and accumulators sit
// behind one gate that stays open while any tree stage holds a nonzero product.
module sae_encoder_array
  import sae_pkg::*;
  import sae_encoder_pkg::*;
#(
    parameter sae_cfg_t CFG = SAE_CFG_DEFAULT
) (
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] rst_tmr_n,
    input logic       clk_en,

    input sae_mac_tag_t  issue_tag,
    input sae_operands_t issue_operands,
    input logic          issue_ded,

    input logic [WT_SLICES-1:0][DATA_W-1:0] wt_data,
    input logic                             wt_ded,

    output logic                               final_valid,
    output logic                               final_layer2,
    output seq_t                               final_seq,
    output logic [COLS-1:0][CFG.acc_width-1:0] total,
    output logic                               total_ded,
    output logic                               busy,
    output logic                               upset
);

  // Control tags down the pipeline
  sae_mac_tag_t mul_tag;
  sae_mac_tag_t pair_tag;
  sae_mac_tag_t sum_tag;
  logic [2:0] tag_upset;

  sae_tmr_reg #(
      .T(sae_mac_tag_t)
  ) u_mul_tag (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (issue_tag.valid || mul_tag.valid),
      .d        (issue_tag),
      .q        (mul_tag),
      .upset    (tag_upset[0])
  );

  sae_tmr_reg #(
      .T(sae_mac_tag_t)
  ) u_pair_tag (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (mul_tag.valid || pair_tag.valid),
      .d        (mul_tag),
      .q        (pair_tag),
      .upset    (tag_upset[1])
  );

  sae_tmr_reg #(
      .T(sae_mac_tag_t)
  ) u_sum_tag (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (pair_tag.valid || sum_tag.valid),
      .d        (pair_tag),
      .q        (sum_tag),
      .upset    (tag_upset[2])
  );

  // Operand registers and zero flags
  logic [GROUPS-1:0][ROWS-1:0][ACT_W-1:0] operand_q;
  logic [GROUPS-1:0][ROWS-1:0]            nonzero_q;

  sae_encoder_operands u_operands (
      .clk           (clk),
      .rst_n         (rst_n),
      .clk_en        (clk_en),
      .issue_valid   (issue_tag.valid),
      .issue_layer2  (issue_tag.layer2),
      .issue_operands(issue_operands),
      .operand       (operand_q),
      .nonzero       (nonzero_q)
  );

  // Uncorrectable weights of the crossing's layer
  logic mul_ded_q;
  logic pair_ded_q;
  logic sum_ded_q;
  logic layer_ded_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mul_ded_q   <= 1'b0;
      pair_ded_q  <= 1'b0;
      sum_ded_q   <= 1'b0;
      layer_ded_q <= 1'b0;
    end else if (clk_en) begin
      mul_ded_q  <= issue_ded;
      pair_ded_q <= mul_tag.valid && (mul_ded_q || wt_ded);
      sum_ded_q  <= pair_ded_q;
      if (sum_tag.valid) layer_ded_q <= total_ded;
    end
  end

  assign total_ded = sum_ded_q || (!sum_tag.first && layer_ded_q);

  // Tree gate
  // A product spends a cycle in the pair stage, so the gate must stay open
  // behind a nonzero operand until its pair sum has reached the accumulator.
  // We keep it open on the pair activity flags of every column, because the
  // next operands may all be zero and would otherwise leave the product
  // stranded in the tree.
  logic            mul_nonzero;
  logic [COLS-1:0] column_held;
  logic            acc_clear;
  logic            tree_en;
  logic            tree_clk;

  assign mul_nonzero = mul_tag.valid && |nonzero_q;
  assign acc_clear   = pair_tag.valid && pair_tag.first;
  assign tree_en     = clk_en && (mul_nonzero || |column_held || acc_clear);

  sae_clock_gate u_tree_gate (
      .clk (clk),
      .en  (tree_en),
      .gclk(tree_clk)
  );

  // Columns
  for (genvar j = 0; j < COLS; j++) begin : g_col
    localparam int unsigned GROUP = j / 8;
    localparam int unsigned BYTE = j % 8;
    localparam logic USED2 = latent_used(j, CFG.n_latent);

    logic [ROWS-1:0][ACT_W-1:0] weight;
    logic [ROWS-1:0]            active;

    for (genvar r = 0; r < ROWS; r++) begin : g_operand
      assign weight[r] = wt_data[GROUPS*r+GROUP][8*BYTE+:8];
    end

    // Columns past the latent count sit out layer two
    if (USED2) begin : g_used
      assign active = nonzero_q[GROUP];
    end else begin : g_unused
      assign active = mul_tag.layer2 ? '0 : nonzero_q[GROUP];
    end

    sae_encoder_column #(
        .CFG(CFG)
    ) u_column (
        .clk      (tree_clk),
        .rst_n    (rst_n),
        .clk_en   (clk_en),
        .operand  (operand_q[GROUP]),
        .weight   (weight),
        .active   (active),
        .acc_valid(pair_tag.valid),
        .acc_first(pair_tag.first),
        .total    (total[j]),
        .held     (column_held[j])
    );
  end

  assign final_valid  = sum_tag.valid && sum_tag.last;
  assign final_layer2 = sum_tag.layer2;
  assign final_seq    = sum_tag.seq;

  assign busy  = mul_tag.valid || pair_tag.valid || sum_tag.valid;
  assign upset = |tag_upset;

`ifndef SYNTHESIS
  // The accumulators hold the total of the operation before
  a_layer_unbroken :
  assert property (@(posedge clk) disable iff (!rst_n)
    pair_tag.valid && !pair_tag.first |-> sum_tag.valid && !sum_tag.last);

`endif

endmodule
