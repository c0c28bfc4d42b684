// Background scrubber. It asks for one word when the pacing counter has a
// scrub due and walks the shadow bank, and both banks in turn while the array
// is quiet. No scrub is asked for while a swap drains. The request does not
// wait for array_quiet, which comes late in the cycle, as it only chooses the
// bank of the address.
module sae_weight_scrubber
  import sae_pkg::*;
  import sae_weight_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic           [2:0] rst_tmr_n,
    input  logic                 due,
    input  logic                 init_done,
    input  logic                 active_bank,
    input  logic                 draining,
    input  logic                 array_quiet,
    output logic                 req_valid,
    output sae_word_addr_t       req_addr,
    input  logic                 req_grant,
    output logic                 upset
);

  typedef struct packed {
    logic   second;  // the active bank's turn at this address
    slice_t slice;
    word_t  word;
  } pointer_t;

  pointer_t pointer;
  pointer_t pointer_next;
  logic     both;
  logic     last_word;

  assign both = !draining && array_quiet;
  assign last_word = (int'(pointer.slice) < WT_SLICES) ? (int'(pointer.word) == WT_WORDS - 1) :
                                                         (int'(pointer.word) == BIAS_WORDS - 1);

  assign req_valid = init_done && due && !draining;
  assign req_addr.bank = (both && pointer.second) ? active_bank : !active_bank;
  assign req_addr.slice = pointer.slice;
  assign req_addr.word = pointer.word;

  // Next address
  always_comb begin
    pointer_next = pointer;
    if (both && !pointer.second) begin
      pointer_next.second = 1'b1;
    end else begin
      pointer_next.second = 1'b0;
      if (last_word) begin
        pointer_next.word  = '0;
        pointer_next.slice = (int'(pointer.slice) == SLICES - 1) ? '0 : pointer.slice + 1'b1;
      end else begin
        pointer_next.word = pointer.word + 1'b1;
      end
    end
  end

  sae_tmr_reg #(
      .T    (pointer_t),
      .RESET(pointer_t'(0))
  ) u_pointer (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (req_grant),
      .d        (pointer_next),
      .q        (pointer),
      .upset    (upset)
  );

`ifndef SYNTHESIS
  a_grant_valid :
  assert property (@(posedge clk) disable iff (!rst_n) req_grant |-> req_valid);
  a_slice_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(pointer.slice) < SLICES);
`endif

endmodule
