// Clears both banks after reset, one word of every slice per cycle
module sae_weight_init
  import sae_pkg::*;
  import sae_weight_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic  [2:0] rst_tmr_n,
    output logic        init_en,
    output word_t       init_word,
    output logic        init_done,
    output logic        upset
);

  word_t count;

  sae_tmr_reg #(
      .T    (word_t),
      .RESET(word_t'(0))
  ) u_count (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (init_en),
      .d        (count + 1'b1),
      .q        (count),
      .upset    (upset)
  );

  assign init_en   = int'(count) < WT_WORDS;
  assign init_word = count;
  assign init_done = !init_en;

`ifndef SYNTHESIS
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) <= WT_WORDS);
`endif

endmodule
