// Port selection of one bank slice, with the writers ranked init, array
// write-back, maintenance. Addresses are full word indices, and a bias slice
// uses their low bits.
module sae_weight_slice_select
  import sae_pkg::*;
  import sae_weight_pkg::*;
(
    // Init engine
    input logic  init_en,
    input logic  init_hit,
    input word_t init_word,

    // Array reads and write-backs
    input logic      array_rd_en,
    input word_t     array_word,
    input logic      array_wb_en,
    input word_t     array_wb_word,
    input codeword_t array_wb_data,

    // Maintenance pipeline
    input logic      maint_rd_hit,
    input word_t     maint_rd_word,
    input logic      maint_wr_hit,
    input logic      maint_wr_pick,
    input word_t     maint_wr_word,
    input codeword_t maint_wr_data,

    output logic      rd_en,
    output word_t     rd_addr,
    output logic      wr_en,
    output word_t     wr_addr,
    output codeword_t wr_data
);

  // Read port. The address is picked by the array's read enable, which
  // follows the registered read request of the encoder. The maintenance
  // grant depends on the encoder clock enable of this cycle and is too late
  // to steer the address of every file.
  assign rd_en   = array_rd_en || maint_rd_hit;
  assign rd_addr = array_rd_en ? array_word : maint_rd_word;

  // Write port. Address and data stay at zero outside the slice's write
  // cycles, so the word flops do not see the traffic of other slices. The
  // maintenance source is picked before its kill is known, so its address
  // and data can also appear in a killed cycle, with wr_en low.
  always_comb begin
    wr_addr = '0;
    wr_data = '0;
    if (init_en) begin
      wr_addr = init_hit ? init_word : '0;
    end else if (array_wb_en) begin
      wr_addr = array_wb_word;
      wr_data = array_wb_data;
    end else if (maint_wr_pick) begin
      wr_addr = maint_wr_word;
      wr_data = maint_wr_data;
    end
  end

  // Init excludes the other writers
  assign wr_en = init_hit || array_wb_en || maint_wr_hit;

endmodule
