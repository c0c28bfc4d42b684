// Unit testbench of the slow-control decoder
module tb_axil #(
  parameter int unsigned DEPTH = 4
);

  import sae_pkg::sae_cfg_t;
  import sae_pkg::SAE_CFG_DEFAULT;
  import sae_pkg::N_CHILDREN;
  import sae_pkg::sae_rd_req_t;
  import sae_pkg::sae_rd_rsp_t;
  import sae_pkg::sae_wr_req_t;
  import sae_pkg::sae_wr_rsp_t;
  import sae_pkg::sae_resp_e;

  localparam logic [1:0] DECERR = 2'b11;

  function automatic sae_cfg_t test_cfg();
    sae_cfg_t cfg;
    cfg             = SAE_CFG_DEFAULT;
    cfg.queue_depth = DEPTH;
    return cfg;
  endfunction

  localparam sae_cfg_t CFG = test_cfg();

  localparam int unsigned CYCLES      = 200000;
  localparam int unsigned WATCHDOG    = CYCLES + 5000;
  localparam int unsigned STALL_LIMIT = 2000;
  localparam int unsigned PHASE_LEN   = 1500;
  localparam int unsigned RESET_MIN   = 3000;
  localparam int unsigned RESET_MAX   = 15000;
  localparam int          NONE        = -1;

  // Requests and the answers we expect for them
  typedef struct {
    int          child;
    int unsigned serial;
    logic [31:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
    int unsigned epoch;
  } request_t;

  typedef struct {
    logic [31:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
    int unsigned serial;
    longint      due;
  } child_entry_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #1ns clk = !clk;

  logic                  s_axi_awvalid = 1'b0;
  logic                  s_axi_awready;
  logic [31:0]           s_axi_awaddr = '0;
  logic                  s_axi_wvalid = 1'b0;
  logic                  s_axi_wready;
  logic [31:0]           s_axi_wdata = '0;
  logic [3:0]            s_axi_wstrb = '0;
  logic                  s_axi_bvalid;
  logic                  s_axi_bready = 1'b0;
  logic [1:0]            s_axi_bresp;
  logic                  s_axi_arvalid = 1'b0;
  logic                  s_axi_arready;
  logic [31:0]           s_axi_araddr = '0;
  logic                  s_axi_rvalid;
  logic                  s_axi_rready = 1'b0;
  logic [31:0]           s_axi_rdata;
  logic [1:0]            s_axi_rresp;

  logic [N_CHILDREN-1:0] child_rd_req_valid;
  logic [N_CHILDREN-1:0] child_rd_req_ready = '0;
  sae_rd_req_t           child_rd_req;
  logic [N_CHILDREN-1:0] child_rd_rsp_valid = '0;
  logic [N_CHILDREN-1:0] child_rd_rsp_ready;
  sae_rd_rsp_t           child_rd_rsp [N_CHILDREN];
  logic [N_CHILDREN-1:0] child_wr_req_valid;
  logic [N_CHILDREN-1:0] child_wr_req_ready = '0;
  sae_wr_req_t           child_wr_req;
  logic [N_CHILDREN-1:0] child_wr_rsp_valid = '0;
  logic [N_CHILDREN-1:0] child_wr_rsp_ready;
  sae_wr_rsp_t           child_wr_rsp [N_CHILDREN];
  logic                  upset;

  initial begin
    for (int c = 0; c < N_CHILDREN; c++) begin
      child_rd_rsp[c] = '0;
      child_wr_rsp[c] = '0;
    end
  end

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
    .s_axi_awprot       (3'b000),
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
    .s_axi_arprot       (3'b000),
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

  // Reference decode, from the region table
  function automatic int route(logic [31:0] addr);
    logic [15:0] low;
    if (addr[31:16] != 16'h0) return NONE;
    low = addr[15:0];
    if (low < 16'h0800) return 0;
    if (low < 16'h0C00) return 1;
    if (low >= 16'h1000 && low < 16'h1400) return 2;
    if (low >= 16'h1400 && low < 16'h1800) return 3;
    if (low >= 16'h1800 && low < 16'h1C00) return 4;
    if (low >= 16'h2000 && low < 16'h2400) return 5;
    if (low >= 16'h8000 && low < 16'hC000) return 5;
    return NONE;
  endfunction

  // What a child answers to its serial-th request of a direction
  function automatic logic [1:0] child_resp(int child, int unsigned serial, bit write);
    case ((child + serial + (write ? 1 : 0)) % 4)
      0, 2:    return 2'b00;
      1:       return 2'b10;
      default: return 2'b11;
    endcase
  endfunction

  function automatic logic [31:0] child_data(int unsigned epoch, int child, int unsigned serial,
                                             logic [15:0] addr);
    return {epoch[1:0], child[2:0], serial[10:0], addr};
  endfunction

  // Addresses: mapped, unmapped low and upper-bit ones
  function automatic logic [31:0] pick_addr(int unsigned decerr_pct);
    logic [31:0] addr;
    int unsigned pick;
    pick = $urandom_range(99);
    if ($urandom_range(9) == 0) begin
      // Region edges, on both sides
      case ($urandom_range(9))
        0:       addr = 32'h0000_07FC;
        1:       addr = 32'h0000_0800;
        2:       addr = 32'h0000_0BFC;
        3:       addr = 32'h0000_0C00;
        4:       addr = 32'h0000_1000;
        5:       addr = 32'h0000_0FFC;
        6:       addr = 32'h0000_23FC;
        7:       addr = 32'h0000_2400;
        8:       addr = 32'h0000_BFFC;
        default: addr = 32'h0000_C000;
      endcase
      if (pick < decerr_pct / 2) addr[31:16] = 16'($urandom_range(1, 16'hFFFF));
      return addr;
    end
    if (pick < decerr_pct / 2) begin
      case ($urandom_range(3))
        0:       addr = {16'h0, 16'h0C00 + 16'($urandom_range(16'h3FF))};
        1:       addr = {16'h0, 16'h1C00 + 16'($urandom_range(16'h3FF))};
        2:       addr = {16'h0, 16'h2400 + 16'($urandom_range(16'h5BFF))};
        default: addr = {16'h0, 16'hC000 + 16'($urandom_range(16'h3FFF))};
      endcase
    end else begin
      case ($urandom_range(7))
        0:       addr = 32'h0000 + $urandom_range(32'h7FF);
        1:       addr = 32'h0800 + $urandom_range(32'h3FF);
        2:       addr = 32'h1000 + $urandom_range(32'h3FF);
        3:       addr = 32'h1400 + $urandom_range(32'h3FF);
        4:       addr = 32'h1800 + $urandom_range(32'h3FF);
        5:       addr = 32'h2000 + $urandom_range(32'h3FF);
        default: addr = 32'h8000 + $urandom_range(32'h3FFF);
      endcase
      if (pick < decerr_pct) addr[31:16] = 16'($urandom_range(1, 16'hFFFF));
    end
    addr[1:0] = 2'b00;
    return addr;
  endfunction

  // Traffic settings of the current phase
  int unsigned issue_pct;
  int unsigned child_ready_pct;
  int unsigned master_ready_pct;
  int unsigned decerr_pct;
  int unsigned long_pct;

  task automatic new_phase();
    case ($urandom_range(3))
      0: begin  // flowing
        issue_pct = 80;
        child_ready_pct = 90;
        master_ready_pct = 90;
        long_pct = 0;
      end
      1: begin  // congested, fills the queues
        issue_pct = 90;
        child_ready_pct = 30;
        master_ready_pct = 15;
        long_pct = 20;
      end
      2: begin  // sparse
        issue_pct = 20;
        child_ready_pct = 60;
        master_ready_pct = 60;
        long_pct = 5;
      end
      default: begin
        issue_pct = 60;
        child_ready_pct = 50;
        master_ready_pct = 50;
        long_pct = 10;
      end
    endcase
    decerr_pct = $urandom_range(40);
  endtask

  // Model state
  request_t     read_order[$];
  request_t     write_order[$];
  request_t     aw_waiting[$];
  request_t     w_waiting[$];
  child_entry_t rd_held[N_CHILDREN][$];
  child_entry_t wr_held[N_CHILDREN][$];
  request_t     wr_seen[N_CHILDREN][$];
  int unsigned  rd_routed[N_CHILDREN];
  int unsigned  wr_routed[N_CHILDREN];
  int unsigned  rd_served[N_CHILDREN];
  int unsigned  wr_served[N_CHILDREN];
  int unsigned  epoch;
  longint       cycle;
  longint       last_progress;
  int unsigned  errors;
  bit           verdict_given = 1'b0;
  bit           first_after_reset;

  // Coverage counters
  int unsigned  n_reads;
  int unsigned  n_writes;
  int unsigned  n_decerr;
  int unsigned  n_rd_full;
  int unsigned  n_wr_full;
  int unsigned  n_w_first;
  int unsigned  n_aw_first;
  int unsigned  n_same_cycle;
  int unsigned  n_blocked;
  int unsigned  n_resets;
  int unsigned  n_first_access;
  int unsigned  n_busy_resets;

  task automatic fail(string what);
    errors++;
    $display("ERROR: cycle %0d: %s", cycle, what);
    if (verdict_given) begin
      $display("RESULT: FAIL");
      $fatal(1, "error after the verdict");
    end
  endtask

  task automatic finish_fail();
    $display("RESULT: FAIL");
    $fatal(1, "%0d errors", errors);
  endtask

  task automatic clear_model();
    read_order.delete();
    write_order.delete();
    aw_waiting.delete();
    w_waiting.delete();
    for (int c = 0; c < N_CHILDREN; c++) begin
      rd_held[c].delete();
      wr_held[c].delete();
      wr_seen[c].delete();
      rd_routed[c] = 0;
      wr_routed[c] = 0;
      rd_served[c] = 0;
      wr_served[c] = 0;
    end
  endtask

  function automatic longint latency();
    if ($urandom_range(99) < long_pct) return longint'($urandom_range(60, 10));
    return longint'($urandom_range(3));
  endfunction

  // Upstream handshakes, checked in acceptance order
  task automatic sample_master();
    request_t req;
    request_t aw;
    request_t w;
    bit       aw_fire;
    bit       w_fire;

    if (s_axi_arready != (read_order.size() < DEPTH))
      fail($sformatf("ARREADY %0b with %0d reads outstanding", s_axi_arready, read_order.size()));
    if (write_order.size() >= DEPTH && (s_axi_awready || s_axi_wready))
      fail("AWREADY or WREADY high with a full write queue");
    if (aw_waiting.size() != 0 && s_axi_awready) fail("AWREADY high with an address held");
    if (w_waiting.size() != 0 && s_axi_wready) fail("WREADY high with data held");
    if (read_order.size() == DEPTH && s_axi_arvalid) n_rd_full++;
    if (write_order.size() >= DEPTH && s_axi_awvalid) n_wr_full++;

    if (first_after_reset) begin
      first_after_reset = 0;
      if (!(s_axi_arvalid && s_axi_arready && s_axi_awvalid && s_axi_awready &&
            s_axi_wvalid && s_axi_wready))
        fail("access in the first cycle after reset not accepted");
      else n_first_access++;
    end

    if (s_axi_arvalid && s_axi_arready) begin
      req.addr   = s_axi_araddr;
      req.child  = route(s_axi_araddr);
      req.serial = 0;
      if (req.child != NONE) req.serial = rd_routed[req.child]++;
      req.data   = '0;
      req.strb   = '0;
      req.epoch  = epoch;
      read_order.push_back(req);
      n_reads++;
      if (req.child == NONE) n_decerr++;
    end

    aw_fire = s_axi_awvalid && s_axi_awready;
    w_fire  = s_axi_wvalid && s_axi_wready;
    if (aw_fire && w_fire) n_same_cycle++;
    else if (aw_fire && w_waiting.size() != 0) n_w_first++;
    else if (w_fire && aw_waiting.size() != 0) n_aw_first++;
    if (aw_fire) begin
      aw.addr  = s_axi_awaddr;
      aw.child = route(s_axi_awaddr);
      aw_waiting.push_back(aw);
    end
    if (w_fire) begin
      w.data = s_axi_wdata;
      w.strb = s_axi_wstrb;
      w_waiting.push_back(w);
    end
    while (aw_waiting.size() != 0 && w_waiting.size() != 0) begin
      aw         = aw_waiting.pop_front();
      w          = w_waiting.pop_front();
      aw.data    = w.data;
      aw.strb    = w.strb;
      aw.serial  = 0;
      if (aw.child != NONE) aw.serial = wr_routed[aw.child]++;
      aw.epoch   = epoch;
      write_order.push_back(aw);
      n_writes++;
      if (aw.child == NONE) n_decerr++;
    end

    if (s_axi_rvalid && s_axi_rready) begin
      last_progress = cycle;
      if (read_order.size() == 0) begin
        fail("read response with nothing outstanding");
      end else begin
        req = read_order.pop_front();
        if (req.child == NONE) begin
          if (s_axi_rresp != DECERR || s_axi_rdata != '0)
            fail($sformatf("read of 0x%08h: got %0d/0x%08h, expected DECERR", req.addr,
                           s_axi_rresp, s_axi_rdata));
        end else if (s_axi_rresp != child_resp(req.child, req.serial, 0) ||
                     s_axi_rdata != child_data(req.epoch, req.child, req.serial, req.addr[15:0])) begin
          fail($sformatf("read of 0x%08h: got %0d/0x%08h, expected %0d/0x%08h", req.addr,
                         s_axi_rresp, s_axi_rdata, child_resp(req.child, req.serial, 0),
                         child_data(req.epoch, req.child, req.serial, req.addr[15:0])));
        end
      end
    end

    if (s_axi_bvalid && s_axi_bready) begin
      last_progress = cycle;
      if (write_order.size() == 0) begin
        fail("write response with nothing outstanding");
      end else begin
        req = write_order.pop_front();
        if (req.child == NONE) begin
          if (s_axi_bresp != DECERR)
            fail($sformatf("write of 0x%08h: got %0d, expected DECERR", req.addr, s_axi_bresp));
        end else begin
          if (s_axi_bresp != child_resp(req.child, req.serial, 1))
            fail($sformatf("write of 0x%08h: got %0d, expected %0d", req.addr, s_axi_bresp,
                           child_resp(req.child, req.serial, 1)));
          if (wr_seen[req.child].size() == 0) begin
            fail("write answered before its child saw it");
          end else begin
            w = wr_seen[req.child].pop_front();
            if (w.addr[15:0] != req.addr[15:0] || w.data != req.data || w.strb != req.strb)
              fail($sformatf("child %0d got write 0x%04h/0x%08h/%h, expected 0x%04h/0x%08h/%h",
                             req.child, w.addr[15:0], w.data, w.strb, req.addr[15:0],
                             req.data, req.strb));
          end
        end
      end
    end
  endtask

  // Child handshakes: requests join the child's own queue, answers leave from its head
  task automatic sample_children();
    child_entry_t entry;
    request_t     seen;
    for (int c = 0; c < N_CHILDREN; c++) begin
      if (child_rd_req_valid[c] && child_rd_req_ready[c]) begin
        entry.addr   = {16'h0, child_rd_req.addr};
        entry.serial = rd_served[c]++;
        entry.due    = cycle + latency();
        rd_held[c].push_back(entry);
      end
      if (child_wr_req_valid[c] && child_wr_req_ready[c]) begin
        entry.addr   = {16'h0, child_wr_req.addr};
        entry.data   = child_wr_req.data;
        entry.strb   = child_wr_req.strb;
        entry.serial = wr_served[c]++;
        entry.due    = cycle + latency();
        wr_held[c].push_back(entry);
        seen.addr = entry.addr;
        seen.data = entry.data;
        seen.strb = entry.strb;
        wr_seen[c].push_back(seen);
      end
      if (child_rd_rsp_valid[c] && child_rd_rsp_ready[c]) void'(rd_held[c].pop_front());
      if (child_wr_rsp_valid[c] && child_wr_rsp_ready[c]) void'(wr_held[c].pop_front());
      if (child_rd_rsp_valid[c] && !child_rd_rsp_ready[c] && rd_held[c].size() != 0) n_blocked++;
    end
  endtask

  // Next cycle's drive
  task automatic drive();
    for (int c = 0; c < N_CHILDREN; c++) begin
      child_rd_req_ready[c] <= ($urandom_range(99) < child_ready_pct);
      child_wr_req_ready[c] <= ($urandom_range(99) < child_ready_pct);
      if (rd_held[c].size() != 0 && rd_held[c][0].due <= cycle) begin
        child_rd_rsp_valid[c] <= 1'b1;
        child_rd_rsp[c].data  <= child_data(epoch, c, rd_held[c][0].serial,
                                            rd_held[c][0].addr[15:0]);
        child_rd_rsp[c].resp  <= sae_resp_e'(child_resp(c, rd_held[c][0].serial, 0));
      end else begin
        child_rd_rsp_valid[c] <= 1'b0;
        child_rd_rsp[c]       <= '0;
      end
      if (wr_held[c].size() != 0 && wr_held[c][0].due <= cycle) begin
        child_wr_rsp_valid[c] <= 1'b1;
        child_wr_rsp[c].resp  <= sae_resp_e'(child_resp(c, wr_held[c][0].serial, 1));
      end else begin
        child_wr_rsp_valid[c] <= 1'b0;
        child_wr_rsp[c]       <= '0;
      end
    end

    s_axi_rready <= ($urandom_range(99) < master_ready_pct);
    s_axi_bready <= ($urandom_range(99) < master_ready_pct);

    if (!s_axi_arvalid || s_axi_arready) begin
      s_axi_arvalid <= ($urandom_range(99) < issue_pct);
      s_axi_araddr  <= pick_addr(decerr_pct);
    end
    if (!s_axi_awvalid || s_axi_awready) begin
      s_axi_awvalid <= ($urandom_range(99) < issue_pct);
      s_axi_awaddr  <= pick_addr(decerr_pct);
    end
    if (!s_axi_wvalid || s_axi_wready) begin
      s_axi_wvalid <= ($urandom_range(99) < issue_pct);
      s_axi_wdata  <= $urandom();
      s_axi_wstrb  <= 4'($urandom_range(15));
    end
  endtask

  task automatic drop_everything();
    s_axi_arvalid      <= 1'b0;
    s_axi_awvalid      <= 1'b0;
    s_axi_wvalid       <= 1'b0;
    s_axi_rready       <= 1'b0;
    s_axi_bready       <= 1'b0;
    child_rd_req_ready <= '0;
    child_wr_req_ready <= '0;
    child_rd_rsp_valid <= '0;
    child_wr_rsp_valid <= '0;
  endtask

  // Nothing may move while the reset is asserted
  task automatic check_reset();
    if (s_axi_arready || s_axi_awready || s_axi_wready || s_axi_rvalid || s_axi_bvalid)
      fail("upstream READY or VALID high in reset");
    if (child_rd_req_valid != '0 || child_wr_req_valid != '0 ||
        child_rd_rsp_ready != '0 || child_wr_rsp_ready != '0)
      fail("child VALID or READY high in reset");
  endtask

  longint reset_at;
  int     reset_left;

  initial begin
    errors = 0;
    epoch = 0;
    cycle = 0;
    last_progress = 0;
    first_after_reset = 0;
    reset_left = 4;
    reset_at = longint'($urandom_range(RESET_MAX, RESET_MIN));
    clear_model();
    new_phase();
    // A falling edge, so the asynchronous resets act before the first clock
    #100ps rst_n = 1'b0;
  end

  // Upsets: invert one copy of a triplicated register in traffic. The voter
  // must hide it, flag it on upset and repair it in the next cycle. The forced
  // copy keeps its value after the release until the register next loads.
  int unsigned n_upsets;

  initial begin
    n_upsets = 0;
    forever begin
      repeat ($urandom_range(9000, 3000)) @(posedge clk);
      if (!rst_n) continue;
      @(negedge clk);
      case ($urandom_range(3))
        0: force dut.u_rd_queue.u_ctrl.copy1 = ~dut.u_rd_queue.u_ctrl.copy0;
        1: force dut.u_wr_queue.u_out.copy2 = ~dut.u_wr_queue.u_out.copy0;
        2: force dut.u_w_hold.copy0 = ~dut.u_w_hold.copy1;
        default:
          force dut.u_rd_queue.g_slot[0].u_slot.copy2 = ~dut.u_rd_queue.g_slot[0].u_slot.copy0;
      endcase
      #100ps;
      release dut.u_rd_queue.u_ctrl.copy1;
      release dut.u_wr_queue.u_out.copy2;
      release dut.u_w_hold.copy0;
      release dut.u_rd_queue.g_slot[0].u_slot.copy2;
      #100ps;
      if (!upset) fail("flipped copy not flagged on upset");
      else n_upsets++;
      @(posedge clk);
      #100ps;
      if (upset) fail("flipped copy not repaired after one cycle");
    end
  end

  // Watchdog
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("ERROR: watchdog expired at cycle %0d", cycle);
    finish_fail();
  end

  always @(posedge clk) begin
    cycle++;

    if (!rst_n) begin
      check_reset();
      drop_everything();
      if (reset_left == 0) begin
        // Present a request of every kind in the first cycle out of reset
        rst_n             <= 1'b1;
        s_axi_arvalid     <= 1'b1;
        s_axi_araddr      <= pick_addr(decerr_pct);
        s_axi_awvalid     <= 1'b1;
        s_axi_awaddr      <= pick_addr(decerr_pct);
        s_axi_wvalid      <= 1'b1;
        s_axi_wdata       <= $urandom();
        s_axi_wstrb       <= 4'($urandom_range(15));
        first_after_reset = 1;
        last_progress     = cycle;
      end else begin
        reset_left--;
      end
    end else begin
      sample_master();
      sample_children();
      if (cycle % longint'(PHASE_LEN) == 0) new_phase();

      if (cycle == reset_at) begin
        // Reset in mid-traffic: the children share the reset and drop their requests
        rst_n <= 1'b0;
        if (read_order.size() != 0 && write_order.size() != 0) n_busy_resets++;
        drop_everything();
        clear_model();
        epoch++;
        n_resets++;
        reset_left = $urandom_range(5, 1);
        reset_at   = cycle + longint'($urandom_range(RESET_MAX, RESET_MIN));
      end else begin
        drive();
      end

      if ((read_order.size() != 0 || write_order.size() != 0) &&
          cycle - last_progress > longint'(STALL_LIMIT))
        fail("no response for too long");
    end

    if (errors > 20) finish_fail();

    if (cycle == longint'(CYCLES)) begin
      $display("reads %0d, writes %0d, DECERR %0d, full read queue %0d, full write queue %0d",
               n_reads, n_writes, n_decerr, n_rd_full, n_wr_full);
      $display("W first %0d, AW first %0d, same cycle %0d, blocked answers %0d",
               n_w_first, n_aw_first, n_same_cycle, n_blocked);
      $display("resets %0d (%0d with both queues busy), first-cycle accesses %0d, upsets %0d",
               n_resets, n_busy_resets, n_first_access, n_upsets);
      if (n_busy_resets == 0 || n_upsets == 0 || n_resets < 2 || n_first_access < 3 || n_rd_full == 0 || n_wr_full == 0 ||
          n_w_first == 0 || n_aw_first == 0 || n_decerr == 0 ||
          (DEPTH > 1 && n_blocked == 0))
        fail("a traffic case was never reached");
      verdict_given = 1'b1;
      if (errors != 0) finish_fail();
      $display("RESULT: PASS");
      $finish;
    end
  end

endmodule
