// Ordered-response queue of one slow-control direction. Accepted requests wait
// in a ring with their decoded child, leave for their child one at a time in
// order, and their answers are collected from the ring head only, so a later
// and faster child cannot overtake an older request. Requests without a child
// are answered locally with the error response in their place.
module sae_axil_queue #(
    parameter sae_pkg::sae_cfg_t CFG     = sae_pkg::SAE_CFG_DEFAULT,
    parameter type               req_t   = sae_pkg::sae_rd_req_t,
    parameter type               rsp_t   = sae_pkg::sae_rd_rsp_t,
    parameter rsp_t              ERR_RSP = rsp_t'(0)
) (
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] rst_tmr_n,

    input  logic                                in_valid,
    output logic                                in_ready,
    input  logic [$bits(sae_pkg::NO_CHILD)-1:0] in_dest,
    input  req_t                                in_req,

    output logic [sae_pkg::N_CHILDREN-1:0] child_req_valid,
    input  logic [sae_pkg::N_CHILDREN-1:0] child_req_ready,
    output req_t                           child_req,
    input  logic [sae_pkg::N_CHILDREN-1:0] child_rsp_valid,
    output logic [sae_pkg::N_CHILDREN-1:0] child_rsp_ready,
    input  rsp_t                           child_rsp      [sae_pkg::N_CHILDREN],

    output logic out_valid,
    input  logic out_ready,
    output rsp_t out_rsp,

    output logic upset
);

  import sae_pkg::*;

  localparam int unsigned DEPTH = CFG.queue_depth;
  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);

  localparam logic [PTR_W-1:0] LAST_SLOT = PTR_W'(DEPTH - 1);
  localparam logic [CNT_W-1:0] FULL = CNT_W'(DEPTH);

  typedef logic [$bits(NO_CHILD)-1:0] dest_t;
  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [CNT_W-1:0] cnt_t;

  typedef struct packed {
    dest_t dest;
    req_t  req;
  } entry_t;

  // Control state: write, dispatch and head pointers, and three counts.
  // pending counts entries not yet dispatched, issued counts entries sent to
  // their child (or local) whose answer has not reached the output register,
  // and outstanding counts every request not yet answered upstream.
  typedef struct packed {
    ptr_t tail;
    ptr_t dispatch;
    ptr_t head;
    cnt_t pending;
    cnt_t issued;
    cnt_t outstanding;
  } ctrl_t;

  typedef struct packed {
    logic valid;
    rsp_t rsp;
  } out_t;

  ctrl_t              ctrl;
  ctrl_t              ctrl_next;
  entry_t             slot           [DEPTH];
  logic   [DEPTH-1:0] slot_we;
  logic   [DEPTH-1:0] slot_upset;
  out_t               out_q;
  out_t               out_next;
  logic               out_we;
  logic               ctrl_upset;
  logic               out_upset;

  entry_t             send;
  dest_t              head_dest;
  logic               send_local;
  logic               head_local;
  logic               accept;
  logic               send_valid;
  logic               send_fire;
  logic               head_issued;
  logic               head_answer;
  logic               out_free;
  logic               load;
  logic               retire;
  logic               send_ready;
  logic               head_rsp_valid;
  rsp_t               head_rsp;

  function automatic ptr_t bump(ptr_t ptr);
    return (ptr == LAST_SLOT) ? '0 : ptr + 1'b1;
  endfunction

  function automatic ptr_t advance(ptr_t ptr, cnt_t steps);
    ptr_t moved;
    moved = ptr;
    for (int k = 0; k < DEPTH; k++) begin
      if (cnt_t'(k) < steps) moved = bump(moved);
    end
    return moved;
  endfunction

  // Accept
  assign in_ready = rst_n && (ctrl.outstanding != FULL);
  assign accept   = in_valid && in_ready;

  // Ring slots
  for (genvar i = 0; i < DEPTH; i++) begin : g_slot
    assign slot_we[i] = accept && (ctrl.tail == ptr_t'(i));

    sae_tmr_reg #(
        .T    (entry_t),
        .RESET('0)
    ) u_slot (
        .clk      (clk),
        .rst_tmr_n(rst_tmr_n),
        .we       (slot_we[i]),
        .d        ({in_dest, in_req}),
        .q        (slot[i]),
        .upset    (slot_upset[i])
    );
  end

  // Dispatch
  assign send       = slot[ctrl.dispatch];
  assign send_local = send.dest >= dest_t'(N_CHILDREN);
  assign send_valid = ctrl.pending != '0;

  always_comb begin
    send_ready = 1'b0;
    for (int c = 0; c < N_CHILDREN; c++) begin
      child_req_valid[c] = send_valid && (send.dest == dest_t'(c));
      if (send.dest == dest_t'(c)) send_ready = child_req_ready[c];
    end
  end

  assign child_req = send.req;
  assign send_fire = send_valid && (send_local || send_ready);

  // Collect. The master's READY reaches the head child in the same cycle, so
  // an answer can pass the output register every cycle.
  assign head_dest   = slot[ctrl.head].dest;
  assign head_local  = head_dest >= dest_t'(N_CHILDREN);
  assign head_issued = ctrl.issued != '0;
  assign out_free    = !out_q.valid || out_ready;

  always_comb begin
    head_rsp_valid = 1'b0;
    head_rsp       = ERR_RSP;
    for (int c = 0; c < N_CHILDREN; c++) begin
      child_rsp_ready[c] = rst_n && head_issued && (head_dest == dest_t'(c)) && out_free;
      if (head_dest == dest_t'(c)) begin
        head_rsp_valid = child_rsp_valid[c];
        head_rsp       = child_rsp[c];
      end
    end
  end

  assign head_answer = head_local || head_rsp_valid;
  assign load        = head_issued && head_answer && out_free;
  assign retire      = out_q.valid && out_ready;

  // Pointers and counts
  always_comb begin
    ctrl_next = ctrl;

    if (accept) ctrl_next.tail = bump(ctrl.tail);
    if (send_fire) ctrl_next.dispatch = bump(ctrl.dispatch);
    if (load) ctrl_next.head = bump(ctrl.head);

    ctrl_next.pending     = ctrl.pending + cnt_t'(accept) - cnt_t'(send_fire);
    ctrl_next.issued      = ctrl.issued + cnt_t'(send_fire) - cnt_t'(load);
    ctrl_next.outstanding = ctrl.outstanding + cnt_t'(accept) - cnt_t'(retire);
  end

  sae_tmr_reg #(
      .T    (ctrl_t),
      .RESET('0)
  ) u_ctrl (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (accept || send_fire || load || retire),
      .d        (ctrl_next),
      .q        (ctrl),
      .upset    (ctrl_upset)
  );

  // Response register
  always_comb begin
    out_next = out_q;
    if (retire) out_next.valid = 1'b0;
    if (load) begin
      out_next.valid = 1'b1;
      out_next.rsp   = head_local ? ERR_RSP : head_rsp;
    end
  end

  assign out_we = load || retire;

  sae_tmr_reg #(
      .T    (out_t),
      .RESET('0)
  ) u_out (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (out_we),
      .d        (out_next),
      .q        (out_q),
      .upset    (out_upset)
  );

  assign out_valid = out_q.valid;
  assign out_rsp   = out_q.rsp;
  assign upset     = ctrl_upset || out_upset || (|slot_upset);

`ifndef SYNTHESIS
  // Occupancy
  a_count_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(ctrl.outstanding) == 32'(ctrl.pending) + 32'(ctrl.issued) + 32'(out_q.valid));
  a_count_max :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(ctrl.outstanding) <= DEPTH);
  a_ring_order :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl.tail == advance(
      ctrl.dispatch, ctrl.pending
  ));
  a_dispatch_order :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl.dispatch == advance(
      ctrl.head, ctrl.issued
  ));

  // Handshakes
  a_req_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(child_req_valid));
  a_rsp_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(child_rsp_ready));
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    (child_req_valid & ~child_req_ready) != '0 |=>
      $stable(
      child_req_valid
  ) && $stable(
      child_req
  ));
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready |=> out_valid && $stable(
      out_rsp
  ));
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !in_ready && child_rsp_ready == '0);
`endif

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      assert (32'(ctrl.outstanding) == 32'(ctrl.pending) + 32'(ctrl.issued) + 32'(out_q.valid));
      assert (32'(ctrl.outstanding) <= DEPTH);
      assert (ctrl.tail == advance(ctrl.dispatch, ctrl.pending));
      assert (ctrl.dispatch == advance(ctrl.head, ctrl.issued));
      assert ((child_req_valid & (child_req_valid - 1'b1)) == '0);
      assert ((child_rsp_ready & (child_rsp_ready - 1'b1)) == '0);
    end else begin
      assert (!in_ready && child_rsp_ready == '0);
    end
  end

  always @(posedge clk) begin
    if (rst_n && $past(rst_n)) begin
      if ($past((child_req_valid & ~child_req_ready) != '0))
        assert (child_req_valid == $past(child_req_valid) && child_req == $past(child_req));
      if ($past(out_valid && !out_ready)) assert (out_valid && out_rsp == $past(out_rsp));
    end
  end
`endif

endmodule
