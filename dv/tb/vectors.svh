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

  // Calibration as the model holds it, for the testbench's own view of the activations
  int unsigned power_pedestal[64];
  int unsigned power_gain[64];
  int unsigned power_qoffset;
  int          power_hits[int];

  task automatic read_calibration();
    int data;
    int mask;
    for (int ch = 0; ch < int'(CHANNELS); ch++) begin
      void'(sae_dpi_read(32'h1400 + 32'(4 * ch), data, mask));
      power_pedestal[ch] = 32'(data) & 32'hFFFF;
      void'(sae_dpi_read(32'h1500 + 32'(4 * ch), data, mask));
      power_gain[ch] = 32'(data) & 32'hFFF;
    end
    void'(sae_dpi_read(32'h1600, data, mask));
    power_qoffset = 32'(data) & 32'hF;
  endtask

  function automatic int unsigned calibrated(int ch, logic [15:0] raw);
    longint unsigned energy;
    if (int'(raw) <= int'(power_pedestal[ch])) return 0;
    energy = ((longint'(raw) - longint'(power_pedestal[ch])) * longint'(power_gain[ch]) + 128) >> 8;
    return energy > 65535 ? 65535 : 32'(energy);
  endfunction

  // Channels whose activation after the shared exponent is nonzero
  function automatic int nonzero_activations(logic [15:0] energy[64]);
    int unsigned calibrated_energy[64];
    int unsigned sum = 0;
    int length = 0;
    int exponent;
    int count = 0;
    for (int ch = 0; ch < int'(CHANNELS); ch++) begin
      calibrated_energy[ch] = calibrated(ch, energy[ch]);
      sum += calibrated_energy[ch];
    end
    for (int b = 0; b < 32; b++) if ((sum >> b) != 0) length = b + 1;
    exponent = length - 7 - int'(power_qoffset);
    exponent = exponent < 0 ? 0 : exponent > 15 ? 15 : exponent;
    for (int ch = 0; ch < int'(CHANNELS); ch++) begin
      int unsigned quotient = calibrated_energy[ch] >> exponent;
      int unsigned rest = calibrated_energy[ch] - (quotient << exponent);
      if (exponent > 0 && (rest > (1 << (exponent - 1)) || (rest == (1 << (exponent - 1)) && quotient[0])))
        quotient++;
      if (quotient != 0) count++;
    end
    return count;
  endfunction

  // A crossing with exactly the given number of hit channels. A hit gets a calibrated energy in
  // [level, 2 * level), so it stays above half the mean, which keeps its activation nonzero at
  // every QOFFSET. The other channels stay at or below their pedestal and calibrate to 0.
  function automatic sae_crossing occupancy_crossing(int index, int hits);
    sae_crossing x = new();
    int order[64];
    int unsigned level = $urandom_range(6000, 512);
    x.bx = (lanes.first_bx + 32'(index)) % ORBIT_LEN;
    for (int ch = 0; ch < 64; ch++) begin
      order[ch] = ch;
      x.energy[ch] = 16'h0;
    end
    for (int ch = int'(CHANNELS) - 1; ch > 0; ch--) begin
      int other = $urandom_range(ch, 0);
      int kept = order[ch];
      order[ch] = order[other];
      order[other] = kept;
    end
    for (int ch = 0; ch < int'(CHANNELS); ch++) x.energy[ch] = 16'($urandom_range(power_pedestal[ch], 0));
    for (int i = 0; i < hits; i++) begin
      int ch = order[i];
      int unsigned target = $urandom_range(2 * level - 1, level);
      int unsigned raw;
      sae_checks::check(power_gain[ch] != 0, $sformatf("channel %0d has gain 0 and cannot be hit", ch));
      if (power_gain[ch] == 0) continue;
      raw = power_pedestal[ch] + (target * 256 + power_gain[ch] - 1) / power_gain[ch];
      x.energy[ch] = raw > 65535 ? 16'hFFFF : 16'(raw);
    end
    for (int l = 0; l < 8; l++) begin
      x.crc_error[l] = 0;
      x.lost[l] = 0;
      x.lost_word[l] = 1;
    end
    return x;
  endfunction

  // Queues the crossings of the window ahead of the senders. Hits follow occupancy * channels / 100
  // on average, spread evenly, so that any 200 crossings in a row give the exact fraction.
  task automatic queue_occupancy(int occupancy, int count);
    int first = (tick - lanes.start_cycle) / 10 + 3;
    for (int c = 0; c < count; c++) begin
      int hits = ((c + 1) * occupancy * int'(CHANNELS)) / 100 - (c * occupancy * int'(CHANNELS)) / 100;
      if (lanes.sent.exists(first + c)) continue;
      lanes.sent[first + c] = occupancy_crossing(first + c, hits);
      power_hits[first + c] = hits;
    end
  endtask

  // Bring-up, then one mode and occupancy held for the measured window. The exact pattern gives
  // every crossing the requested share of channels with a nonzero activation. The mixed pattern
  // is the shower, noise and pile-up mix that earlier windows used.
  task automatic test_power();
    int mode;
    int occupancy;
    int window;
    string pattern;
    int latest = 0;
    longint nonzero = 0;
    if (!$value$plusargs("power_mode=%d", mode)) mode = 0;
    if (!$value$plusargs("occupancy=%d", occupancy)) occupancy = 100;
    if (!$value$plusargs("window=%d", window)) window = 200;
    if (!$value$plusargs("pattern=%s", pattern)) pattern = "exact";
    sae_checks::check(pattern == "exact" || pattern == "mixed", {"unknown power pattern ", pattern});
    power_bring_up();
    $display("bring-up done in cycle %0d", cycle);

    read_calibration();
    if (pattern == "mixed") begin
      lanes.pattern.kind = 4;
      lanes.pattern.occupancy = occupancy;
    end else begin
      queue_occupancy(occupancy, window + 60);
    end
    config_write(32'h0008, 32'(mode));
    wait_crossings(15);

    // the latest lane sends the newest crossing that every lane has started
    for (int l = 0; l < int'(N_LANES); l++) if (lanes.delay[l] > latest) latest = lanes.delay[l];
    vectors_window = 1;
    for (int c = 0; c < window; c++) begin
      int index = (tick - latest - lanes.start_cycle) / 10;
      sae_crossing x = lanes.crossing(index);
      int count = nonzero_activations(x.energy);
      nonzero += longint'(count);
      if (pattern == "exact")
        sae_checks::check(power_hits.exists(index) && count == power_hits[index],
                          $sformatf("crossing %0d has %0d nonzero activations", index, count));
      wait_crossings(1);
    end
    vectors_window = 0;
    $display("occupancy: %0d crossings, %0.3f of %0d channels nonzero", window, real'(nonzero) / window,
             CHANNELS);
    wait_cycles(2);
  endtask
