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

  typedef struct packed {
    logic  running;
    word_t count;
  } progress_t;

  localparam progress_t PROGRESS_RESET = '{running: 1'b1, count: '0};

  progress_t progress;
  progress_t progress_next;

  // The running bit is kept in a flop because init_en feeds the root gate and
  // every write port of the banks, and a compare on the count would sit in
  // front of both.
  assign progress_next.count   = progress.count + 1'b1;
  assign progress_next.running = int'(progress.count) < WT_WORDS - 1;

  sae_tmr_reg #(
      .T    (progress_t),
      .RESET(PROGRESS_RESET)
  ) u_count (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (init_en),
      .d        (progress_next),
      .q        (progress),
      .upset    (upset)
  );

  assign init_en   = progress.running;
  assign init_word = progress.count;
  assign init_done = !progress.running;

`ifndef SYNTHESIS
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(progress.count) <= WT_WORDS);
  a_running :
  assert property (@(posedge clk) disable iff (!rst_n)
    progress.running == (int'(progress.count) < WT_WORDS));
`endif

endmodule
