// Schedule sequencer of the encoder array. It issues layer one on the act
// beats of encoder crossings and layer two of the crossing two periods back in
// cycles 8 and 9 of the period. Each nonzero operand reads its weight words,
// and the operands are registered here on their way to the array.
module sae_encoder_seq
  import sae_pkg::*;
  import sae_encoder_pkg::*;
#(
    parameter sae_cfg_t CFG = SAE_CFG_DEFAULT
) (
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] rst_tmr_n,
    input logic       clk_en,

    input sae_act_beat_t      act_beat,
    input logic [CYCLE_W-1:0] cycle_now,
    input sae_pending_t       xing_due,

    output logic                       hidden_buffer,
    output logic                       hidden_cycle,
    input  logic [ROWS-1:0][ACT_W-1:0] hidden_low,
    input  logic [ROWS-1:0][ACT_W-1:0] hidden_high,
    input  logic [ROWS-1:0]            hidden_low_nonzero,
    input  logic [ROWS-1:0]            hidden_high_nonzero,
    input  logic                       hidden_ded,

    output sae_wt_rd_t wt_rd,

    output sae_mac_tag_t  issue_tag,
    output sae_operands_t issue_operands,
    output logic          issue_ded,
    output logic          busy,
    output logic          upset
);

  localparam int unsigned N_BEATS = n_in_lanes(CFG);

  localparam logic [CYCLE_W-1:0] L2_CYCLE0 = CYCLE_W'(L2_FIRST_WORD);
  localparam logic [CYCLE_W-1:0] L2_CYCLE1 = CYCLE_W'(L2_FIRST_WORD + 1);
  localparam logic [2:0] LAST_INDEX = 3'(N_BEATS - 1);

  // Issue decision
  logic         l1_go;
  logic         l2_go;
  sae_mac_tag_t tag_d;

  assign l1_go = act_beat.valid && act_beat.encode;
  assign l2_go = xing_due.valid && (cycle_now == L2_CYCLE0 || cycle_now == L2_CYCLE1);

  always_comb begin
    tag_d = '0;
    if (l1_go) begin
      tag_d.valid = 1'b1;
      tag_d.first = act_beat.first;
      tag_d.last  = act_beat.index == LAST_INDEX;
      tag_d.seq   = act_beat.seq;
    end else if (l2_go) begin
      tag_d.valid  = 1'b1;
      tag_d.layer2 = 1'b1;
      tag_d.first  = cycle_now == L2_CYCLE0;
      tag_d.last   = cycle_now == L2_CYCLE1;
      tag_d.seq    = xing_due.seq;
    end
  end

  assign hidden_buffer = xing_due.seq[0];
  assign hidden_cycle  = cycle_now[0];

  // Operands and their zero detection
  sae_operands_t operands_d;

  always_comb begin
    operands_d = '0;
    for (int r = 0; r < ROWS; r++) begin
      if (l1_go) begin
        operands_d.low[r]         = act_beat.act[r];
        operands_d.low_nonzero[r] = |act_beat.act[r];
      end else if (l2_go) begin
        operands_d.low[r]          = hidden_low[r];
        operands_d.high[r]         = hidden_high[r];
        operands_d.low_nonzero[r]  = hidden_low_nonzero[r];
        operands_d.high_nonzero[r] = hidden_high_nonzero[r];
      end
    end
  end

  // Weight reads
  // The request leaves in the issue cycle, straight from the act beat register
  // of the quantizer, so that the data meet the operand two cycles later
  // without another stage. The layer-two cycle number is also the word.
  always_comb begin
    wt_rd = '0;
    if (tag_d.valid) begin
      wt_rd.word   = l1_go ? {1'b0, act_beat.index} : cycle_now;
      wt_rd.first  = tag_d.first;
      wt_rd.layer2 = tag_d.layer2;
      wt_rd.seq    = tag_d.seq;
      for (int r = 0; r < ROWS; r++) begin
        for (int g = 0; g < GROUPS; g++) begin
          if (!tag_d.layer2) begin
            wt_rd.en[GROUPS*r+g] = operands_d.low_nonzero[r];
          end else if (group_used(g, CFG.n_latent)) begin
            wt_rd.en[GROUPS*r+g] = (g < GROUPS / 2) ? operands_d.low_nonzero[r]
                                                    : operands_d.high_nonzero[r];
          end
        end
      end
    end
  end

  // Operand stage
  logic tag_upset;

  sae_tmr_reg #(
      .T(sae_mac_tag_t)
  ) u_issue_tag (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (tag_d.valid || issue_tag.valid),
      .d        (tag_d),
      .q        (issue_tag),
      .upset    (tag_upset)
  );

  logic [ROWS-1:0][ACT_W-1:0] low_q;
  logic [ROWS-1:0][ACT_W-1:0] high_q;
  logic [ROWS-1:0]            low_nonzero_q;
  logic [ROWS-1:0]            high_nonzero_q;

  // Zero flags
  logic [2*ROWS:0] flags_d;
  logic [2*ROWS:0] flags_q;

  assign flags_d = {operands_d.low_nonzero, operands_d.high_nonzero, l2_go && hidden_ded};

  sae_gated_reg #(
      .T(logic [2*ROWS:0])
  ) u_flags (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (clk_en && (flags_d != flags_q)),
      .d    (flags_d),
      .q    (flags_q)
  );

  assign {low_nonzero_q, high_nonzero_q, issue_ded} = flags_q;

  // A zero operand keeps its register
  logic operand_clk;

  sae_clock_gate u_operand_gate (
      .clk (clk),
      .en  (clk_en && (|operands_d.low_nonzero || |operands_d.high_nonzero)),
      .gclk(operand_clk)
  );

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    always_ff @(posedge operand_clk) begin
      if (clk_en && operands_d.low_nonzero[r]) low_q[r] <= operands_d.low[r];
      if (clk_en && operands_d.high_nonzero[r]) high_q[r] <= operands_d.high[r];
    end
  end

  assign issue_operands = '{
          low: low_q,
          high: high_q,
          low_nonzero: low_nonzero_q,
          high_nonzero: high_nonzero_q
      };

  // Issue and operand stage in flight
  assign busy  = tag_d.valid || issue_tag.valid;
  assign upset = tag_upset;

`ifndef SYNTHESIS
  // Layer one never reaches the layer-two cycles
  a_no_overlap :
  assert property (@(posedge clk) disable iff (!rst_n) !(l1_go && l2_go));
`endif

endmodule
