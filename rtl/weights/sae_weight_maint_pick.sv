// Read word of the maintenance pipeline in one weight bank: picks the word of
// one slice from the read words of all slices of the bank. It sits next to
// the slices, so that the pipeline takes one codeword per bank rather than
// the words of every slice. Purely combinational. The select is the voted
// slice of the pipeline's read stage, so that no plain register holds it.
//
// The pick is a balanced tree of two-way picks, one level per select bit,
// least significant bit at the slices. Leaves past the last slice read as a
// zero word. The clock and reset serve the assertions only.
module sae_weight_maint_pick
  import sae_pkg::*;
  import sae_weight_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  codeword_t [SLICES-1:0] rd_data,
    input  slice_t                 slice,
    output codeword_t              picked
);

  localparam int unsigned LEAVES = 2 ** SLICE_W;

  always_comb begin
    codeword_t [LEAVES-1:0] node;

    node = '0;
    node[SLICES-1:0] = rd_data;

    // At level l the nodes 2n and 2n+1 differ in select bit l only, and node
    // n takes the one that the select names. After the last level node 0
    // holds the word of the selected slice.
    for (int l = 0; l < SLICE_W; l++) begin
      for (int n = 0; n < (LEAVES >> (l + 1)); n++) begin
        node[n] = slice[l] ? node[2*n+1] : node[2*n];
      end
    end

    picked = node[0];
  end

`ifndef SYNTHESIS
  // The pipeline only issues on mapped slices, and its read stage keeps the
  // slice of its last operation, so the select is always in range
  a_slice_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(slice) < SLICES);
  a_picked_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(slice) < SLICES |-> picked == rd_data[slice]);
`endif

endmodule
