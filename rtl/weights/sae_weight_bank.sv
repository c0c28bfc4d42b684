// One weight bank: 32 weight slices of ten words and 8 bias slices of six.
// Each slice is a register file with one read and one write port. Writers
// are ranked init, array write-back, maintenance. The swap state keeps the
// array and the maintenance pipeline on different banks, so the last two
// never meet on one slice (checked in each slice). The word gates of every slice hang
// below one write gate of the bank, which is open only in cycles that write it,
// and the read registers below one read gate in the same way.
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

  // Shared buses reach the slices in branches of eight, each through its own
  // gate. Synthesis does not buffer a net that runs straight into kept
  // modules, and a gate that no other branch shares is neither merged nor
  // removed. Each gate clears its bus only where no slice of the branch can
  // use it, so every file sees the same address and data as from the bus.
  // The read words go out in pairs instead, because their gates wait for the
  // array read enables, which come late from the capture logic.
  localparam int unsigned BRANCH_SLICES = 8;
  localparam int unsigned BRANCHES = SLICES / BRANCH_SLICES;
  localparam int unsigned READ_BRANCH_SLICES = 2;
  localparam int unsigned READ_BRANCHES = SLICES / READ_BRANCH_SLICES;

  logic      [       SLICES-1:0] maint_rd_hit;
  logic      [       SLICES-1:0] maint_wr_hit;
  logic      [       SLICES-1:0] array_wr_en;
  logic      [       SLICES-1:0] array_wr_sel;
  logic      [       SLICES-1:0] maint_wr_pick;
  logic      [       SLICES-1:0] slice_wr_en;
  logic      [       SLICES-1:0] slice_rd_en;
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

  // Slice decode. Init excludes the other writers and is folded into the
  // array side, which writes zero data during init.
  for (genvar s = 0; s < SLICES; s++) begin : g_decode
    localparam int unsigned WORDS = slice_words(s);

    logic init_hit;

    assign init_hit         = init_en && int'(init_word) < WORDS;
    assign maint_rd_hit[s]  = maint_rd_en && (maint_rd_slice == slice_t'(s));
    assign maint_wr_hit[s]  = maint_wr_en && (maint_wr_slice == slice_t'(s));
    assign maint_wr_pick[s] = !init_en && maint_wr_sel && (maint_wr_slice == slice_t'(s));
    assign array_wr_en[s]   = init_hit || array_wb_en[s];
    assign array_wr_sel[s]  = !init_en && array_wb_en[s];

    assign slice_rd_en[s]   = array_rd_en[s] || maint_rd_hit[s];
    assign slice_wr_en[s]   = array_wr_en[s] || maint_wr_hit[s];
  end

  // Read branch buses. A slice takes the maintenance read word whenever the
  // array does not read it, so that bus is cleared only while both slices of
  // the pair read for the array.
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

`ifndef SYNTHESIS
  a_init_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
    init_en |-> array_rd_en == '0 && array_wb_en == '0 && !maint_rd_en && !maint_wr_en);
  a_tree_word :
  assert property (@(posedge clk) disable iff (!rst_n) slice_wr_en != '0 |-> write_en);
  a_tree_read :
  assert property (@(posedge clk) disable iff (!rst_n) slice_rd_en != '0 |-> read_en);
`endif

endmodule
