// Operand registers of the four column groups and their zero flags. The high
// groups take the high half of the operands in layer two. We select it here
// from the issue tag, a stage ahead of the multipliers, so that every column
// gets its operands and activity flags straight from its own group's
// registers. The flags carry the tag's valid, and a group's registers are
// clocked only when one of its operands is nonzero.
module sae_encoder_operands
  import sae_pkg::*;
  import sae_encoder_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clk_en,

    input logic          issue_valid,
    input logic          issue_layer2,
    input sae_operands_t issue_operands,

    output logic [GROUPS-1:0][ROWS-1:0][ACT_W-1:0] operand,
    output logic [GROUPS-1:0][ROWS-1:0]            nonzero
);

  // Operand registers of each column group
  logic [GROUPS-1:0][ROWS-1:0][ACT_W-1:0] operand_q;
  logic [GROUPS-1:0][ROWS-1:0]            nonzero_d;
  logic [GROUPS-1:0][ROWS-1:0]            nonzero_q;
  logic [GROUPS-1:0]                      operand_load;

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    localparam logic HIGH = g >= GROUPS / 2;

    logic                       take_high;
    logic [ROWS-1:0][ACT_W-1:0] operand_d;
    logic                       operand_clk;

    assign take_high = HIGH && issue_layer2;
    assign operand_d = take_high ? issue_operands.high : issue_operands.low;
    assign nonzero_d[g] = issue_valid ? (take_high ? issue_operands.high_nonzero
                                                   : issue_operands.low_nonzero) : '0;
    assign operand_load[g] = clk_en && |nonzero_d[g];

    sae_clock_gate u_operand_gate (
        .clk (clk),
        .en  (operand_load[g]),
        .gclk(operand_clk)
    );

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic [ACT_W-1:0] keep_q;

      always_ff @(posedge operand_clk) begin
        if (clk_en && nonzero_d[g][r]) keep_q <= operand_d[r];
      end

      assign operand_q[g][r] = keep_q;
    end
  end

  // Zero flags
  sae_gated_reg #(
      .T(logic [GROUPS-1:0][ROWS-1:0])
  ) u_flags (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (clk_en && (nonzero_d != nonzero_q)),
      .d    (nonzero_d),
      .q    (nonzero_q)
  );

  assign operand = operand_q;
  assign nonzero = nonzero_q;

endmodule
