// Flop-based register file with one write and one read port. Every word sits
// behind its own clock gate and is clocked only when written. Reads are
// registered behind a gate on rd_en, so a file that is not read draws no clock,
// its output holds the last word read and its read mux holds the last address.
// With WRITE_CLOCK set, the word gates hang below the caller's write gate on
// wr_clk instead of the read clock.
module sae_regfile #(
    parameter  int unsigned WORDS       = 16,
    parameter  int unsigned WIDTH       = 72,
    parameter  bit          WRITE_CLOCK = 1'b0,
    localparam int unsigned ADDR_W      = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input  logic              clk,
    input  logic              wr_clk = 1'b0,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data
);

  logic [WIDTH-1:0] mem             [WORDS];
  logic [WORDS-1:0] word_clk;
  logic             word_parent_clk;

  if (WRITE_CLOCK) begin : g_write_clock
    assign word_parent_clk = wr_clk;
  end else begin : g_read_clock
    assign word_parent_clk = clk;

    logic unused_wr_clk;
    assign unused_wr_clk = wr_clk;
  end

  for (genvar i = 0; i < WORDS; i++) begin : g_word
    logic word_en;

    assign word_en = wr_en && (wr_addr == ADDR_W'(i));

    sae_clock_gate u_gate (
        .clk (word_parent_clk),
        .en  (word_en),
        .gclk(word_clk[i])
    );

    logic [WIDTH-1:0] word_q;

    always_ff @(posedge word_clk[i]) begin
      word_q <= wr_data;
    end

    assign mem[i] = word_q;
  end

  logic              rd_clk;
  logic [ADDR_W-1:0] rd_addr_q;
  logic [ADDR_W-1:0] rd_index;

  sae_clock_gate u_gate_rd_data (
      .clk (clk),
      .en  (rd_en),
      .gclk(rd_clk)
  );

  // Read data
  always_ff @(posedge rd_clk) begin
    rd_data   <= mem[rd_index];
    rd_addr_q <= rd_addr;
  end

  // The mux keeps the last address while idle, so it does not follow a
  // read address that belongs to another file
  assign rd_index = rd_en ? rd_addr : rd_addr_q;

`ifndef SYNTHESIS
  a_wr_addr :
  assert property (@(posedge clk) wr_en |-> int'(wr_addr) < WORDS);
  a_rd_addr :
  assert property (@(posedge clk) rd_en |-> int'(rd_addr) < WORDS);
  a_rd_hold :
  assert property (@(posedge clk) !rd_en |=> $stable(rd_data));
`endif

endmodule
