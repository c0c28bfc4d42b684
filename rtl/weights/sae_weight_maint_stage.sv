// One stage of the maintenance pipeline, with triplicated valid, address and payload
module sae_weight_maint_stage #(
    parameter type addr_t    = logic,
    parameter type payload_t = logic
) (
    input logic       clk,
    input logic [2:0] rst_tmr_n,

    input logic     in_valid,
    input addr_t    in_addr,
    input payload_t in_payload,
    input logic     payload_new,

    output logic     valid,
    output addr_t    addr,
    output payload_t payload,
    output logic     upset
);

  logic [2:0] upsets;

  // The valid bit alone is cleared after an operation
  sae_tmr_reg #(
      .T    (logic),
      .RESET(1'b0)
  ) u_valid (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (in_valid || valid),
      .d        (in_valid),
      .q        (valid),
      .upset    (upsets[0])
  );

  sae_tmr_reg #(
      .T    (addr_t),
      .RESET(addr_t'(0))
  ) u_addr (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (in_valid),
      .d        (in_addr),
      .q        (addr),
      .upset    (upsets[1])
  );

  // The caller decides when the payload differs, so that the issue stage can
  // compare per requester and leave only a select behind its late grant.
  // payload_new must imply in_valid.
  sae_tmr_reg #(
      .T    (payload_t),
      .RESET(payload_t'(0))
  ) u_payload (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (payload_new),
      .d        (in_payload),
      .q        (payload),
      .upset    (upsets[2])
  );

  assign upset = |upsets;

`ifndef SYNTHESIS
  a_payload_with_valid :
  assert property (@(posedge clk) disable iff (rst_tmr_n != 3'b111) payload_new |-> in_valid);
`endif

endmodule
