// Replays recorded top-level vectors on the sae_top netlist in Icarus
`timescale 1ns/10ps

module tb_gate;

  localparam N_LANES = 8;
  localparam MAX_BRANCHES = 4;

  reg                  clk = 1'b0;
  reg                  rst_n = 1'b0;
  reg  [N_LANES*16-1:0] lane_data = 0;
  reg  [N_LANES-1:0]   lane_valid = 0;
  reg                  fc_valid = 1'b0;
  reg  [1:0]           fc_cmd = 2'd0;
  reg                  s_axi_awvalid = 1'b0;
  reg  [31:0]          s_axi_awaddr = 0;
  reg                  s_axi_wvalid = 1'b0;
  reg  [31:0]          s_axi_wdata = 0;
  reg  [3:0]           s_axi_wstrb = 0;
  reg                  s_axi_bready = 1'b0;
  reg                  s_axi_arvalid = 1'b0;
  reg  [31:0]          s_axi_araddr = 0;
  reg                  s_axi_rready = 1'b0;
  wire                 s_axi_awready;
  wire                 s_axi_wready;
  wire                 s_axi_bvalid;
  wire [1:0]           s_axi_bresp;
  wire                 s_axi_arready;
  wire                 s_axi_rvalid;
  wire [31:0]          s_axi_rdata;
  wire [1:0]           s_axi_rresp;
  wire [63:0]          out_data;
  wire [3:0]           out_valid;
  wire                 out_sof;
  wire                 out_eof;
  wire                 trig_valid;
  wire [1:0]           trig_bits;
  wire [11:0]          trig_bx;

  always #1.25 clk = ~clk;

  sae_top u_dut (
    .clk          (clk),
    .rst_n        (rst_n),
    .lane_data    (lane_data),
    .lane_valid   (lane_valid),
    .fc_valid     (fc_valid),
    .fc_cmd       (fc_cmd),
    .s_axi_awvalid(s_axi_awvalid),
    .s_axi_awready(s_axi_awready),
    .s_axi_awaddr (s_axi_awaddr),
    .s_axi_awprot (3'b000),
    .s_axi_wvalid (s_axi_wvalid),
    .s_axi_wready (s_axi_wready),
    .s_axi_wdata  (s_axi_wdata),
    .s_axi_wstrb  (s_axi_wstrb),
    .s_axi_bvalid (s_axi_bvalid),
    .s_axi_bready (s_axi_bready),
    .s_axi_bresp  (s_axi_bresp),
    .s_axi_arvalid(s_axi_arvalid),
    .s_axi_arready(s_axi_arready),
    .s_axi_araddr (s_axi_araddr),
    .s_axi_arprot (3'b000),
    .s_axi_rvalid (s_axi_rvalid),
    .s_axi_rready (s_axi_rready),
    .s_axi_rdata  (s_axi_rdata),
    .s_axi_rresp  (s_axi_rresp),
    .out_data     (out_data),
    .out_valid    (out_valid),
    .out_sof      (out_sof),
    .out_eof      (out_eof),
    .trig_valid   (trig_valid),
    .trig_bits    (trig_bits),
    .trig_bx      (trig_bx)
  );

  // Vector fields
  reg  [7:0]           kind;
  integer              window;
  reg                  v_rst_n;
  reg  [N_LANES*16-1:0] v_lane_data;
  reg  [N_LANES-1:0]   v_lane_valid;
  reg                  v_fc_valid;
  reg  [1:0]           v_fc_cmd;
  reg                  v_awvalid;
  reg  [31:0]          v_awaddr;
  reg                  v_wvalid;
  reg  [31:0]          v_wdata;
  reg  [3:0]           v_wstrb;
  reg                  v_bready;
  reg                  v_arvalid;
  reg  [31:0]          v_araddr;
  reg                  v_rready;
  reg  [63:0]          e_data;
  reg  [63:0]          e_data_care;
  reg  [3:0]           e_valid;
  reg                  e_sof;
  reg                  e_eof;
  reg                  e_trig_valid;
  reg  [1:0]           e_trig_bits;
  reg  [1:0]           e_trig_bits_care;
  reg  [11:0]          e_trig_bx;
  reg  [11:0]          e_trig_bx_care;
  reg                  e_awready;
  reg                  e_wready;
  reg                  e_arready;
  reg                  e_bvalid;
  reg                  e_rvalid;
  reg  [1:0]           e_bresp;
  reg  [1:0]           e_bresp_care;
  reg  [1:0]           e_rresp;
  reg  [1:0]           e_rresp_care;
  reg  [31:0]          e_rdata;
  reg  [31:0]          e_rdata_care;

  integer file;
  integer fields;
  integer cycles;
  integer model_cycles;
  integer window_cycles;
  integer failures;
  integer started;
  integer limit;
  integer max_failures;
  integer split;
  integer branches;
  integer branch;
  integer parallel;
  integer position;
  integer lost;
  reg [8*256-1:0] vectors_name [0:MAX_BRANCHES-1];
  reg [8*256-1:0] vcd_name [0:MAX_BRANCHES-1];
  reg [8*256-1:0] log_name [0:MAX_BRANCHES-1];
  reg [8*1024-1:0] header;
  reg [8*200-1:0] message;
  reg [8*256-1:0] text;
  string suffix;
  reg dumping;
  reg window_done;

  task fail(input [8*200-1:0] what);
    begin
      failures = failures + 1;
      if (failures <= 40)
        $display("[%t] FAIL cycle %0d %0s", $realtime, cycles, what);
    end
  endtask

  task check_reset;
    begin
      if ({s_axi_awready, s_axi_wready, s_axi_arready, s_axi_bvalid, s_axi_rvalid, out_valid, out_sof,
           out_eof, trig_valid} !== 13'b0)
        fail("outputs not inactive during reset");
    end
  endtask

  task check_known(input [8*16-1:0] port, input [63:0] value);
    begin
      if (^value === 1'bx) begin
        $sformat(message, "X or Z on %0s", port);
        fail(message);
      end
    end
  endtask

  // X or Z on a compared bit makes the masked difference unknown, which counts as a mismatch
  task check_model;
    begin
      check_known("s_axi_awready", s_axi_awready);
      check_known("s_axi_wready", s_axi_wready);
      check_known("s_axi_bvalid", s_axi_bvalid);
      check_known("s_axi_bresp", s_axi_bresp);
      check_known("s_axi_arready", s_axi_arready);
      check_known("s_axi_rvalid", s_axi_rvalid);
      check_known("s_axi_rdata", s_axi_rdata);
      check_known("s_axi_rresp", s_axi_rresp);
      check_known("out_data", out_data);
      check_known("out_valid", out_valid);
      check_known("out_sof", out_sof);
      check_known("out_eof", out_eof);
      check_known("trig_valid", trig_valid);
      check_known("trig_bits", trig_bits);
      check_known("trig_bx", trig_bx);
      if (((out_data ^ e_data) & e_data_care) !== 64'b0 || out_valid !== e_valid || out_sof !== e_sof ||
          out_eof !== e_eof)
        fail("frame ports differ from the model");
      if (trig_valid !== e_trig_valid || ((trig_bits ^ e_trig_bits) & e_trig_bits_care) !== 2'b0 ||
          ((trig_bx ^ e_trig_bx) & e_trig_bx_care) !== 12'b0)
        fail("trigger ports differ from the model");
      if ({s_axi_awready, s_axi_wready, s_axi_arready, s_axi_bvalid, s_axi_rvalid} !==
          {e_awready, e_wready, e_arready, e_bvalid, e_rvalid})
        fail("AXI handshake differs from the RTL run");
      if (((s_axi_bresp ^ e_bresp) & e_bresp_care) !== 2'b0)
        fail("BRESP differs from the model");
      if (((s_axi_rresp ^ e_rresp) & e_rresp_care) !== 2'b0 ||
          ((s_axi_rdata ^ e_rdata) & e_rdata_care) !== 32'b0)
        fail("RDATA or RRESP differs from the model");
    end
  endtask

  initial begin
    $timeformat(-9, 2, " ns", 12);
    cycles = 0;
    model_cycles = 0;
    window_cycles = 0;
    failures = 0;
    dumping = 0;
    window_done = 0;
    // Icarus reads a plusarg into a plain variable only, not into an array word
    for (branch = 0; branch < MAX_BRANCHES; branch = branch + 1) begin
      vectors_name[branch] = "";
      vcd_name[branch] = "";
      log_name[branch] = "";
    end
    branch = 0;
    branches = 0;
    suffix = "";
    while (branches < MAX_BRANCHES && $value$plusargs({"vectors", suffix, "=%s"}, text)) begin
      vectors_name[branches] = text;
      if ($value$plusargs({"vcd", suffix, "=%s"}, text)) vcd_name[branches] = text;
      if (branches > 0) begin
        if (!$value$plusargs({"log", suffix, "=%s"}, text)) begin
          $display("RESULT: FAIL no +log%0s=FILE", suffix);
          $finish;
        end
        log_name[branches] = text;
      end
      branches = branches + 1;
      suffix = $sformatf("%0d", branches);
    end
    if (branches == 0) begin
      $display("RESULT: FAIL no +vectors=FILE");
      $finish;
    end
    if (!$value$plusargs("split=%d", split)) split = 0;
    if (!$value$plusargs("parallel=%d", parallel)) parallel = branches;
    if (branches > 1 && split <= 0) begin
      $display("RESULT: FAIL %0d vector files but no +split=CYCLES", branches);
      $finish;
    end
    if (!$value$plusargs("cycles=%d", limit)) limit = 0;
    if (!$value$plusargs("max_failures=%d", max_failures)) max_failures = 0;
    file = $fopen(vectors_name[0], "r");
    if (file == 0) begin
      $display("RESULT: FAIL cannot read %0s", vectors_name[0]);
      $finish;
    end
    fields = $fgets(header, file);
    started = $sae_seconds();
    if ($test$plusargs("random_init")) $display("flops start from seeded random values");

    // Apply at the falling edge, compare 1 ns later, as the top-level testbench does
    while (!window_done && (limit == 0 || cycles < limit) &&
           (max_failures == 0 || failures < max_failures)) begin
      @(negedge clk);

      // The vector files agree up to the split, so every branch reopens its own file at the same place
      if (branches > 1 && cycles == split) begin
        position = $ftell(file);
        branch = $sae_fork(branches, parallel, log_name[1], log_name[2], log_name[3]);
        $fclose(file);
        file = $fopen(vectors_name[branch], "r");
        if (file == 0 || $fseek(file, position, 0) != 0) begin
          fail("cannot reopen the branch vectors");
          window_done = 1;
        end
        $display("branch %0d of %0d continues from cycle %0d with %0s", branch, branches, cycles,
                 vectors_name[branch]);
      end

      if (!window_done) begin
        fields = $fscanf(file, " %c %d %b %h %h %b %h %b %h %b %h %h %b %b %h %b",
                         kind, window, v_rst_n, v_lane_data, v_lane_valid, v_fc_valid, v_fc_cmd, v_awvalid,
                         v_awaddr, v_wvalid, v_wdata, v_wstrb, v_bready, v_arvalid, v_araddr, v_rready);
        if (fields != 16) begin
          if (fields > 0 || !$feof(file)) fail("unreadable vector line");
          window_done = 1;
        end else begin
          fields = $fscanf(file, " %h %h %h %b %b %b %h %h %h %h %b %b %b %b %b %h %h %h %h %h %h",
                           e_data, e_data_care, e_valid, e_sof, e_eof, e_trig_valid, e_trig_bits,
                           e_trig_bits_care, e_trig_bx, e_trig_bx_care, e_awready, e_wready, e_arready,
                           e_bvalid, e_rvalid, e_bresp, e_bresp_care, e_rresp, e_rresp_care, e_rdata,
                           e_rdata_care);
          if (fields != 21) begin
            fail("unreadable vector line");
            window_done = 1;
          end
        end
      end

      if (!window_done) begin
        if (window != 0 && !dumping && vcd_name[branch] != "") begin
          $dumpfile(vcd_name[branch]);
          $dumpvars(0, u_dut);
          dumping = 1;
        end
        if (window == 0 && dumping) window_done = 1;
      end

      if (!window_done) begin
        rst_n = v_rst_n;
        lane_data = v_lane_data;
        lane_valid = v_lane_valid;
        fc_valid = v_fc_valid;
        fc_cmd = v_fc_cmd;
        s_axi_awvalid = v_awvalid;
        s_axi_awaddr = v_awaddr;
        s_axi_wvalid = v_wvalid;
        s_axi_wdata = v_wdata;
        s_axi_wstrb = v_wstrb;
        s_axi_bready = v_bready;
        s_axi_arvalid = v_arvalid;
        s_axi_araddr = v_araddr;
        s_axi_rready = v_rready;
        #1;
        cycles = cycles + 1;
        if (window != 0) window_cycles = window_cycles + 1;
        if (kind == "R") begin
          check_reset;
        end else if (kind == "M") begin
          check_model;
          model_cycles = model_cycles + 1;
        end
        if (cycles % 250 == 0) begin
          $display("[%t] %0d cycles, %0d failures, %0d s", $realtime, cycles, failures,
                   $sae_seconds() - started);
          $fflush;
        end
      end
    end

    if (dumping) $dumpflush;
    if (max_failures != 0 && failures >= max_failures) $display("stopped after %0d failed checks", failures);
    $display("cycles %0d, compared against the model %0d, in the window %0d, failures %0d, %0d s", cycles,
             model_cycles, window_cycles, failures, $sae_seconds() - started);
    if (vcd_name[branch] != "" && window_cycles == 0)
      fail("no measured window in the vectors");
    if (branches > 1 && cycles <= split)
      fail("the vectors end before the split");
    if (failures == 0 && model_cycles > 0 && (limit == 0 || cycles == limit))
      $display("RESULT: PASS");
    else
      $display("RESULT: FAIL");

    // The first branch waits for the others, so that the run ends with all of them
    if (branches > 1 && cycles > split) begin
      lost = $sae_join();
      if (branch == 0 && lost != 0) $display("%0d other branches ended abnormally", lost);
    end
    $finish;
  end

endmodule
