// Ordering and DECERR assertions of the slow-control decoder, bound into every instance
module sae_axil_checker #(
    parameter sae_pkg::sae_cfg_t CFG      = sae_pkg::SAE_CFG_DEFAULT,
    parameter type               rd_req_t = sae_pkg::sae_rd_req_t,
    parameter type               rd_rsp_t = sae_pkg::sae_rd_rsp_t,
    parameter type               wr_req_t = sae_pkg::sae_wr_req_t,
    parameter type               wr_rsp_t = sae_pkg::sae_wr_rsp_t
) (
    input logic clk,
    input logic rst_n,

    input logic        s_axi_awvalid,
    input logic        s_axi_awready,
    input logic [31:0] s_axi_awaddr,
    input logic        s_axi_wvalid,
    input logic        s_axi_wready,
    input logic [31:0] s_axi_wdata,
    input logic [ 3:0] s_axi_wstrb,
    input logic        s_axi_bvalid,
    input logic        s_axi_bready,
    input logic [ 1:0] s_axi_bresp,
    input logic        s_axi_arvalid,
    input logic        s_axi_arready,
    input logic [31:0] s_axi_araddr,
    input logic        s_axi_rvalid,
    input logic        s_axi_rready,
    input logic [31:0] s_axi_rdata,
    input logic [ 1:0] s_axi_rresp,

    input logic    [sae_pkg::N_CHILDREN-1:0] child_rd_req_valid,
    input logic    [sae_pkg::N_CHILDREN-1:0] child_rd_req_ready,
    input rd_req_t                           child_rd_req,
    input logic    [sae_pkg::N_CHILDREN-1:0] child_rd_rsp_valid,
    input logic    [sae_pkg::N_CHILDREN-1:0] child_rd_rsp_ready,
    input rd_rsp_t                           child_rd_rsp      [sae_pkg::N_CHILDREN],

    input logic    [sae_pkg::N_CHILDREN-1:0] child_wr_req_valid,
    input logic    [sae_pkg::N_CHILDREN-1:0] child_wr_req_ready,
    input wr_req_t                           child_wr_req,
    input logic    [sae_pkg::N_CHILDREN-1:0] child_wr_rsp_valid,
    input logic    [sae_pkg::N_CHILDREN-1:0] child_wr_rsp_ready,
    input wr_rsp_t                           child_wr_rsp      [sae_pkg::N_CHILDREN]
);

  import sae_pkg::*;

  localparam int unsigned DEPTH = CFG.queue_depth;

  // Tags run two bits wider than the queue, so a wrapped tag can never alias
  // an entry that is still outstanding
  localparam int unsigned TAG_W  = $clog2(DEPTH + 1) + 2;
  localparam int unsigned N_TAGS = 2 ** TAG_W;

  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [$bits(NO_CHILD)-1:0] dest_t;

  typedef struct packed {
    dest_t       dest;
    logic [15:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
    logic        sent;
    logic        got;
    logic [31:0] rsp_data;
    logic [1:0]  rsp_resp;
  } entry_t;

  function automatic dest_t route(logic [31:0] addr);
    if (addr[31:16] != '0) return NO_CHILD;
    return csr_decode(addr[15:0]);
  endfunction

  function automatic logic mapped(dest_t dest);
    return int'(dest) < N_CHILDREN;
  endfunction

  // Handshakes
  logic                  ar_fire;
  logic                  aw_fire;
  logic                  w_fire;
  logic                  r_fire;
  logic                  b_fire;
  logic [N_CHILDREN-1:0] rd_req_fire;
  logic [N_CHILDREN-1:0] rd_rsp_fire;
  logic [N_CHILDREN-1:0] wr_req_fire;
  logic [N_CHILDREN-1:0] wr_rsp_fire;

  assign ar_fire     = s_axi_arvalid && s_axi_arready;
  assign aw_fire     = s_axi_awvalid && s_axi_awready;
  assign w_fire      = s_axi_wvalid && s_axi_wready;
  assign r_fire      = s_axi_rvalid && s_axi_rready;
  assign b_fire      = s_axi_bvalid && s_axi_bready;
  assign rd_req_fire = child_rd_req_valid & child_rd_req_ready;
  assign rd_rsp_fire = child_rd_rsp_valid & child_rd_rsp_ready;
  assign wr_req_fire = child_wr_req_valid & child_wr_req_ready;
  assign wr_rsp_fire = child_wr_rsp_valid & child_wr_rsp_ready;

  // Write pairs as the master sees them
  logic        aw_wait;
  logic [31:0] aw_wait_addr;
  logic        w_wait;
  logic [31:0] w_wait_data;
  logic [3:0]  w_wait_strb;
  logic        pair_done;
  logic [31:0] pair_addr;
  logic [31:0] pair_data;
  logic [3:0]  pair_strb;

  assign pair_done = (aw_fire && (w_fire || w_wait)) || (w_fire && aw_wait);
  assign pair_addr = aw_wait ? aw_wait_addr : s_axi_awaddr;
  assign pair_data = w_wait ? w_wait_data : s_axi_wdata;
  assign pair_strb = w_wait ? w_wait_strb : s_axi_wstrb;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_wait      <= 1'b0;
      aw_wait_addr <= '0;
      w_wait       <= 1'b0;
      w_wait_data  <= '0;
      w_wait_strb  <= '0;
    end else if (pair_done) begin
      aw_wait <= 1'b0;
      w_wait  <= 1'b0;
    end else begin
      if (aw_fire) begin
        aw_wait      <= 1'b1;
        aw_wait_addr <= s_axi_awaddr;
      end
      if (w_fire) begin
        w_wait      <= 1'b1;
        w_wait_data <= s_axi_wdata;
        w_wait_strb <= s_axi_wstrb;
      end
    end
  end

  // Entries and tags. Each accepted request takes the next tag of its
  // direction. A child port event belongs to the oldest entry of that child
  // still waiting for it, and an upstream response to the entry at the answer
  // tag.
  entry_t rd_entry     [N_TAGS];
  entry_t wr_entry     [N_TAGS];
  tag_t   rd_accept_tag;
  tag_t   rd_answer_tag;
  tag_t   wr_accept_tag;
  tag_t   wr_answer_tag;
  tag_t   rd_outstanding;
  tag_t   wr_outstanding;

  assign rd_outstanding = rd_accept_tag - rd_answer_tag;
  assign wr_outstanding = wr_accept_tag - wr_answer_tag;

  // Oldest entry of each child waiting to be sent, and waiting for its answer
  logic [N_CHILDREN-1:0] rd_send_found;
  tag_t                  rd_send_tag   [N_CHILDREN];
  logic [N_CHILDREN-1:0] rd_answer_found;
  tag_t                  rd_answer_at  [N_CHILDREN];
  logic [N_CHILDREN-1:0] wr_send_found;
  tag_t                  wr_send_tag   [N_CHILDREN];
  logic [N_CHILDREN-1:0] wr_answer_found;
  tag_t                  wr_answer_at  [N_CHILDREN];

  always_comb begin
    tag_t tag;
    tag = '0;
    for (int c = 0; c < N_CHILDREN; c++) begin
      rd_send_found[c]   = 1'b0;
      rd_send_tag[c]     = '0;
      rd_answer_found[c] = 1'b0;
      rd_answer_at[c]    = '0;
      wr_send_found[c]   = 1'b0;
      wr_send_tag[c]     = '0;
      wr_answer_found[c] = 1'b0;
      wr_answer_at[c]    = '0;
      for (int k = N_TAGS - 1; k >= 0; k--) begin
        if (tag_t'(k) < rd_outstanding) begin
          tag = rd_answer_tag + tag_t'(k);
          if (rd_entry[tag].dest == dest_t'(c) && !rd_entry[tag].sent) begin
            rd_send_found[c] = 1'b1;
            rd_send_tag[c]   = tag;
          end
          if (rd_entry[tag].dest == dest_t'(c) && rd_entry[tag].sent && !rd_entry[tag].got) begin
            rd_answer_found[c] = 1'b1;
            rd_answer_at[c]    = tag;
          end
        end
        if (tag_t'(k) < wr_outstanding) begin
          tag = wr_answer_tag + tag_t'(k);
          if (wr_entry[tag].dest == dest_t'(c) && !wr_entry[tag].sent) begin
            wr_send_found[c] = 1'b1;
            wr_send_tag[c]   = tag;
          end
          if (wr_entry[tag].dest == dest_t'(c) && wr_entry[tag].sent && !wr_entry[tag].got) begin
            wr_answer_found[c] = 1'b1;
            wr_answer_at[c]    = tag;
          end
        end
      end
    end
  end

  // Tracking
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_accept_tag <= '0;
      rd_answer_tag <= '0;
      wr_accept_tag <= '0;
      wr_answer_tag <= '0;
      for (int t = 0; t < N_TAGS; t++) begin
        rd_entry[t] <= '0;
        wr_entry[t] <= '0;
      end
    end else begin
      for (int c = 0; c < N_CHILDREN; c++) begin
        if (rd_req_fire[c] && rd_send_found[c]) rd_entry[rd_send_tag[c]].sent <= 1'b1;
        if (rd_rsp_fire[c] && rd_answer_found[c]) begin
          rd_entry[rd_answer_at[c]].got      <= 1'b1;
          rd_entry[rd_answer_at[c]].rsp_data <= child_rd_rsp[c].data;
          rd_entry[rd_answer_at[c]].rsp_resp <= child_rd_rsp[c].resp;
        end
        if (wr_req_fire[c] && wr_send_found[c]) wr_entry[wr_send_tag[c]].sent <= 1'b1;
        if (wr_rsp_fire[c] && wr_answer_found[c]) begin
          wr_entry[wr_answer_at[c]].got      <= 1'b1;
          wr_entry[wr_answer_at[c]].rsp_resp <= child_wr_rsp[c].resp;
        end
      end

      if (ar_fire) begin
        rd_entry[rd_accept_tag]      <= '0;
        rd_entry[rd_accept_tag].dest <= route(s_axi_araddr);
        rd_entry[rd_accept_tag].addr <= s_axi_araddr[15:0];
        rd_accept_tag                <= rd_accept_tag + 1'b1;
      end
      if (r_fire) rd_answer_tag <= rd_answer_tag + 1'b1;

      if (pair_done) begin
        wr_entry[wr_accept_tag]      <= '0;
        wr_entry[wr_accept_tag].dest <= route(pair_addr);
        wr_entry[wr_accept_tag].addr <= pair_addr[15:0];
        wr_entry[wr_accept_tag].data <= pair_data;
        wr_entry[wr_accept_tag].strb <= pair_strb;
        wr_accept_tag                <= wr_accept_tag + 1'b1;
      end
      if (b_fire) wr_answer_tag <= wr_answer_tag + 1'b1;
    end
  end

  // Entry at the head of each direction
  entry_t rd_head;
  entry_t wr_head;

  assign rd_head = rd_entry[rd_answer_tag];
  assign wr_head = wr_entry[wr_answer_tag];

  // verilog_format: off
  // Queue occupancy
  a_ar_ready_depth: assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_arready == (rd_outstanding != tag_t'(DEPTH)));
  a_wr_depth: assert property (@(posedge clk) disable iff (!rst_n)
    wr_outstanding <= tag_t'(DEPTH));
  a_aw_single: assert property (@(posedge clk) disable iff (!rst_n)
    aw_fire |-> !aw_wait);
  a_w_single: assert property (@(posedge clk) disable iff (!rst_n)
    w_fire |-> !w_wait);

  // Children see only requests that were accepted for them, in order
  a_rd_req_owned: assert property (@(posedge clk) disable iff (!rst_n)
    (rd_req_fire & ~rd_send_found) == '0);
  a_wr_req_owned: assert property (@(posedge clk) disable iff (!rst_n)
    (wr_req_fire & ~wr_send_found) == '0);
  a_rd_rsp_owned: assert property (@(posedge clk) disable iff (!rst_n)
    (rd_rsp_fire & ~rd_answer_found) == '0);
  a_wr_rsp_owned: assert property (@(posedge clk) disable iff (!rst_n)
    (wr_rsp_fire & ~wr_answer_found) == '0);

  for (genvar c = 0; c < N_CHILDREN; c++) begin : g_child
    a_rd_req_payload: assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_fire[c] && rd_send_found[c] |->
        child_rd_req.addr == rd_entry[rd_send_tag[c]].addr);
    a_wr_req_payload: assert property (@(posedge clk) disable iff (!rst_n)
      wr_req_fire[c] && wr_send_found[c] |->
        child_wr_req.addr == wr_entry[wr_send_tag[c]].addr &&
        child_wr_req.data == wr_entry[wr_send_tag[c]].data &&
        child_wr_req.strb == wr_entry[wr_send_tag[c]].strb);
  end

  // Responses in acceptance order, none without a request
  a_r_outstanding: assert property (@(posedge clk) disable iff (!rst_n)
    r_fire |-> rd_outstanding != '0);
  a_b_outstanding: assert property (@(posedge clk) disable iff (!rst_n)
    b_fire |-> wr_outstanding != '0);
  a_r_order: assert property (@(posedge clk) disable iff (!rst_n)
    r_fire && mapped(rd_head.dest) |->
      rd_head.got && s_axi_rdata == rd_head.rsp_data && s_axi_rresp == rd_head.rsp_resp);
  a_b_order: assert property (@(posedge clk) disable iff (!rst_n)
    b_fire && mapped(wr_head.dest) |-> wr_head.got && s_axi_bresp == wr_head.rsp_resp);

  // DECERR in the place of a request without a child
  a_r_decerr: assert property (@(posedge clk) disable iff (!rst_n)
    r_fire && !mapped(rd_head.dest) |->
      !rd_head.sent && s_axi_rresp == RESP_DECERR && s_axi_rdata == '0);
  a_b_decerr: assert property (@(posedge clk) disable iff (!rst_n)
    b_fire && !mapped(wr_head.dest) |-> !wr_head.sent && s_axi_bresp == RESP_DECERR);
  // verilog_format: on

endmodule

bind sae_axil_decoder sae_axil_checker #(
    .CFG     (CFG),
    .rd_req_t(rd_req_t),
    .rd_rsp_t(rd_rsp_t),
    .wr_req_t(wr_req_t),
    .wr_rsp_t(wr_rsp_t)
) u_checker (
    .*
);
