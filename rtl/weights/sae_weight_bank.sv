// One weight bank: 32 weight slices of ten words and 8 bias slices of six.
// Each slice is a register file with one read and one write port, fed by its
// own select part. The swap state keeps the array and the maintenance
// pipeline on different banks, so the two never meet on one slice (checked
// below). The word gates of every slice hang below one write gate of the
// bank, which is open only in cycles that write it, and the read registers
// below one read gate in the same way.
module sae_weight_bank
  import sae_pkg::*;
  import sae_weight_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic write_en,

    // Init engine
    input logic  init_en,
    input word_t init_word,

    // Array reads and write-backs
    input logic       [SLICES-1:0] array_rd_en,
    input word_t                   array_wt_word,
    input bias_word_t              array_bias_word,
    input logic       [SLICES-1:0] array_wb_en,
    input word_t                   array_wb_wt_word,
    input bias_word_t              array_wb_bias_word,
    input codeword_t  [SLICES-1:0] array_wb_data,

    // Maintenance pipeline
    input logic      maint_rd_en,
    input slice_t    maint_rd_slice,
    input word_t     maint_rd_word,
    input logic      maint_wr_en,
    input logic      maint_wr_sel,
    input slice_t    maint_wr_slice,
    input word_t     maint_wr_word,
    input codeword_t maint_wr_data,

    output codeword_t [SLICES-1:0] rd_data
);

  logic [SLICES-1:0] maint_rd_hit;
  logic [SLICES-1:0] maint_wr_hit;
  logic [SLICES-1:0] maint_wr_pick;
  logic [SLICES-1:0] slice_wr_en;
  logic [SLICES-1:0] slice_rd_en;
  logic              write_clk;
  logic              read_en;
  logic              read_clk;

  sae_clock_gate u_gate_write (
      .clk (clk),
      .en  (write_en),
      .gclk(write_clk)
  );

  assign read_en = (array_rd_en != '0) || maint_rd_en;

  sae_clock_gate u_gate_read (
      .clk (clk),
      .en  (read_en),
      .gclk(read_clk)
  );

  for (genvar s = 0; s < SLICES; s++) begin : g_slice
    localparam int unsigned WORDS = slice_words(s);
    localparam int unsigned ADDR_W = $clog2(WORDS);

    logic      rd_en;
    word_t     rd_word;
    logic      wr_en;
    word_t     wr_word;
    codeword_t wr_data;
    word_t     array_word;
    word_t     wb_word;
    logic      init_hit;

    assign maint_rd_hit[s]  = maint_rd_en && (maint_rd_slice == slice_t'(s));
    assign maint_wr_hit[s]  = maint_wr_en && (maint_wr_slice == slice_t'(s));
    assign maint_wr_pick[s] = maint_wr_sel && (maint_wr_slice == slice_t'(s));

    if (s < WT_SLICES) begin : g_weight
      assign array_word = array_wt_word;
      assign wb_word    = array_wb_wt_word;
    end else begin : g_bias
      assign array_word = word_t'(array_bias_word);
      assign wb_word    = word_t'(array_wb_bias_word);

      // Bias words need one bit less
      logic unused_word;
      assign unused_word = rd_word[WORD_W-1] ^ wr_word[WORD_W-1];
    end

    assign init_hit = init_en && int'(init_word) < WORDS;

    sae_weight_slice_select u_select (
        .init_en      (init_en),
        .init_hit     (init_hit),
        .init_word    (init_word),
        .array_rd_en  (array_rd_en[s]),
        .array_word   (array_word),
        .array_wb_en  (array_wb_en[s]),
        .array_wb_word(wb_word),
        .array_wb_data(array_wb_data[s]),
        .maint_rd_hit (maint_rd_hit[s]),
        .maint_rd_word(maint_rd_word),
        .maint_wr_hit (maint_wr_hit[s]),
        .maint_wr_pick(maint_wr_pick[s]),
        .maint_wr_word(maint_wr_word),
        .maint_wr_data(maint_wr_data),
        .rd_en        (rd_en),
        .rd_addr      (rd_word),
        .wr_en        (wr_en),
        .wr_addr      (wr_word),
        .wr_data      (wr_data)
    );

    assign slice_rd_en[s] = rd_en;
    assign slice_wr_en[s] = wr_en;

    sae_regfile #(
        .WORDS      (WORDS),
        .WIDTH      (CODE_W),
        .WRITE_CLOCK(1'b1)
    ) u_regfile (
        .clk    (read_clk),
        .wr_clk (write_clk),
        .wr_en  (wr_en),
        .wr_addr(wr_word[ADDR_W-1:0]),
        .wr_data(wr_data),
        .rd_en  (rd_en),
        .rd_addr(rd_word[ADDR_W-1:0]),
        .rd_data(rd_data[s])
    );
  end

`ifndef SYNTHESIS
  a_rd_port :
  assert property (@(posedge clk) disable iff (!rst_n) (array_rd_en & maint_rd_hit) == '0);
  a_wr_port :
  assert property (@(posedge clk) disable iff (!rst_n) (array_wb_en & maint_wr_hit) == '0);
  a_init_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
    init_en |-> array_rd_en == '0 && array_wb_en == '0 && !maint_rd_en && !maint_wr_en);
  a_tree_word :
  assert property (@(posedge clk) disable iff (!rst_n) slice_wr_en != '0 |-> write_en);
  a_tree_read :
  assert property (@(posedge clk) disable iff (!rst_n) slice_rd_en != '0 |-> read_en);
`endif

endmodule
