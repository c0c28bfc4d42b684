// Schedule sequencer of the encoder array. It issues layer one on the act
// beats of encoder crossings and layer two of the previous period's crossing
// in cycles 8 and 9, and it sends the bias reads of both layers. The issue
// decision, the weight read and the bias read of each cycle are taken one
// cycle ahead from the next act beat and the next period cycle, so the reads
// leave registers. The operands are registered here on their way to the array.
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

    input sae_act_beat_t               act_beat,
    input sae_act_beat_t               act_next,
    input logic          [CYCLE_W-1:0] cycle_next,
    input sae_pending_t                xing_now,
    input sae_pending_t                xing_next,

    output logic                       hidden_read,
    output logic                       hidden_cycle,
    input  logic [ROWS-1:0]            hidden_next_low_nonzero,
    input  logic [ROWS-1:0]            hidden_next_high_nonzero,
    input  logic [ROWS-1:0][ACT_W-1:0] hidden_low,
    input  logic [ROWS-1:0][ACT_W-1:0] hidden_high,
    input  logic [ROWS-1:0]            hidden_low_nonzero,
    input  logic [ROWS-1:0]            hidden_high_nonzero,
    input  logic                       hidden_ded,

    output sae_wt_rd_t   wt_rd,
    output sae_bias_rd_t bias_rd,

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
  localparam logic [CYCLE_W-1:0] BIAS_CYCLE0 = CYCLE_W'(L1_BIAS_CYCLE);
  localparam logic [CYCLE_W-1:0] BIAS_CYCLE_END = CYCLE_W'(L1_BIAS_CYCLE + L1_BIAS_WORDS);
  localparam logic [2:0] L2_BIAS_WORD = 3'(L1_BIAS_WORDS);

  // Issue decision of the next cycle
  logic         l1_next;
  logic         l2_next;
  sae_mac_tag_t tag_next;

  assign l1_next = act_next.valid && act_next.encode;
  assign l2_next = xing_next.valid && (cycle_next == L2_CYCLE0 || cycle_next == L2_CYCLE1);

  always_comb begin
    tag_next = '0;
    if (l1_next) begin
      tag_next.valid = 1'b1;
      tag_next.first = act_next.first;
      tag_next.last  = act_next.index == LAST_INDEX;
      tag_next.seq   = act_next.seq;
    end else if (l2_next) begin
      tag_next.valid  = 1'b1;
      tag_next.layer2 = 1'b1;
      tag_next.first  = cycle_next == L2_CYCLE0;
      tag_next.last   = cycle_next == L2_CYCLE1;
      tag_next.seq    = xing_next.seq;
    end
  end

  assign hidden_read  = l2_next;
  assign hidden_cycle = cycle_next[0];

  // Weight read of the next cycle
  // The layer-two cycle number is also the word.
  logic       [ROWS-1:0] low_next_nonzero;
  logic       [ROWS-1:0] high_next_nonzero;
  sae_wt_rd_t            read_next;

  always_comb begin
    low_next_nonzero  = '0;
    high_next_nonzero = '0;
    for (int r = 0; r < ROWS; r++) begin
      if (l1_next) begin
        low_next_nonzero[r] = |act_next.act[r];
      end else if (l2_next) begin
        low_next_nonzero[r]  = hidden_next_low_nonzero[r];
        high_next_nonzero[r] = hidden_next_high_nonzero[r];
      end
    end
  end

  always_comb begin
    read_next = '0;
    if (tag_next.valid) begin
      read_next.word   = l1_next ? {1'b0, act_next.index} : cycle_next;
      read_next.first  = tag_next.first;
      read_next.layer2 = tag_next.layer2;
      read_next.seq    = tag_next.seq;
      for (int r = 0; r < ROWS; r++) begin
        for (int g = 0; g < GROUPS; g++) begin
          if (!tag_next.layer2) begin
            read_next.en[GROUPS*r+g] = low_next_nonzero[r];
          end else if (group_used(g, CFG.n_latent)) begin
            read_next.en[GROUPS*r+g] = (g < GROUPS / 2) ? low_next_nonzero[r]
                                                        : high_next_nonzero[r];
          end
        end
      end
    end
  end

  // Issue stage
  sae_mac_tag_t tag_d;
  logic [2:0] tag_upset;

  sae_tmr_reg #(
      .T(sae_mac_tag_t)
  ) u_tag (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (tag_next.valid || tag_d.valid),
      .d        (tag_next),
      .q        (tag_d),
      .upset    (tag_upset[0])
  );

  sae_tmr_reg #(
      .T(sae_wt_rd_t)
  ) u_read (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (tag_next.valid || tag_d.valid),
      .d        (read_next),
      .q        (wt_rd),
      .upset    (tag_upset[1])
  );

  // Bias read of the next cycle
  // Layer one reads its four words while its act beats arrive, and layer two
  // reads word 4 and 5 with its own issue.
  logic         bias_l1_next;
  sae_bias_rd_t bias_next;
  logic         bias_upset;

  assign bias_l1_next = xing_now.valid && cycle_next >= BIAS_CYCLE0 && cycle_next < BIAS_CYCLE_END;

  always_comb begin
    bias_next = '0;
    if (bias_l1_next) begin
      bias_next.en    = '1;
      bias_next.word  = 3'(cycle_next - BIAS_CYCLE0);
      bias_next.first = cycle_next == BIAS_CYCLE0;
      bias_next.seq   = xing_now.seq;
    end else if (l2_next) begin
      for (int l = 0; l < BIAS_SLICES; l++) begin
        bias_next.en[l] = BIAS_SLICES * int'(cycle_next[0]) + l < CFG.n_latent;
      end
      bias_next.word   = L2_BIAS_WORD + 3'(cycle_next[0]);
      bias_next.first  = cycle_next == L2_CYCLE0;
      bias_next.layer2 = 1'b1;
      bias_next.seq    = xing_next.seq;
    end
  end

  sae_tmr_reg #(
      .T(sae_bias_rd_t)
  ) u_bias_read (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (bias_next != '0 || bias_rd != '0),
      .d        (bias_next),
      .q        (bias_rd),
      .upset    (bias_upset)
  );

  logic l1_go;
  logic l2_go;

  assign l1_go = tag_d.valid && !tag_d.layer2;
  assign l2_go = tag_d.valid && tag_d.layer2;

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

  // Operand stage
  sae_tmr_reg #(
      .T(sae_mac_tag_t)
  ) u_issue_tag (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (tag_d.valid || issue_tag.valid),
      .d        (tag_d),
      .q        (issue_tag),
      .upset    (tag_upset[2])
  );

  logic [ROWS-1:0][ACT_W-1:0] low_q;
  logic [ROWS-1:0][ACT_W-1:0] high_q;
  logic [ROWS-1:0]            low_nonzero_q;
  logic [ROWS-1:0]            high_nonzero_q;

  // Zero flags
  logic [2*ROWS:0]            flags_d;
  logic [2*ROWS:0]            flags_q;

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

  // Next issue, issue and operand stage in flight, and bias reads
  assign busy = tag_next.valid || tag_d.valid || issue_tag.valid || bias_next != '0 ||
                bias_rd != '0;
  assign upset = |tag_upset || bias_upset;

`ifndef SYNTHESIS
  // Layer one never reaches the layer-two cycles
  a_no_overlap :
  assert property (@(posedge clk) disable iff (!rst_n) !(l1_next && l2_next));

  // Layer-two bias reads come with the layer-two issue
  a_bias_with_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
    bias_rd.layer2 == (tag_d.valid && tag_d.layer2));

  // The read registered a cycle early matches the act beat it serves
  a_read_matches_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    l1_go |-> act_beat.valid && act_beat.encode && act_beat.seq == tag_d.seq
              && act_beat.first == tag_d.first
              && {1'b0, act_beat.index} == wt_rd.word);

  for (genvar r = 0; r < ROWS; r++) begin : g_read_check
    a_read_low :
    assert property (@(posedge clk) disable iff (!rst_n)
      tag_d.valid |-> wt_rd.en[GROUPS*r] == operands_d.low_nonzero[r]);
  end
`endif

endmodule
