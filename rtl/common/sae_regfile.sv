// Flop-based register file with one write and one read port. Every word sits
// behind its own clock gate and is clocked only when written. Reads are
// registered and the output holds its value on cycles without a read.
module sae_regfile #(
  parameter int unsigned WORDS  = 16,
  parameter int unsigned WIDTH  = 72,
  localparam int unsigned ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1
) (
  input  logic              clk,
  input  logic              wr_en,
  input  logic [ADDR_W-1:0] wr_addr,
  input  logic [WIDTH-1:0]  wr_data,
  input  logic              rd_en,
  input  logic [ADDR_W-1:0] rd_addr,
  output logic [WIDTH-1:0]  rd_data
);

  logic [WIDTH-1:0] mem [WORDS];
  logic [WORDS-1:0] word_clk;

  for (genvar i = 0; i < WORDS; i++) begin : g_word
    logic word_en;

    assign word_en = wr_en && (wr_addr == ADDR_W'(i));

    sae_clock_gate u_gate (
      .clk  (clk),
      .en   (word_en),
      .gclk (word_clk[i])
    );

    logic [WIDTH-1:0] word_q;

    always_ff @(posedge word_clk[i]) begin
      word_q <= wr_data;
    end

    assign mem[i] = word_q;
  end

  always_ff @(posedge clk) begin
    if (rd_en) rd_data <= mem[rd_addr];
  end

`ifndef SYNTHESIS
  a_wr_addr: assert property (@(posedge clk) wr_en |-> int'(wr_addr) < WORDS);
  a_rd_addr: assert property (@(posedge clk) rd_en |-> int'(rd_addr) < WORDS);
`endif

endmodule
