// One weight bank: 32 weight slices of ten words and 8 bias slices of six.
// Each slice is a register file with one read and one write port. Writers
// are ranked init, array write-back, maintenance. The swap state keeps the
// array and the maintenance pipeline on different banks, so the last two
// never meet on one slice (checked below). The word gates of every slice hang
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

    logic                   rd_en;
    logic      [ADDR_W-1:0] rd_addr;
    logic                   wr_en;
    logic      [ADDR_W-1:0] wr_addr;
    codeword_t              wr_data;
    logic      [ADDR_W-1:0] array_word;
    logic      [ADDR_W-1:0] wb_word;

    assign maint_rd_hit[s]  = maint_rd_en && (maint_rd_slice == slice_t'(s));
    assign maint_wr_hit[s]  = maint_wr_en && (maint_wr_slice == slice_t'(s));
    assign maint_wr_pick[s] = maint_wr_sel && (maint_wr_slice == slice_t'(s));

    if (s < WT_SLICES) begin : g_weight
      assign array_word = array_wt_word;
      assign wb_word    = array_wb_wt_word;
    end else begin : g_bias
      assign array_word = array_bias_word;
      assign wb_word    = array_wb_bias_word;
    end

    // Read port. The address is picked by the array's read enable, which
    // follows the registered read request of the encoder. The maintenance
    // grant depends on the encoder clock enable of this cycle and is too late
    // to steer the address of every file.
    assign rd_en = array_rd_en[s] || maint_rd_hit[s];
    assign rd_addr = array_rd_en[s] ? array_word : ADDR_W'(maint_rd_word);

    assign slice_rd_en[s] = rd_en;

    // Write port. Address and data stay at zero outside the slice's write
    // cycles, so the word flops do not see the traffic of other slices. The
    // maintenance source is picked before its kill is known, so its address
    // and data can also appear in a killed cycle, with wr_en low.
    logic init_hit;

    assign init_hit = init_en && int'(init_word) < WORDS;

    always_comb begin
      wr_addr = '0;
      wr_data = '0;
      if (init_en) begin
        wr_addr = init_hit ? ADDR_W'(init_word) : '0;
      end else if (array_wb_en[s]) begin
        wr_addr = wb_word;
        wr_data = array_wb_data[s];
      end else if (maint_wr_pick[s]) begin
        wr_addr = ADDR_W'(maint_wr_word);
        wr_data = maint_wr_data;
      end
    end

    // Init excludes the other writers
    assign wr_en = init_hit || array_wb_en[s] || maint_wr_hit[s];

    assign slice_wr_en[s] = wr_en;

    sae_regfile #(
        .WORDS      (WORDS),
        .WIDTH      (CODE_W),
        .WRITE_CLOCK(1'b1)
    ) u_regfile (
        .clk    (read_clk),
        .wr_clk (write_clk),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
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
