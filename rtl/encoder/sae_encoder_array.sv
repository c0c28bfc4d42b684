// The 8 x 32 MAC array. Operands meet their weight words here two cycles after
// the read, each column multiplies, sums its eight rows in a two-stage tree
// and accumulates. Products of a zero operand, and of layer-two columns past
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

  // Operand registers at the multipliers
  logic [ROWS-1:0][ACT_W-1:0] low_q;
  logic [ROWS-1:0][ACT_W-1:0] high_q;
  logic [ROWS-1:0]            low_nonzero_q;
  logic [ROWS-1:0]            high_nonzero_q;

  // Zero flags
  logic [2*ROWS-1:0] flags_d;
  logic [2*ROWS-1:0] flags_q;

  assign flags_d = {issue_operands.low_nonzero, issue_operands.high_nonzero};

  sae_gated_reg #(
      .T(logic [2*ROWS-1:0])
  ) u_flags (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (clk_en && (flags_d != flags_q)),
      .d    (flags_d),
      .q    (flags_q)
  );

  assign {low_nonzero_q, high_nonzero_q} = flags_q;

  logic operand_clk;

  sae_clock_gate u_operand_gate (
      .clk (clk),
      .en  (clk_en && (|issue_operands.low_nonzero || |issue_operands.high_nonzero)),
      .gclk(operand_clk)
  );

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    always_ff @(posedge operand_clk) begin
      if (clk_en && issue_operands.low_nonzero[r]) low_q[r] <= issue_operands.low[r];
      if (clk_en && issue_operands.high_nonzero[r]) high_q[r] <= issue_operands.high[r];
    end
  end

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
  // A product spends two cycles in the tree, so the gate must stay open behind
  // a nonzero operand until its sum has reached the accumulator. We keep it
  // open on the activity flags that travel with each tree stage of every
  // column, because the next operands may all be zero and would otherwise
  // leave the product stranded in the tree.
  logic            sum_keep;
  logic            mul_nonzero;
  logic [COLS-1:0] column_held;
  logic            acc_clear;
  logic            tree_en;
  logic            tree_clk;

  assign sum_keep    = sum_tag.valid && !sum_tag.last;
  assign mul_nonzero = mul_tag.valid && (|low_nonzero_q || (mul_tag.layer2 && |high_nonzero_q));
  assign acc_clear   = sum_keep && sum_tag.first;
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
    localparam logic HIGH = GROUP >= GROUPS / 2;
    localparam logic USED2 = latent_used(j, CFG.n_latent);

    logic [ROWS-1:0][ACT_W-1:0] operand;
    logic [ROWS-1:0][ACT_W-1:0] weight;
    logic [ROWS-1:0]            active;
    logic                       take_high;
    logic                       column_on;

    assign take_high = HIGH && mul_tag.layer2;
    assign column_on = mul_tag.valid && (USED2 || !mul_tag.layer2);

    for (genvar r = 0; r < ROWS; r++) begin : g_operand
      assign operand[r] = take_high ? high_q[r] : low_q[r];
      assign weight[r]  = wt_data[GROUPS*r+GROUP][8*BYTE+:8];
      assign active[r]  = column_on && (take_high ? high_nonzero_q[r] : low_nonzero_q[r]);
    end

    sae_encoder_column #(
        .CFG(CFG)
    ) u_column (
        .clk      (tree_clk),
        .rst_n    (rst_n),
        .clk_en   (clk_en),
        .operand  (operand),
        .weight   (weight),
        .active   (active),
        .sum_first(sum_tag.first),
        .sum_keep (sum_keep),
        .total    (total[j]),
        .held     (column_held[j])
    );
  end

  assign final_valid  = sum_tag.valid && sum_tag.last;
  assign final_layer2 = sum_tag.layer2;
  assign final_seq    = sum_tag.seq;

  assign busy  = mul_tag.valid || pair_tag.valid || sum_tag.valid;
  assign upset = |tag_upset;

endmodule
