// Stimulus and model expectations for the gate-level replay, and the power scenario

  int          vectors_file;
  bit          vectors_window;
  logic [3:0][15:0] vectors_data;
  logic [3:0][15:0] vectors_data_care;
  logic [3:0]  vectors_valid;
  logic        vectors_sof;
  logic        vectors_eof;
  logic        vectors_trig_valid;
  logic [1:0]  vectors_trig_bits;
  logic [1:0]  vectors_trig_bits_care;
  logic [11:0] vectors_trig_bx;
  logic [11:0] vectors_trig_bx_care;
  logic [1:0]  vectors_bresp;
  logic [1:0]  vectors_bresp_care;
  logic [1:0]  vectors_rresp;
  logic [1:0]  vectors_rresp_care;
  logic [31:0] vectors_rdata;
  logic [31:0] vectors_rdata_care;

  initial begin
    string name;
    vectors_data = '0;
    vectors_data_care = '0;
    vectors_valid = '0;
    {vectors_sof, vectors_eof, vectors_trig_valid, vectors_trig_bits, vectors_trig_bits_care} = '0;
    {vectors_trig_bx, vectors_trig_bx_care} = '0;
    {vectors_bresp, vectors_bresp_care, vectors_rresp, vectors_rresp_care} = '0;
    {vectors_rdata, vectors_rdata_care} = '0;
    if ($value$plusargs("vectors=%s", name)) begin
      vectors_file = $fopen(name, "w");
      if (vectors_file == 0) $fatal(1, "cannot write %s", name);
      $fdisplay(vectors_file, "# sae_top vectors, %0d lanes", N_LANES);
    end
  end

  // Called from sample_frames once the care masks of the cycle are known
  function automatic void vectors_expect(int e_data[4], int e_valid, int e_sof, int e_eof, int e_trig_valid,
                                         int e_trig_bits, int e_trig_bx);
    for (int lane = 0; lane < 4; lane++) begin
      vectors_data[lane] = 16'(e_data[lane]);
      vectors_data_care[lane] = 16'hFFFF;
    end
    vectors_valid = 4'(e_valid);
    vectors_sof = e_sof[0];
    vectors_eof = e_eof[0];
    vectors_trig_valid = e_trig_valid[0];
    vectors_trig_bits = 2'(e_trig_bits);
    vectors_trig_bx = 12'(e_trig_bx);
    vectors_trig_bx_care = e_trig_valid != 0 ? 12'hFFF : 12'h000;
    vectors_trig_bits_care = e_trig_valid != 0 ? 2'b11 : 2'b00;
  endfunction

  // Called when a response handshake completes; a racing write may answer OKAY or SLVERR
  function automatic void vectors_response(sae_axi_op op);
    if (op.write) begin
      vectors_bresp = 2'(op.lenient ? 0 : op.exp_resp);
      vectors_bresp_care = op.lenient ? 2'b01 : op.check ? 2'b11 : 2'b00;
    end else begin
      vectors_rresp = 2'(op.exp_resp);
      vectors_rresp_care = op.check ? 2'b11 : 2'b00;
      vectors_rdata = op.exp_data;
      vectors_rdata_care = (op.check && op.exp_resp == 0) ? op.exp_mask : 32'h0;
    end
  endfunction

  // One line per cycle: kind (R reset, M model, N none), window, inputs, expected outputs
  function automatic void vectors_cycle();
    string kind;
    if (vectors_file == 0) return;
    kind = running ? "M" : (!rst_n || releasing) ? "R" : "N";
    $fdisplay(vectors_file,
              "%s %0d %b %h %h %b %h %b %h %b %h %h %b %b %h %b  %h %h %h %b %b %b %h %h %h %h  %b %b %b %b %b  %h %h %h %h %h %h",
              kind, vectors_window, rst_n, lane_data, lane_valid, fc_valid, fc_cmd, s_axi_awvalid, s_axi_awaddr,
              s_axi_wvalid, s_axi_wdata, s_axi_wstrb, s_axi_bready, s_axi_arvalid, s_axi_araddr, s_axi_rready,
              vectors_data, vectors_data_care, vectors_valid, vectors_sof, vectors_eof, vectors_trig_valid,
              vectors_trig_bits, vectors_trig_bits_care, vectors_trig_bx, vectors_trig_bx_care,
              s_axi_awready, s_axi_wready, s_axi_arready, s_axi_bvalid, s_axi_rvalid,
              vectors_bresp, vectors_bresp_care, vectors_rresp, vectors_rresp_care, vectors_rdata,
              vectors_rdata_care);
    vectors_bresp_care = 2'b00;
    vectors_rresp_care = 2'b00;
    vectors_rdata_care = 32'h0;
  endfunction

  // Bring-up for the power windows, kept short because the netlist runs at a few cycles per second.
  // The weights load while the lanes align, and the senders start so that the orbit wrap, and with
  // it the bank swap, comes just after the load.
  task automatic power_bring_up();
    int swap_armed;
    reset_design(4);
    lanes.active = 0;
    rush = 1;
    configure_random();
    make_image(1, 0, 0);
    start_lanes(20, 3386);
    load_image(1, 1);
    write_reg(32'h0018, 32'h1);
    wait_aligned();
    swap_armed = cycle;
    wait_swap();
    sae_checks::check(cycle - swap_armed < 1500, "bank swap waited for a later orbit");
    rush = 0;
  endtask

  // Bring-up, then one mode and occupancy held for the measured window
  task automatic test_power();
    int mode;
    int occupancy;
    int window;
    if (!$value$plusargs("power_mode=%d", mode)) mode = 0;
    if (!$value$plusargs("occupancy=%d", occupancy)) occupancy = 100;
    if (!$value$plusargs("window=%d", window)) window = 200;
    power_bring_up();
    $display("bring-up done in cycle %0d", cycle);

    lanes.pattern.kind = 4;
    lanes.pattern.occupancy = occupancy;
    config_write(32'h0008, 32'(mode));
    wait_crossings(15);

    vectors_window = 1;
    wait_crossings(window);
    vectors_window = 0;
    wait_cycles(2);
  endtask
