// Work of the encoder and the weight store in the window, counted on the ports
// between the units
module sae_activity_work
  import sae_pkg::*;
  import sae_encoder_pkg::*;
(
    input logic                              clk,
    input logic                              period_last,
    input logic                              encoder_en,
    input sae_act_beat_t                     act_beat,
    input logic                              l1_go,
    input logic                              l2_go,
    input sae_operands_t                     operands,
    input logic                              array_on,
    input sae_wt_rd_t                        wt_rd,
    input sae_bias_rd_t                      bias_rd,
    input logic          [  WT_SLICES-1:0]   wt_read,
    input logic          [BIAS_SLICES-1:0]   bias_read,
    input logic          [            1:0]   maint_rd_en,
    input logic          [            1:0]   bank_write_en,
    input sae_acc_beat_t                     acc_beat,
    input sae_q_beat_t                       q_beat
);

  longint crossings;
  longint encoder_crossings;
  longint encoder_cycles;
  longint l1_issues;
  longint l1_operands;
  longint l2_issues;
  longint l2_operands;
  longint weight_requested;
  longint weight_read;
  longint bias_requested;
  longint bias_read_words;
  longint maint_reads;
  longint bank_writes;
  longint acc_beats;
  longint q_beats;

  always @(posedge clk) begin
    if (sae_activity_pkg::window) begin
      crossings += longint'(period_last);
      encoder_crossings += longint'(act_beat.valid && act_beat.encode && act_beat.first);
      encoder_cycles += longint'(encoder_en);

      if (l1_go) begin
        l1_issues++;
        l1_operands += $countones(operands.low_nonzero);
      end
      if (l2_go) begin
        l2_issues++;
        l2_operands += $countones(operands.low_nonzero) + $countones(operands.high_nonzero);
      end

      if (array_on) begin
        weight_requested += $countones(wt_rd.en);
        bias_requested += $countones(bias_rd.en);
      end
      weight_read += $countones(wt_read);
      bias_read_words += $countones(bias_read);
      maint_reads += $countones(maint_rd_en);
      bank_writes += $countones(bank_write_en);

      acc_beats += longint'(acc_beat.valid);
      q_beats += longint'(q_beat.valid);
    end
  end

  final begin
    $display("activity: work crossings %0d", crossings);
    $display("activity: work encoder_crossings %0d", encoder_crossings);
    $display("activity: work encoder_enable_cycles %0d", encoder_cycles);
    $display("activity: work layer1_issues %0d", l1_issues);
    $display("activity: work layer1_nonzero_operands %0d", l1_operands);
    $display("activity: work layer2_issues %0d", l2_issues);
    $display("activity: work layer2_nonzero_half_rows %0d", l2_operands);
    $display("activity: work weight_words_requested %0d", weight_requested);
    $display("activity: work weight_words_read %0d", weight_read);
    $display("activity: work bias_words_requested %0d", bias_requested);
    $display("activity: work bias_words_read %0d", bias_read_words);
    $display("activity: work maintenance_reads %0d", maint_reads);
    $display("activity: work bank_write_cycles %0d", bank_writes);
    $display("activity: work acc_beats %0d", acc_beats);
    $display("activity: work requant_beats %0d", q_beats);
  end

endmodule
