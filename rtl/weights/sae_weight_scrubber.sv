// Background scrubber. It asks for one word every SCRUB cycles and walks the
// shadow bank, and both banks in turn while the array is gated.
module sae_weight_scrubber
  import sae_pkg::*;
  import sae_weight_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic           [        2:0] rst_tmr_n,
    input  logic           [SCRUB_W-1:0] interval,
    input  logic                         init_done,
    input  logic                         active_bank,
    input  logic           [  BANKS-1:0] scrub_ok,
    output logic                         req_valid,
    output sae_word_addr_t               req_addr,
    input  logic                         req_grant,
    output logic                         upset
);

  typedef struct packed {
    logic [SCRUB_W-1:0] timer;
    logic               pending;
    logic               second;   // the active bank's turn at this address
    slice_t             slice;
    word_t              word;
  } scrub_t;

  scrub_t               scrub;
  scrub_t               scrub_next;
  logic   [SCRUB_W-1:0] period;
  logic                 both;
  logic                 last_word;
  logic                 expire;

  assign period = (interval == '0) ? SCRUB_W'(1) : interval;
  assign expire = scrub.timer + 1'b1 >= period;
  assign both = scrub_ok[active_bank] && scrub_ok[!active_bank];
  assign last_word = (int'(scrub.slice) < WT_SLICES) ? (int'(scrub.word) == WT_WORDS - 1) :
                                                       (int'(scrub.word) == BIAS_WORDS - 1);

  assign req_valid = init_done && scrub.pending && scrub_ok[!active_bank];
  assign req_addr.bank = (both && scrub.second) ? active_bank : !active_bank;
  assign req_addr.slice = scrub.slice;
  assign req_addr.word = scrub.word;

  always_comb begin
    scrub_next = scrub;

    // Interval timer
    scrub_next.timer = expire ? '0 : scrub.timer + 1'b1;
    scrub_next.pending = expire || (scrub.pending && !req_grant);

    // Next address
    if (req_grant) begin
      if (both && !scrub.second) begin
        scrub_next.second = 1'b1;
      end else begin
        scrub_next.second = 1'b0;
        if (last_word) begin
          scrub_next.word  = '0;
          scrub_next.slice = (int'(scrub.slice) == SLICES - 1) ? '0 : scrub.slice + 1'b1;
        end else begin
          scrub_next.word = scrub.word + 1'b1;
        end
      end
    end
  end

  sae_tmr_reg #(
      .T    (scrub_t),
      .RESET(scrub_t'(0))
  ) u_scrub (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (scrub_next != scrub),
      .d        (scrub_next),
      .q        (scrub),
      .upset    (upset)
  );

`ifndef SYNTHESIS
  a_grant_valid :
  assert property (@(posedge clk) disable iff (!rst_n) req_grant |-> req_valid);
  a_slice_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(scrub.slice) < SLICES);
`endif

endmodule
