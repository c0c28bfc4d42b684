// Write decode of one weight bank. Each slice gets its own write enables and
// write choice, and the shared write words and data go out to the slices in
// branches of eight, each through a gate of its own.
//
// Synthesis does not buffer a net that runs straight from one driver into
// kept modules, and a gate that no other branch shares is neither merged nor
// removed. Each gate clears its bus only where no slice of the branch can
// use it, so every file sees the same address and data as from the bus.
module sae_weight_bank_decode
  import sae_pkg::*;
  import sae_weight_pkg::*;
(
    // Init engine
    input logic  init_en,
    input word_t init_word,

    // Array write-backs
    input logic       [SLICES-1:0] array_wb_en,
    input word_t                   array_wb_wt_word,
    input bias_word_t              array_wb_bias_word,

    // Maintenance writes
    input logic      maint_wr_en,
    input logic      maint_wr_sel,
    input slice_t    maint_wr_slice,
    input word_t     maint_wr_word,
    input codeword_t maint_wr_data,

    // Per slice
    output logic [SLICES-1:0] array_wr_en,
    output logic [SLICES-1:0] array_wr_sel,
    output logic [SLICES-1:0] maint_wr_hit,
    output logic [SLICES-1:0] maint_wr_pick,

    // Per branch
    output word_t     [BRANCHES-1:0] branch_array_wr_word,
    output word_t     [BRANCHES-1:0] branch_maint_wr_word,
    output codeword_t [BRANCHES-1:0] branch_maint_wr_data
);

  // Slice decode. Init excludes the other writers and is folded into the
  // array side, which writes zero data during init.
  for (genvar s = 0; s < SLICES; s++) begin : g_decode
    localparam int unsigned WORDS = slice_words(s);

    logic init_hit;

    assign init_hit         = init_en && int'(init_word) < WORDS;
    assign maint_wr_hit[s]  = maint_wr_en && (maint_wr_slice == slice_t'(s));
    assign maint_wr_pick[s] = !init_en && maint_wr_sel && (maint_wr_slice == slice_t'(s));
    assign array_wr_en[s]   = init_hit || array_wb_en[s];
    assign array_wr_sel[s]  = !init_en && array_wb_en[s];
  end

  // Write branch buses
  for (genvar g = 0; g < BRANCHES; g++) begin : g_branch
    localparam int unsigned FIRST = g * BRANCH_SLICES;
    localparam int unsigned WORDS = slice_words(FIRST);

    logic  init_hit;
    logic  array_write;
    logic  maint_write;
    word_t wb_word;

    if (FIRST < WT_SLICES) begin : g_weight
      assign wb_word = array_wb_wt_word;
    end else begin : g_bias
      assign wb_word = word_t'(array_wb_bias_word);
    end

    assign init_hit                = init_en && int'(init_word) < WORDS;
    assign array_write             = array_wr_sel[FIRST+:BRANCH_SLICES] != '0;
    assign maint_write             = maint_wr_pick[FIRST+:BRANCH_SLICES] != '0;

    assign branch_array_wr_word[g] = init_hit ? init_word : array_write ? wb_word : '0;
    assign branch_maint_wr_word[g] = maint_write ? maint_wr_word : '0;
    assign branch_maint_wr_data[g] = maint_write ? maint_wr_data : '0;
  end

endmodule
