// One slice of a weight bank: its register file with the read address and
// write source choice. The bank folds the init engine into the array side
// and clears every shared word and data bus outside the cycles in which one
// of its slices can take it, so the choice here is a plain two-way pick.
module sae_weight_bank_slice
  import sae_pkg::*;
  import sae_weight_pkg::*;
#(
    parameter  int unsigned WORDS  = WT_WORDS,
    localparam int unsigned ADDR_W = $clog2(WORDS)
) (
    input logic read_gclk,
    input logic write_gclk,
    input logic rst_n,

    // Reads
    input logic              array_rd_en,
    input logic [ADDR_W-1:0] array_rd_word,
    input logic              maint_rd_en,
    input logic [ADDR_W-1:0] maint_rd_word,

    // Init or array write-back
    input logic                   array_wr_en,
    input logic                   array_wr_sel,
    input logic      [ADDR_W-1:0] array_wr_word,
    input codeword_t              array_wr_data,

    // Maintenance writes
    input logic                   maint_wr_en,
    input logic                   maint_wr_sel,
    input logic      [ADDR_W-1:0] maint_wr_word,
    input codeword_t              maint_wr_data,

    output codeword_t rd_data
);

  logic                   rd_en;
  logic      [ADDR_W-1:0] rd_addr;
  logic                   wr_en;
  logic      [ADDR_W-1:0] wr_addr;
  codeword_t              wr_data;

  // Read port
  assign rd_en   = array_rd_en || maint_rd_en;
  assign rd_addr = array_rd_en ? array_rd_word : maint_rd_word;

  // Write port. The address follows the array side whenever it writes, which
  // includes init. The data selects are low during init, so init writes zero.
  assign wr_en   = array_wr_en || maint_wr_en;

  always_comb begin
    wr_addr = '0;
    wr_data = '0;
    if (array_wr_en) begin
      wr_addr = array_wr_word;
    end else if (maint_wr_sel) begin
      wr_addr = maint_wr_word;
    end
    if (array_wr_sel) begin
      wr_data = array_wr_data;
    end else if (maint_wr_sel) begin
      wr_data = maint_wr_data;
    end
  end

  sae_regfile #(
      .WORDS      (WORDS),
      .WIDTH      (CODE_W),
      .WRITE_CLOCK(1'b1)
  ) u_regfile (
      .clk    (read_gclk),
      .wr_clk (write_gclk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

`ifndef SYNTHESIS
  // A clash opens the slice's gate, so the gated clocks see every one
  a_rd_port :
  assert property (@(posedge read_gclk) disable iff (!rst_n) !(array_rd_en && maint_rd_en));
  a_wr_port :
  assert property (@(posedge write_gclk) disable iff (!rst_n) !(array_wr_en && maint_wr_en));
`endif

endmodule
