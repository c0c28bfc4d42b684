// One weight bank: 32 weight slices of ten words and 8 bias slices of six.
// Each slice is a register file with one read and one write port. Writers
// are ranked init, array write-back, maintenance. The swap state keeps the
// array and the maintenance pipeline on different banks, so the last two
// never meet on one slice (checked in each slice). The word gates of every slice hang
// below one write gate of the bank, which is open only in cycles that write it,
// and the read registers below one read gate in the same way. The write decode
// with its branches of the shared write buses is a part of its own
// (sae_weight_bank_decode), and so is the pick of the maintenance read word
// (sae_weight_maint_pick).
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
    input  logic      maint_rd_en,
    input  slice_t    maint_rd_slice,
    input  word_t     maint_rd_word,
    input  slice_t    maint_rd_pick,
    output codeword_t maint_rd_data,
    input  logic      maint_wr_en,
    input  logic      maint_wr_sel,
    input  slice_t    maint_wr_slice,
    input  word_t     maint_wr_word,
    input  codeword_t maint_wr_data,

    // Read words of all slices, for the array port
    output codeword_t [SLICES-1:0] rd_data
);

  logic      [       SLICES-1:0] maint_rd_hit;
  logic      [       SLICES-1:0] maint_wr_hit;
  logic      [       SLICES-1:0] array_wr_en;
  logic      [       SLICES-1:0] array_wr_sel;
  logic      [       SLICES-1:0] maint_wr_pick;
  word_t     [READ_BRANCHES-1:0] branch_array_rd_word;
  word_t     [READ_BRANCHES-1:0] branch_maint_rd_word;
  word_t     [     BRANCHES-1:0] branch_array_wr_word;
  word_t     [     BRANCHES-1:0] branch_maint_wr_word;
  codeword_t [     BRANCHES-1:0] branch_maint_wr_data;
  logic                          write_clk;
  logic                          read_en;
  logic                          read_clk;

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

  // Write decode and the write branches
  sae_weight_bank_decode u_decode (
      .init_en             (init_en),
      .init_word           (init_word),
      .array_wb_en         (array_wb_en),
      .array_wb_wt_word    (array_wb_wt_word),
      .array_wb_bias_word  (array_wb_bias_word),
      .maint_wr_en         (maint_wr_en),
      .maint_wr_sel        (maint_wr_sel),
      .maint_wr_slice      (maint_wr_slice),
      .maint_wr_word       (maint_wr_word),
      .maint_wr_data       (maint_wr_data),
      .array_wr_en         (array_wr_en),
      .array_wr_sel        (array_wr_sel),
      .maint_wr_hit        (maint_wr_hit),
      .maint_wr_pick       (maint_wr_pick),
      .branch_array_wr_word(branch_array_wr_word),
      .branch_maint_wr_word(branch_maint_wr_word),
      .branch_maint_wr_data(branch_maint_wr_data)
  );

  // Read decode. The read side stays here rather than in the decode part,
  // because the array read enables arrive late through the capture logic and
  // a part of its own on that path would leave no room in the port budgets.
  for (genvar s = 0; s < SLICES; s++) begin : g_read_decode
    assign maint_rd_hit[s] = maint_rd_en && (maint_rd_slice == slice_t'(s));
  end

  // Read branch buses, in pairs because their gates wait for the array read
  // enables. A slice takes the maintenance read word whenever the array does
  // not read it, so that bus is cleared only while both slices of the pair
  // read for the array.
  for (genvar g = 0; g < READ_BRANCHES; g++) begin : g_read_branch
    localparam int unsigned FIRST = g * READ_BRANCH_SLICES;

    logic  array_read;
    logic  array_read_all;
    word_t array_word;

    if (FIRST < WT_SLICES) begin : g_weight
      assign array_word = array_wt_word;
    end else begin : g_bias
      assign array_word = word_t'(array_bias_word);
    end

    assign array_read              = array_rd_en[FIRST+:READ_BRANCH_SLICES] != '0;
    assign array_read_all          = &array_rd_en[FIRST+:READ_BRANCH_SLICES];
    assign branch_array_rd_word[g] = array_read ? array_word : '0;
    assign branch_maint_rd_word[g] = array_read_all ? '0 : maint_rd_word;
  end

  // Slices
  for (genvar s = 0; s < SLICES; s++) begin : g_slice
    localparam int unsigned WORDS = slice_words(s);
    localparam int unsigned ADDR_W = $clog2(WORDS);
    localparam int unsigned BRANCH = s / BRANCH_SLICES;
    localparam int unsigned READ_BRANCH = s / READ_BRANCH_SLICES;

    sae_weight_bank_slice #(
        .WORDS(WORDS)
    ) u_slice (
        .read_gclk    (read_clk),
        .write_gclk   (write_clk),
        .rst_n        (rst_n),
        .array_rd_en  (array_rd_en[s]),
        .array_rd_word(ADDR_W'(branch_array_rd_word[READ_BRANCH])),
        .maint_rd_en  (maint_rd_hit[s]),
        .maint_rd_word(ADDR_W'(branch_maint_rd_word[READ_BRANCH])),
        .array_wr_en  (array_wr_en[s]),
        .array_wr_sel (array_wr_sel[s]),
        .array_wr_word(ADDR_W'(branch_array_wr_word[BRANCH])),
        .array_wr_data(array_wb_data[s]),
        .maint_wr_en  (maint_wr_hit[s]),
        .maint_wr_sel (maint_wr_pick[s]),
        .maint_wr_word(ADDR_W'(branch_maint_wr_word[BRANCH])),
        .maint_wr_data(branch_maint_wr_data[BRANCH]),
        .rd_data      (rd_data[s])
    );
  end

  // Read word of the maintenance pipeline. The pipeline selects the slice
  // with its registered read stage, a cycle after the read enable.
  sae_weight_maint_pick u_maint_pick (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_data(rd_data),
      .slice  (maint_rd_pick),
      .picked (maint_rd_data)
  );

`ifndef SYNTHESIS
  logic [SLICES-1:0] slice_rd_en;
  logic [SLICES-1:0] slice_wr_en;

  assign slice_rd_en = array_rd_en | maint_rd_hit;
  assign slice_wr_en = array_wr_en | maint_wr_hit;

  a_init_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
    init_en |-> array_rd_en == '0 && array_wb_en == '0 && !maint_rd_en && !maint_wr_en);
  a_tree_word :
  assert property (@(posedge clk) disable iff (!rst_n) slice_wr_en != '0 |-> write_en);
  a_tree_read :
  assert property (@(posedge clk) disable iff (!rst_n) slice_rd_en != '0 |-> read_en);
`endif

endmodule
