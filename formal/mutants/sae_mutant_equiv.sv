// Miter harness of the decoder against one of its mutants
module sae_mutant_equiv
  import sae_pkg::*;
(
  input  logic                                       clk,
  input  logic                                       rst_n,

  input  logic                                       s_axi_awvalid,
  input  logic [31:0]                                s_axi_awaddr,
  input  logic [2:0]                                 s_axi_awprot,
  input  logic                                       s_axi_wvalid,
  input  logic [31:0]                                s_axi_wdata,
  input  logic [3:0]                                 s_axi_wstrb,
  input  logic                                       s_axi_bready,
  input  logic                                       s_axi_arvalid,
  input  logic [31:0]                                s_axi_araddr,
  input  logic [2:0]                                 s_axi_arprot,
  input  logic                                       s_axi_rready,

  input  logic [N_CHILDREN-1:0]                      child_rd_req_ready,
  input  logic [N_CHILDREN-1:0]                      child_rd_rsp_valid,
  input  logic [N_CHILDREN*$bits(sae_rd_rsp_t)-1:0] child_rd_rsp,
  input  logic [N_CHILDREN-1:0]                      child_wr_req_ready,
  input  logic [N_CHILDREN-1:0]                      child_wr_rsp_valid,
  input  logic [N_CHILDREN*$bits(sae_wr_rsp_t)-1:0] child_wr_rsp
);

  logic       started = 1'b0;
  logic       miter_rst_n;
  logic [2:0] miter_rst_tmr_n;
  logic       differ;

  // Reset in the first cycle, free after it
  always_ff @(posedge clk) started <= 1'b1;

  assign miter_rst_n     = rst_n && started;
  assign miter_rst_tmr_n = {3{miter_rst_n}};

  // Same inputs to both decoders. The miter compares every output and, because
  // the task exposes them, every register of the two.
  sae_mutant_miter u_miter (
    .in_clk                (clk),
    .in_rst_n              (miter_rst_n),
    .in_rst_tmr_n          (miter_rst_tmr_n),
    .in_s_axi_awvalid      (s_axi_awvalid),
    .in_s_axi_awaddr       (s_axi_awaddr),
    .in_s_axi_awprot       (s_axi_awprot),
    .in_s_axi_wvalid       (s_axi_wvalid),
    .in_s_axi_wdata        (s_axi_wdata),
    .in_s_axi_wstrb        (s_axi_wstrb),
    .in_s_axi_bready       (s_axi_bready),
    .in_s_axi_arvalid      (s_axi_arvalid),
    .in_s_axi_araddr       (s_axi_araddr),
    .in_s_axi_arprot       (s_axi_arprot),
    .in_s_axi_rready       (s_axi_rready),
    .in_child_rd_req_ready (child_rd_req_ready),
    .in_child_rd_rsp_valid (child_rd_rsp_valid),
    .in_child_rd_rsp       (child_rd_rsp),
    .in_child_wr_req_ready (child_wr_req_ready),
    .in_child_wr_rsp_valid (child_wr_rsp_valid),
    .in_child_wr_rsp       (child_wr_rsp),
    .trigger               (differ)
  );

`ifdef FORMAL
  always_comb assert (!differ);
`endif

endmodule
