// Formal harness of the slow-control decoder at queue depth two, with free
// master and child inputs
module sae_axil_formal
  import sae_pkg::*;
(
  input  logic                  clk,

  input  logic                  s_axi_awvalid,
  input  logic [31:0]           s_axi_awaddr,
  input  logic [2:0]            s_axi_awprot,
  input  logic                  s_axi_wvalid,
  input  logic [31:0]           s_axi_wdata,
  input  logic [3:0]            s_axi_wstrb,
  input  logic                  s_axi_bready,
  input  logic                  s_axi_arvalid,
  input  logic [31:0]           s_axi_araddr,
  input  logic [2:0]            s_axi_arprot,
  input  logic                  s_axi_rready,

  input  logic [N_CHILDREN-1:0] child_rd_req_ready,
  input  logic [N_CHILDREN-1:0] child_rd_rsp_valid,
  input  sae_rd_rsp_t           child_rd_rsp       [N_CHILDREN],
  input  logic [N_CHILDREN-1:0] child_wr_req_ready,
  input  logic [N_CHILDREN-1:0] child_wr_rsp_valid,
  input  sae_wr_rsp_t           child_wr_rsp       [N_CHILDREN],

  // Chooses the request to follow, at its acceptance
  input  logic                  watch_rd,
  input  logic                  watch_wr
);

  function automatic sae_cfg_t small_cfg();
    sae_cfg_t cfg;
    cfg             = sae_build(64, 16);
    cfg.queue_depth = 2;
    return cfg;
  endfunction

  localparam sae_cfg_t    CFG   = small_cfg();
  localparam int unsigned DEPTH = CFG.queue_depth;

  // The ring walks in the strengthening blocks flip one pointer bit, so they
  // hold for this depth only
  if (DEPTH != 2) $error("the harness is written for queue depth two");

  typedef logic [2:0] count_t;

  function automatic logic [3:0] route(logic [31:0] addr);
    if (addr[31:16] != '0) return NO_CHILD;
    return csr_decode(addr[15:0]);
  endfunction

  // Reset in the first cycle only
  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started <= 1'b1;
  assign rst_n = started;

  logic                  s_axi_awready;
  logic                  s_axi_wready;
  logic                  s_axi_bvalid;
  logic [1:0]            s_axi_bresp;
  logic                  s_axi_arready;
  logic                  s_axi_rvalid;
  logic [31:0]           s_axi_rdata;
  logic [1:0]            s_axi_rresp;
  logic [N_CHILDREN-1:0] child_rd_req_valid;
  sae_rd_req_t           child_rd_req;
  logic [N_CHILDREN-1:0] child_rd_rsp_ready;
  logic [N_CHILDREN-1:0] child_wr_req_valid;
  sae_wr_req_t           child_wr_req;
  logic [N_CHILDREN-1:0] child_wr_rsp_ready;
  logic                  upset;

  sae_axil_decoder #(
    .CFG      (CFG),
    .rd_req_t (sae_rd_req_t),
    .rd_rsp_t (sae_rd_rsp_t),
    .wr_req_t (sae_wr_req_t),
    .wr_rsp_t (sae_wr_rsp_t)
  ) dut (
    .clk                (clk),
    .rst_n              (rst_n),
    .rst_tmr_n          ({3{rst_n}}),
    .s_axi_awvalid      (s_axi_awvalid),
    .s_axi_awready      (s_axi_awready),
    .s_axi_awaddr       (s_axi_awaddr),
    .s_axi_awprot       (s_axi_awprot),
    .s_axi_wvalid       (s_axi_wvalid),
    .s_axi_wready       (s_axi_wready),
    .s_axi_wdata        (s_axi_wdata),
    .s_axi_wstrb        (s_axi_wstrb),
    .s_axi_bvalid       (s_axi_bvalid),
    .s_axi_bready       (s_axi_bready),
    .s_axi_bresp        (s_axi_bresp),
    .s_axi_arvalid      (s_axi_arvalid),
    .s_axi_arready      (s_axi_arready),
    .s_axi_araddr       (s_axi_araddr),
    .s_axi_arprot       (s_axi_arprot),
    .s_axi_rvalid       (s_axi_rvalid),
    .s_axi_rready       (s_axi_rready),
    .s_axi_rdata        (s_axi_rdata),
    .s_axi_rresp        (s_axi_rresp),
    .child_rd_req_valid (child_rd_req_valid),
    .child_rd_req_ready (child_rd_req_ready),
    .child_rd_req       (child_rd_req),
    .child_rd_rsp_valid (child_rd_rsp_valid),
    .child_rd_rsp_ready (child_rd_rsp_ready),
    .child_rd_rsp       (child_rd_rsp),
    .child_wr_req_valid (child_wr_req_valid),
    .child_wr_req_ready (child_wr_req_ready),
    .child_wr_req       (child_wr_req),
    .child_wr_rsp_valid (child_wr_rsp_valid),
    .child_wr_rsp_ready (child_wr_rsp_ready),
    .child_wr_rsp       (child_wr_rsp),
    .upset              (upset)
  );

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

  always_comb begin
    pair_done = 1'b0;
    pair_addr = s_axi_awaddr;
    pair_data = s_axi_wdata;
    pair_strb = s_axi_wstrb;
    if (aw_fire && (w_fire || w_wait)) pair_done = 1'b1;
    if (w_fire && aw_wait) pair_done = 1'b1;
    if (aw_wait) pair_addr = aw_wait_addr;
    if (w_wait) begin
      pair_data = w_wait_data;
      pair_strb = w_wait_strb;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || pair_done) begin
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

  // Request counts per child: accepted upstream and not yet sent, and not yet answered
  count_t rd_out;
  count_t wr_out;
  count_t rd_unsent [N_CHILDREN];
  count_t rd_unanswered [N_CHILDREN];
  count_t wr_unsent [N_CHILDREN];
  count_t wr_unanswered [N_CHILDREN];

  always_ff @(posedge clk) begin
    rd_out <= rd_out + count_t'(ar_fire) - count_t'(r_fire);
    wr_out <= wr_out + count_t'(pair_done) - count_t'(b_fire);
    for (int c = 0; c < N_CHILDREN; c++) begin
      rd_unsent[c] <= rd_unsent[c] + count_t'(ar_fire && route(s_axi_araddr) == 4'(c))
                      - count_t'(rd_req_fire[c]);
      rd_unanswered[c] <= rd_unanswered[c] + count_t'(ar_fire && route(s_axi_araddr) == 4'(c))
                          - count_t'(rd_rsp_fire[c]);
      wr_unsent[c] <= wr_unsent[c] + count_t'(pair_done && route(pair_addr) == 4'(c))
                      - count_t'(wr_req_fire[c]);
      wr_unanswered[c] <= wr_unanswered[c] + count_t'(pair_done && route(pair_addr) == 4'(c))
                          - count_t'(wr_rsp_fire[c]);
    end
    if (!rst_n) begin
      rd_out <= '0;
      wr_out <= '0;
      for (int c = 0; c < N_CHILDREN; c++) begin
        rd_unsent[c]     <= '0;
        rd_unanswered[c] <= '0;
        wr_unsent[c]     <= '0;
        wr_unanswered[c] <= '0;
      end
    end
  end

  // Followed read. When watch_rd is high at an acceptance we remember the
  // request, how many upstream answers and how many of its child's requests and
  // answers are still ahead of it, and the payload its child answers it with.
  // The solver picks the request, so the checks below cover every request.
  logic        rd_watching;
  logic [3:0]  rd_dest;
  logic [15:0] rd_addr;
  count_t      rd_ahead;
  count_t      rd_send_ahead;
  count_t      rd_answer_ahead;
  logic        rd_sent;
  logic        rd_got;
  sae_rd_rsp_t rd_expect;
  logic        rd_check;

  assign rd_check = rd_watching && r_fire && (rd_ahead == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_watching <= 1'b0;
    end else if (rd_watching) begin
      if (r_fire) rd_ahead <= rd_ahead - 1'b1;
      if (rd_check) rd_watching <= 1'b0;
      for (int c = 0; c < N_CHILDREN; c++) begin
        if (rd_dest == 4'(c) && rd_req_fire[c] && !rd_sent) begin
          if (rd_send_ahead == '0) rd_sent <= 1'b1;
          else rd_send_ahead <= rd_send_ahead - 1'b1;
        end
        if (rd_dest == 4'(c) && rd_rsp_fire[c] && !rd_got) begin
          if (rd_answer_ahead == '0) begin
            rd_got    <= 1'b1;
            rd_expect <= child_rd_rsp[c];
          end else begin
            rd_answer_ahead <= rd_answer_ahead - 1'b1;
          end
        end
      end
    end else if (ar_fire && watch_rd) begin
      rd_watching <= 1'b1;
      rd_dest     <= route(s_axi_araddr);
      rd_addr     <= s_axi_araddr[15:0];
      rd_ahead    <= rd_out - count_t'(r_fire);
      rd_sent     <= 1'b0;
      rd_got      <= 1'b0;
      rd_send_ahead   <= '0;
      rd_answer_ahead <= '0;
      for (int c = 0; c < N_CHILDREN; c++) begin
        if (route(s_axi_araddr) == 4'(c)) begin
          rd_send_ahead   <= rd_unsent[c] - count_t'(rd_req_fire[c]);
          rd_answer_ahead <= rd_unanswered[c] - count_t'(rd_rsp_fire[c]);
        end
      end
    end
  end

  // Followed write
  logic        wr_watching;
  logic [3:0]  wr_dest;
  logic [15:0] wr_addr;
  logic [31:0] wr_data;
  logic [3:0]  wr_strb;
  count_t      wr_ahead;
  count_t      wr_send_ahead;
  count_t      wr_answer_ahead;
  logic        wr_sent;
  logic        wr_got;
  sae_wr_rsp_t wr_expect;
  logic        wr_check;

  assign wr_check = wr_watching && b_fire && (wr_ahead == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_watching <= 1'b0;
    end else if (wr_watching) begin
      if (b_fire) wr_ahead <= wr_ahead - 1'b1;
      if (wr_check) wr_watching <= 1'b0;
      for (int c = 0; c < N_CHILDREN; c++) begin
        if (wr_dest == 4'(c) && wr_req_fire[c] && !wr_sent) begin
          if (wr_send_ahead == '0) wr_sent <= 1'b1;
          else wr_send_ahead <= wr_send_ahead - 1'b1;
        end
        if (wr_dest == 4'(c) && wr_rsp_fire[c] && !wr_got) begin
          if (wr_answer_ahead == '0) begin
            wr_got    <= 1'b1;
            wr_expect <= child_wr_rsp[c];
          end else begin
            wr_answer_ahead <= wr_answer_ahead - 1'b1;
          end
        end
      end
    end else if (pair_done && watch_wr) begin
      wr_watching <= 1'b1;
      wr_dest     <= route(pair_addr);
      wr_addr     <= pair_addr[15:0];
      wr_data     <= pair_data;
      wr_strb     <= pair_strb;
      wr_ahead    <= wr_out - count_t'(b_fire);
      wr_sent     <= 1'b0;
      wr_got      <= 1'b0;
      wr_send_ahead   <= '0;
      wr_answer_ahead <= '0;
      for (int c = 0; c < N_CHILDREN; c++) begin
        if (route(pair_addr) == 4'(c)) begin
          wr_send_ahead   <= wr_unsent[c] - count_t'(wr_req_fire[c]);
          wr_answer_ahead <= wr_unanswered[c] - count_t'(wr_rsp_fire[c]);
        end
      end
    end
  end

  // Children hold at most what they accepted
  count_t rd_held [N_CHILDREN];
  count_t wr_held [N_CHILDREN];

  for (genvar c = 0; c < N_CHILDREN; c++) begin : g_held
    assign rd_held[c] = rd_unanswered[c] - rd_unsent[c];
    assign wr_held[c] = wr_unanswered[c] - wr_unsent[c];
  end

`ifdef FORMAL
  // Directions under constraint, the other one runs free
`ifdef CHECK_READ
  `define READS
`elsif CHECK_WRITE
  `define WRITES
`else
  `define READS
  `define WRITES
`endif

  // Master and children
  always @(posedge clk) begin
`ifdef READS
    if (!rst_n) assume (!s_axi_arvalid && child_rd_rsp_valid == '0);
    if (started && $past(rst_n) && $past(s_axi_arvalid && !s_axi_arready))
      assume (s_axi_arvalid && s_axi_araddr == $past(s_axi_araddr));
    for (int c = 0; c < N_CHILDREN; c++) begin
      if (rd_held[c] == '0) assume (!child_rd_rsp_valid[c]);
      if (started && $past(rst_n) && $past(child_rd_rsp_valid[c] && !child_rd_rsp_ready[c]))
        assume (child_rd_rsp_valid[c] && child_rd_rsp[c] == $past(child_rd_rsp[c]));
    end
`endif
`ifdef WRITES
    if (!rst_n) assume (!s_axi_awvalid && !s_axi_wvalid && child_wr_rsp_valid == '0);
    if (started && $past(rst_n)) begin
      if ($past(s_axi_awvalid && !s_axi_awready))
        assume (s_axi_awvalid && s_axi_awaddr == $past(s_axi_awaddr));
      if ($past(s_axi_wvalid && !s_axi_wready))
        assume (s_axi_wvalid && s_axi_wdata == $past(s_axi_wdata) &&
                s_axi_wstrb == $past(s_axi_wstrb));
    end
    for (int c = 0; c < N_CHILDREN; c++) begin
      if (wr_held[c] == '0) assume (!child_wr_rsp_valid[c]);
      if (started && $past(rst_n) && $past(child_wr_rsp_valid[c] && !child_wr_rsp_ready[c]))
        assume (child_wr_rsp_valid[c] && child_wr_rsp[c] == $past(child_wr_rsp[c]));
    end
`endif
  end

`ifdef READS
  // Induction strengthening: the model counts and the followed read against
  // the read ring
  logic [3:0]  rq_dest [DEPTH];
  logic [15:0] rq_addr [DEPTH];
  logic        rq_out_valid;
  sae_rd_rsp_t rq_out_rsp;
  count_t      rq_pending;
  count_t      rq_issued;
  count_t      rq_outstanding;
  logic        rq_head;

  for (genvar i = 0; i < DEPTH; i++) begin : g_rq
    assign rq_dest[i] = dut.u_rd_queue.slot[i].dest;
    assign rq_addr[i] = dut.u_rd_queue.slot[i].req.addr;
  end

  assign rq_out_valid   = dut.u_rd_queue.out_q.valid;
  assign rq_out_rsp     = dut.u_rd_queue.out_q.rsp;
  assign rq_pending     = count_t'(dut.u_rd_queue.ctrl.pending);
  assign rq_issued      = count_t'(dut.u_rd_queue.ctrl.issued);
  assign rq_outstanding = count_t'(dut.u_rd_queue.ctrl.outstanding);
  assign rq_head        = dut.u_rd_queue.ctrl.head;

  always_comb begin
    count_t unsent;
    count_t unanswered;
    count_t earlier;
    count_t earlier_unsent;
    count_t at;
    logic   idx;
    if (rst_n) begin
      assert (rd_out == rq_outstanding);
      for (int c = 0; c < N_CHILDREN; c++) begin
        unsent     = '0;
        unanswered = '0;
        for (int k = 0; k < DEPTH; k++) begin
          idx = rq_head ^ k[0];
          if (count_t'(k) < rq_issued + rq_pending && rq_dest[idx] == 4'(c))
            unanswered = unanswered + 1'b1;
          if (count_t'(k) >= rq_issued && count_t'(k) < rq_issued + rq_pending &&
              rq_dest[idx] == 4'(c))
            unsent = unsent + 1'b1;
        end
        assert (rd_unsent[c] == unsent && rd_unanswered[c] == unanswered);
      end
      if (rd_watching) begin
        assert (rd_ahead < rd_out);
        if (rd_ahead == '0 && rq_out_valid) begin
          if (rd_dest < 4'(N_CHILDREN)) assert (rd_got && rd_sent && rq_out_rsp == rd_expect);
          else assert (rq_out_rsp.resp == RESP_DECERR && rq_out_rsp.data == '0);
        end else begin
          at            = rd_ahead - count_t'(rq_out_valid);
          idx           = rq_head ^ at[0];
          earlier        = '0;
          earlier_unsent = '0;
          for (int k = 0; k < DEPTH; k++) begin
            if (count_t'(k) < at && rq_dest[rq_head ^ k[0]] == rd_dest) begin
              earlier = earlier + 1'b1;
              if (count_t'(k) >= rq_issued) earlier_unsent = earlier_unsent + 1'b1;
            end
          end
          assert (!rd_got);
          assert (rq_dest[idx] == rd_dest && rq_addr[idx] == rd_addr);
          if (rd_dest < 4'(N_CHILDREN)) begin
            assert (rd_answer_ahead == earlier);
            if (at < rq_issued) assert (rd_sent);
            else assert (!rd_sent && rd_send_ahead == earlier_unsent);
          end else begin
            assert (!rd_sent);
          end
        end
      end
    end
  end
`endif

`ifdef CHECK_READ
  // Reads: the followed request is sent to its own child exactly once with its
  // address, and its answer is the upstream response at its position
  always @(posedge clk) begin
    if (rst_n) begin
      assert (s_axi_arready == (rd_out != count_t'(DEPTH)));
      if (r_fire) assert (rd_out != '0);
      for (int c = 0; c < N_CHILDREN; c++) begin
        if (rd_req_fire[c]) assert (rd_unsent[c] != '0);
        if (rd_watching && rd_dest == 4'(c) && rd_req_fire[c] && !rd_sent &&
            rd_send_ahead == '0)
          assert (child_rd_req.addr == rd_addr);
      end
      if (rd_check && rd_dest < 4'(N_CHILDREN)) begin
        assert (rd_got);
        assert (s_axi_rdata == rd_expect.data && s_axi_rresp == rd_expect.resp);
      end
    end
  end
`endif

`ifdef WRITES
  // Induction strengthening: the master's pairs, the holding registers and the
  // write ring
  logic [3:0]  wq_dest [DEPTH];
  logic [15:0] wq_addr [DEPTH];
  logic [31:0] wq_data [DEPTH];
  logic [3:0]  wq_strb [DEPTH];
  logic        wq_out_valid;
  sae_wr_rsp_t wq_out_rsp;
  count_t      wq_pending;
  count_t      wq_issued;
  count_t      wq_outstanding;
  logic        wq_head;
  logic        aw_full;
  logic        w_full;
  logic        held_pair;

  for (genvar i = 0; i < DEPTH; i++) begin : g_wq
    assign wq_dest[i] = dut.u_wr_queue.slot[i].dest;
    assign wq_addr[i] = dut.u_wr_queue.slot[i].req.addr;
    assign wq_data[i] = dut.u_wr_queue.slot[i].req.data;
    assign wq_strb[i] = dut.u_wr_queue.slot[i].req.strb;
  end

  assign wq_out_valid   = dut.u_wr_queue.out_q.valid;
  assign wq_out_rsp     = dut.u_wr_queue.out_q.rsp;
  assign wq_pending     = count_t'(dut.u_wr_queue.ctrl.pending);
  assign wq_issued      = count_t'(dut.u_wr_queue.ctrl.issued);
  assign wq_outstanding = count_t'(dut.u_wr_queue.ctrl.outstanding);
  assign wq_head        = dut.u_wr_queue.ctrl.head;
  assign aw_full        = dut.aw_hold.full;
  assign w_full         = dut.w_hold.full;
  assign held_pair      = aw_full && w_full;

  always_comb begin
    count_t unsent;
    count_t unanswered;
    count_t earlier;
    count_t earlier_unsent;
    count_t at;
    logic   idx;
    if (rst_n) begin
      assert (aw_wait == (aw_full && !w_full));
      assert (w_wait == (w_full && !aw_full));
      if (aw_wait)
        assert (dut.aw_hold.addr == aw_wait_addr[15:0] && dut.aw_hold.dest == route(aw_wait_addr));
      if (w_wait) assert (dut.w_hold.data == w_wait_data && dut.w_hold.strb == w_wait_strb);
      assert (wr_out == wq_outstanding + count_t'(held_pair));
      for (int c = 0; c < N_CHILDREN; c++) begin
        unsent     = count_t'(held_pair && dut.aw_hold.dest == 4'(c));
        unanswered = unsent;
        for (int k = 0; k < DEPTH; k++) begin
          idx = wq_head ^ k[0];
          if (count_t'(k) < wq_issued + wq_pending && wq_dest[idx] == 4'(c))
            unanswered = unanswered + 1'b1;
          if (count_t'(k) >= wq_issued && count_t'(k) < wq_issued + wq_pending &&
              wq_dest[idx] == 4'(c))
            unsent = unsent + 1'b1;
        end
        assert (wr_unsent[c] == unsent && wr_unanswered[c] == unanswered);
      end
      if (wr_watching) begin
        assert (wr_ahead < wr_out);
        if (wr_ahead == '0 && wq_out_valid) begin
          if (wr_dest < 4'(N_CHILDREN)) assert (wr_got && wr_sent && wq_out_rsp == wr_expect);
          else assert (wq_out_rsp.resp == RESP_DECERR);
        end else begin
          at             = wr_ahead - count_t'(wq_out_valid);
          idx            = wq_head ^ at[0];
          earlier        = '0;
          earlier_unsent = '0;
          for (int k = 0; k < DEPTH; k++) begin
            if (count_t'(k) < at && count_t'(k) < wq_issued + wq_pending &&
                wq_dest[wq_head ^ k[0]] == wr_dest) begin
              earlier = earlier + 1'b1;
              if (count_t'(k) >= wq_issued) earlier_unsent = earlier_unsent + 1'b1;
            end
          end
          assert (!wr_got);
          if (at >= wq_issued + wq_pending) begin
            assert (held_pair && dut.aw_hold.dest == wr_dest && dut.aw_hold.addr == wr_addr &&
                    dut.w_hold.data == wr_data && dut.w_hold.strb == wr_strb);
          end else begin
            assert (wq_dest[idx] == wr_dest && wq_addr[idx] == wr_addr &&
                    wq_data[idx] == wr_data && wq_strb[idx] == wr_strb);
          end
          if (wr_dest < 4'(N_CHILDREN)) begin
            assert (wr_answer_ahead == earlier);
            if (at < wq_issued) assert (wr_sent);
            else assert (!wr_sent && wr_send_ahead == earlier_unsent);
          end else begin
            assert (!wr_sent);
          end
        end
      end
    end
  end
`endif

`ifdef CHECK_WRITE
  always @(posedge clk) begin
    if (rst_n) begin
      if (aw_fire) assert (!aw_wait);
      if (w_fire) assert (!w_wait);
      if (b_fire) assert (wr_out != '0);
      assert (wr_out <= count_t'(DEPTH));
      for (int c = 0; c < N_CHILDREN; c++) begin
        if (wr_req_fire[c]) assert (wr_unsent[c] != '0);
        if (wr_watching && wr_dest == 4'(c) && wr_req_fire[c] && !wr_sent &&
            wr_send_ahead == '0)
          assert (child_wr_req.addr == wr_addr && child_wr_req.data == wr_data &&
                  child_wr_req.strb == wr_strb);
      end
      if (wr_check && wr_dest < 4'(N_CHILDREN)) begin
        assert (wr_got);
        assert (s_axi_bresp == wr_expect.resp);
      end
    end
  end
`endif

`ifdef CHECK_DECERR
  // Requests without a child are answered DECERR at their own position and
  // never reach a child
  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < N_CHILDREN; c++) begin
        if (rd_req_fire[c]) assert (rd_unsent[c] != '0);
        if (wr_req_fire[c]) assert (wr_unsent[c] != '0);
      end
      if (rd_check && rd_dest >= 4'(N_CHILDREN))
        assert (s_axi_rresp == RESP_DECERR && s_axi_rdata == '0);
      if (wr_check && wr_dest >= 4'(N_CHILDREN))
        assert (s_axi_bresp == RESP_DECERR);
    end
  end
`endif

`ifdef CHECK_STABLE
  // Response channels hold while the master stalls, requests while a child stalls
  always @(posedge clk) begin
    if (started && $past(rst_n) && rst_n) begin
      if ($past(s_axi_rvalid && !s_axi_rready))
        assert (s_axi_rvalid && s_axi_rdata == $past(s_axi_rdata) &&
                s_axi_rresp == $past(s_axi_rresp));
      if ($past(s_axi_bvalid && !s_axi_bready))
        assert (s_axi_bvalid && s_axi_bresp == $past(s_axi_bresp));
      if ($past((child_rd_req_valid & ~child_rd_req_ready) != '0))
        assert (child_rd_req_valid == $past(child_rd_req_valid) &&
                child_rd_req == $past(child_rd_req));
      if ($past((child_wr_req_valid & ~child_wr_req_ready) != '0))
        assert (child_wr_req_valid == $past(child_wr_req_valid) &&
                child_wr_req == $past(child_wr_req));
      assert ((child_rd_req_valid & (child_rd_req_valid - 1'b1)) == '0);
      assert ((child_wr_req_valid & (child_wr_req_valid - 1'b1)) == '0);
      assert ((child_rd_rsp_ready & (child_rd_rsp_ready - 1'b1)) == '0);
      assert ((child_wr_rsp_ready & (child_wr_rsp_ready - 1'b1)) == '0);
    end
    if (!rst_n)
      assert (!s_axi_arready && !s_axi_awready && !s_axi_wready &&
              child_rd_rsp_ready == '0 && child_wr_rsp_ready == '0);
  end
`endif

  // Reachability of the checked events
  always @(posedge clk) begin
    if (rst_n) begin
`ifdef READS
      cover (rd_check && rd_dest < 4'(N_CHILDREN) && rd_out == count_t'(DEPTH));
      cover (rd_check && rd_dest >= 4'(N_CHILDREN) && rd_out == count_t'(DEPTH));
      cover (s_axi_rvalid && !s_axi_rready && (child_rd_rsp_valid & ~child_rd_rsp_ready) != '0);
`endif
`ifdef WRITES
      cover (wr_check && wr_dest < 4'(N_CHILDREN) && wr_out == count_t'(DEPTH));
      cover (wr_check && wr_dest >= 4'(N_CHILDREN));
      cover (w_wait && aw_fire);
`endif
    end
  end
`endif

endmodule
