// Order queue of the weight store's slow-control child, used once for reads and
// once for writes. Requests enter at the tail and leave from the head, and the
// owner moves each entry through its states and picks the entries to serve. Pointers and entries, response
// payloads included, are triplicated.
module sae_weight_csr_queue #(
    parameter  int unsigned DEPTH   = 4,
    parameter  type         entry_t = logic,
    localparam int unsigned INDEX_W = 2
) (
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] rst_tmr_n,

    input  logic                 accept,
    input  entry_t               accept_entry,
    input  logic                 pop,
    input  logic   [  DEPTH-1:0] update_en,
    input  entry_t [  DEPTH-1:0] entry_update,
    output entry_t [  DEPTH-1:0] entry,
    output logic   [  DEPTH-1:0] valid,
    output logic   [INDEX_W-1:0] head,
    output logic                 room,
    output logic                 empty,
    output logic                 upset
);

  localparam int unsigned COUNT_W = 3;

  typedef logic [INDEX_W-1:0] index_t;

  typedef struct packed {
    index_t             head;
    index_t             tail;
    logic [COUNT_W-1:0] count;
    logic [DEPTH-1:0]   valid;
  } ring_t;

  ring_t              ring;
  ring_t              ring_next;
  logic               ring_upset;
  entry_t [DEPTH-1:0] entry_next;
  logic   [DEPTH-1:0] entry_we;
  logic   [DEPTH-1:0] entry_upset;

  function automatic index_t advance(index_t index);
    return (int'(index) == DEPTH - 1) ? '0 : index + 1'b1;
  endfunction

  assign head  = ring.head;
  assign valid = ring.valid;
  assign room  = int'(ring.count) < DEPTH;
  assign empty = ring.count == '0;

  // Ring
  always_comb begin
    ring_next = ring;
    if (pop) begin
      ring_next.valid[ring.head] = 1'b0;
      ring_next.head             = advance(ring.head);
    end
    if (accept) begin
      ring_next.valid[ring.tail] = 1'b1;
      ring_next.tail             = advance(ring.tail);
    end
    ring_next.count = ring.count + COUNT_W'(accept) - COUNT_W'(pop);
  end

  sae_tmr_reg #(
      .T    (ring_t),
      .RESET(ring_t'(0))
  ) u_ring (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (accept || pop),
      .d        (ring_next),
      .q        (ring),
      .upset    (ring_upset)
  );

  // Entries. The owner names the entries whose update may differ from them,
  // from early state, because a compare of the update would put the late
  // inputs behind it on the entry's clock gate.
  for (genvar i = 0; i < DEPTH; i++) begin : g_entry
    logic filled;

    assign filled        = accept && ring.tail == index_t'(i);
    assign entry_next[i] = filled ? accept_entry : entry_update[i];
    assign entry_we[i]   = filled || update_en[i];

    sae_tmr_reg #(
        .T    (entry_t),
        .RESET(entry_t'(0))
    ) u_entry (
        .clk      (clk),
        .rst_tmr_n(rst_tmr_n),
        .we       (entry_we[i]),
        .d        (entry_next[i]),
        .q        (entry[i]),
        .upset    (entry_upset[i])
    );
  end

  assign upset = ring_upset || (|entry_upset);

`ifndef SYNTHESIS
  a_depth :
  assert property (@(posedge clk) DEPTH >= 1 && DEPTH <= 4);
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(ring.count) <= DEPTH);
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> room);
  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> ring.valid[ring.head]);
  for (genvar i = 0; i < DEPTH; i++) begin : g_check
    a_update_named :
    assert property (@(posedge clk) disable iff (!rst_n)
      !entry_we[i] |-> entry_update[i] == entry[i]);
  end
`endif

endmodule
