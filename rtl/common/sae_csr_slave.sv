// Slow-control child port of a simple register file. It turns the child's
// request and response channels into one-cycle register accesses and holds
// one response per direction, so answers leave in acceptance order. The
// response flags and payloads are triplicated.
module sae_csr_slave #(
    parameter type rd_req_t = sae_pkg::sae_rd_req_t,
    parameter type rd_rsp_t = sae_pkg::sae_rd_rsp_t,
    parameter type wr_req_t = sae_pkg::sae_wr_req_t,
    parameter type wr_rsp_t = sae_pkg::sae_wr_rsp_t
) (
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] rst_tmr_n,

    input  logic    rd_req_valid,
    output logic    rd_req_ready,
    input  rd_req_t rd_req,
    output logic    rd_rsp_valid,
    input  logic    rd_rsp_ready,
    output rd_rsp_t rd_rsp,

    input  logic    wr_req_valid,
    output logic    wr_req_ready,
    input  wr_req_t wr_req,
    output logic    wr_rsp_valid,
    input  logic    wr_rsp_ready,
    output wr_rsp_t wr_rsp,

    output logic               reg_rd_en,
    output sae_pkg::csr_addr_t reg_rd_addr,
    input  sae_pkg::csr_data_t reg_rd_data,
    input  sae_pkg::sae_resp_e reg_rd_resp,

    output logic                     reg_wr_en,
    output sae_pkg::csr_addr_t       reg_wr_addr,
    output sae_pkg::csr_data_t       reg_wr_data,
    output logic               [3:0] reg_wr_strb,
    input  sae_pkg::sae_resp_e       reg_wr_resp,

    output logic upset
);

  logic    rd_pending;
  logic    wr_pending;
  logic    rd_pending_next;
  logic    wr_pending_next;
  logic    rd_upset;
  logic    wr_upset;
  logic    rd_hold_upset;
  logic    wr_hold_upset;
  rd_rsp_t rd_hold;
  wr_rsp_t wr_hold;
  rd_rsp_t rd_capture;
  wr_rsp_t wr_capture;

  // Accept
  assign rd_req_ready = rst_n && (!rd_pending || rd_rsp_ready);
  assign wr_req_ready = rst_n && (!wr_pending || wr_rsp_ready);

  assign reg_rd_en = rd_req_valid && rd_req_ready;
  assign reg_rd_addr = rd_req.addr;

  assign reg_wr_en = wr_req_valid && wr_req_ready;
  assign reg_wr_addr = wr_req.addr;
  assign reg_wr_data = wr_req.data;
  assign reg_wr_strb = wr_req.strb;

  // Pending flags
  always_comb begin
    rd_pending_next = rd_pending;
    if (rd_pending && rd_rsp_ready) rd_pending_next = 1'b0;
    if (reg_rd_en) rd_pending_next = 1'b1;

    wr_pending_next = wr_pending;
    if (wr_pending && wr_rsp_ready) wr_pending_next = 1'b0;
    if (reg_wr_en) wr_pending_next = 1'b1;
  end

  sae_tmr_reg #(
      .T    (logic),
      .RESET(1'b0)
  ) u_rd_pending (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (1'b1),
      .d        (rd_pending_next),
      .q        (rd_pending),
      .upset    (rd_upset)
  );

  sae_tmr_reg #(
      .T    (logic),
      .RESET(1'b0)
  ) u_wr_pending (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (1'b1),
      .d        (wr_pending_next),
      .q        (wr_pending),
      .upset    (wr_upset)
  );

  // Response payloads
  always_comb begin
    rd_capture      = '0;
    rd_capture.data = reg_rd_data;
    rd_capture.resp = reg_rd_resp;
    wr_capture      = '0;
    wr_capture.resp = reg_wr_resp;
  end

  // A response can wait here for many cycles behind a stalled master, so the
  // payloads are triplicated like the flags and not only the valid bits.
  sae_tmr_reg #(
      .T    (rd_rsp_t),
      .RESET('0)
  ) u_rd_hold (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (reg_rd_en),
      .d        (rd_capture),
      .q        (rd_hold),
      .upset    (rd_hold_upset)
  );

  sae_tmr_reg #(
      .T    (wr_rsp_t),
      .RESET('0)
  ) u_wr_hold (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (reg_wr_en),
      .d        (wr_capture),
      .q        (wr_hold),
      .upset    (wr_hold_upset)
  );

  assign rd_rsp_valid = rd_pending;
  assign rd_rsp       = rd_hold;
  assign wr_rsp_valid = wr_pending;
  assign wr_rsp       = wr_hold;
  assign upset        = rd_upset || wr_upset || rd_hold_upset || wr_hold_upset;

`ifndef SYNTHESIS
  a_rd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_rsp_valid && !rd_rsp_ready |=> rd_rsp_valid && $stable(
      rd_rsp
  ));
  a_wr_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_rsp_valid && !wr_rsp_ready |=> wr_rsp_valid && $stable(
      wr_rsp
  ));
`endif

endmodule
