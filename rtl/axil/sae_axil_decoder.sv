// Ordered-response AXI4-Lite target for the register children. Addresses are
// decoded on acceptance, and each direction keeps its own order queue, so
// answers return in acceptance order and an address outside every region (or
// with an upper bit set) gets DECERR in its place. AW and W meet in one
// holding register each before the pair enters the write queue. All state,
// payloads included, is triplicated.
module sae_axil_decoder #(
    parameter sae_pkg::sae_cfg_t CFG      = sae_pkg::SAE_CFG_DEFAULT,
    parameter type               rd_req_t = sae_pkg::sae_rd_req_t,
    parameter type               rd_rsp_t = sae_pkg::sae_rd_rsp_t,
    parameter type               wr_req_t = sae_pkg::sae_wr_req_t,
    parameter type               wr_rsp_t = sae_pkg::sae_wr_rsp_t
) (
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] rst_tmr_n,

    input  logic        s_axi_awvalid,
    output logic        s_axi_awready,
    input  logic [31:0] s_axi_awaddr,
    input  logic [ 2:0] s_axi_awprot,
    input  logic        s_axi_wvalid,
    output logic        s_axi_wready,
    input  logic [31:0] s_axi_wdata,
    input  logic [ 3:0] s_axi_wstrb,
    output logic        s_axi_bvalid,
    input  logic        s_axi_bready,
    output logic [ 1:0] s_axi_bresp,
    input  logic        s_axi_arvalid,
    output logic        s_axi_arready,
    input  logic [31:0] s_axi_araddr,
    input  logic [ 2:0] s_axi_arprot,
    output logic        s_axi_rvalid,
    input  logic        s_axi_rready,
    output logic [31:0] s_axi_rdata,
    output logic [ 1:0] s_axi_rresp,

    output logic    [sae_pkg::N_CHILDREN-1:0] child_rd_req_valid,
    input  logic    [sae_pkg::N_CHILDREN-1:0] child_rd_req_ready,
    output rd_req_t                           child_rd_req,
    input  logic    [sae_pkg::N_CHILDREN-1:0] child_rd_rsp_valid,
    output logic    [sae_pkg::N_CHILDREN-1:0] child_rd_rsp_ready,
    input  rd_rsp_t                           child_rd_rsp      [sae_pkg::N_CHILDREN],

    output logic    [sae_pkg::N_CHILDREN-1:0] child_wr_req_valid,
    input  logic    [sae_pkg::N_CHILDREN-1:0] child_wr_req_ready,
    output wr_req_t                           child_wr_req,
    input  logic    [sae_pkg::N_CHILDREN-1:0] child_wr_rsp_valid,
    output logic    [sae_pkg::N_CHILDREN-1:0] child_wr_rsp_ready,
    input  wr_rsp_t                           child_wr_rsp      [sae_pkg::N_CHILDREN],

    output logic upset
);

  import sae_pkg::*;

  localparam int unsigned ADDR_W = 32;

  function automatic rd_rsp_t read_error();
    rd_rsp_t rsp;
    rsp      = '0;
    rsp.resp = RESP_DECERR;
    return rsp;
  endfunction

  function automatic wr_rsp_t write_error();
    wr_rsp_t rsp;
    rsp      = '0;
    rsp.resp = RESP_DECERR;
    return rsp;
  endfunction

  localparam rd_rsp_t RD_ERROR = read_error();
  localparam wr_rsp_t WR_ERROR = write_error();

  typedef logic [$bits(NO_CHILD)-1:0] dest_t;

  // Child of a full address, NO_CHILD for any upper bit
  function automatic dest_t route(logic [ADDR_W-1:0] addr);
    if (addr[ADDR_W-1:CSR_ADDR_W] != '0) return NO_CHILD;
    return csr_decode(addr[CSR_ADDR_W-1:0]);
  endfunction

  typedef struct packed {
    logic      full;
    dest_t     dest;
    csr_addr_t addr;
  } aw_hold_t;

  typedef struct packed {
    logic                    full;
    csr_data_t               data;
    logic [CSR_DATA_W/8-1:0] strb;
  } w_hold_t;

  aw_hold_t aw_hold;
  aw_hold_t aw_next;
  w_hold_t  w_hold;
  w_hold_t  w_next;
  logic     aw_upset;
  logic     w_upset;
  logic     rd_upset;
  logic     wr_upset;

  logic     aw_accept;
  logic     w_accept;
  logic     pair_valid;
  logic     pair_ready;
  logic     pair_fire;
  dest_t    ar_dest;

  rd_req_t  rd_in;
  wr_req_t  wr_in;
  rd_rsp_t  rd_out;
  wr_rsp_t  wr_out;

  // Read queue
  assign ar_dest = route(s_axi_araddr);

  always_comb begin
    rd_in      = '0;
    rd_in.addr = s_axi_araddr[CSR_ADDR_W-1:0];
  end

  sae_axil_queue #(
      .CFG    (CFG),
      .req_t  (rd_req_t),
      .rsp_t  (rd_rsp_t),
      .ERR_RSP(RD_ERROR)
  ) u_rd_queue (
      .clk            (clk),
      .rst_n          (rst_n),
      .rst_tmr_n      (rst_tmr_n),
      .in_valid       (s_axi_arvalid),
      .in_ready       (s_axi_arready),
      .in_dest        (ar_dest),
      .in_req         (rd_in),
      .child_req_valid(child_rd_req_valid),
      .child_req_ready(child_rd_req_ready),
      .child_req      (child_rd_req),
      .child_rsp_valid(child_rd_rsp_valid),
      .child_rsp_ready(child_rd_rsp_ready),
      .child_rsp      (child_rd_rsp),
      .out_valid      (s_axi_rvalid),
      .out_ready      (s_axi_rready),
      .out_rsp        (rd_out),
      .upset          (rd_upset)
  );

  assign s_axi_rdata   = rd_out.data;
  assign s_axi_rresp   = rd_out.resp;

  // Write holding registers
  assign s_axi_awready = pair_ready && !aw_hold.full;
  assign s_axi_wready  = pair_ready && !w_hold.full;
  assign aw_accept     = s_axi_awvalid && s_axi_awready;
  assign w_accept      = s_axi_wvalid && s_axi_wready;
  assign pair_valid    = aw_hold.full && w_hold.full;
  assign pair_fire     = pair_valid && pair_ready;

  always_comb begin
    aw_next = aw_hold;
    if (pair_fire) aw_next.full = 1'b0;
    if (aw_accept) begin
      aw_next.full = 1'b1;
      aw_next.dest = route(s_axi_awaddr);
      aw_next.addr = s_axi_awaddr[CSR_ADDR_W-1:0];
    end

    w_next = w_hold;
    if (pair_fire) w_next.full = 1'b0;
    if (w_accept) begin
      w_next.full = 1'b1;
      w_next.data = s_axi_wdata;
      w_next.strb = s_axi_wstrb;
    end
  end

  sae_tmr_reg #(
      .T    (aw_hold_t),
      .RESET('0)
  ) u_aw_hold (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (aw_accept || pair_fire),
      .d        (aw_next),
      .q        (aw_hold),
      .upset    (aw_upset)
  );

  sae_tmr_reg #(
      .T    (w_hold_t),
      .RESET('0)
  ) u_w_hold (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (w_accept || pair_fire),
      .d        (w_next),
      .q        (w_hold),
      .upset    (w_upset)
  );

  // Write queue
  always_comb begin
    wr_in      = '0;
    wr_in.addr = aw_hold.addr;
    wr_in.data = w_hold.data;
    wr_in.strb = w_hold.strb;
  end

  sae_axil_queue #(
      .CFG    (CFG),
      .req_t  (wr_req_t),
      .rsp_t  (wr_rsp_t),
      .ERR_RSP(WR_ERROR)
  ) u_wr_queue (
      .clk            (clk),
      .rst_n          (rst_n),
      .rst_tmr_n      (rst_tmr_n),
      .in_valid       (pair_valid),
      .in_ready       (pair_ready),
      .in_dest        (aw_hold.dest),
      .in_req         (wr_in),
      .child_req_valid(child_wr_req_valid),
      .child_req_ready(child_wr_req_ready),
      .child_req      (child_wr_req),
      .child_rsp_valid(child_wr_rsp_valid),
      .child_rsp_ready(child_wr_rsp_ready),
      .child_rsp      (child_wr_rsp),
      .out_valid      (s_axi_bvalid),
      .out_ready      (s_axi_bready),
      .out_rsp        (wr_out),
      .upset          (wr_upset)
  );

  assign s_axi_bresp = wr_out.resp;

  assign upset = aw_upset || w_upset || rd_upset || wr_upset;

  // The protection bits carry nothing for a register target
  logic unused_prot;
  assign unused_prot = ^{s_axi_awprot, s_axi_arprot};

`ifndef SYNTHESIS
  // Upstream handshakes
  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_rvalid && !s_axi_rready |=>
      s_axi_rvalid && $stable(
      s_axi_rdata
  ) && $stable(
      s_axi_rresp
  ));
  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(
      s_axi_bresp
  ));
  a_aw_hold_once :
  assert property (@(posedge clk) disable iff (!rst_n) aw_hold.full |-> !s_axi_awready);
  a_w_hold_once :
  assert property (@(posedge clk) disable iff (!rst_n) w_hold.full |-> !s_axi_wready);
  a_ready_in_reset :
  assert property (@(posedge clk)
    !rst_n |-> !s_axi_awready && !s_axi_wready && !s_axi_arready &&
               child_rd_rsp_ready == '0 && child_wr_rsp_ready == '0);
`endif

endmodule
