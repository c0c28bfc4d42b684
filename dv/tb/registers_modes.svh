// Register files in every mode, with each idle unit's clock enable cleared in turn

  int          sweep_mode;
  logic [4:0]  sweep_enables;
  logic [7:0]  sweep_lane_en;
  bit          sweep_lanes_off;
  int          sweep_steps;
  int          sweep_writes;
  int          sweep_reads;
  logic [31:0] sweep_saved[int];

  function automatic logic [7:0] all_lanes();
    return 8'((1 << N_LANES) - 1);
  endfunction

  function automatic bit calibration_address(logic [31:0] addr);
    return addr >= 32'h1400 && addr <= 32'h1600;
  endfunction

  // Every register of the map, and one hole per region that must answer DECERR
  function automatic void sweep_addresses(ref logic [31:0] addresses[$]);
    for (int a = 'h000; a <= 'h024; a += 4) addresses.push_back(32'(a));
    for (int a = 'h400; a <= 'h434; a += 4) addresses.push_back(32'(a));
    for (int a = 'h800; a <= 'h818; a += 4) addresses.push_back(32'(a));
    for (int a = 'h1000; a <= 'h100C; a += 4) addresses.push_back(32'(a));
    for (int l = 0; l < int'(N_LANES); l++)
      for (int r = 0; r < 6; r++) addresses.push_back(32'h1100 + 32'(32 * l + 4 * r));
    for (int ch = 0; ch < int'(CHANNELS); ch++) begin
      addresses.push_back(32'h1400 + 32'(4 * ch));
      addresses.push_back(32'h1500 + 32'(4 * ch));
    end
    if (CHANNELS < 64) addresses.push_back(32'h1400 + 32'(4 * CHANNELS));
    addresses.push_back(32'h1600);
    addresses.push_back(32'h1604);
    for (int a = 'h1800; a <= 'h1818; a += 4) addresses.push_back(32'(a));
    for (int a = 'h2000; a <= 'h2018; a += 4) addresses.push_back(32'(a));
  endfunction

  // Value and strobes of the sweep write to one address, or 0 where the write must wait
  function automatic bit sweep_value(logic [31:0] addr, logic [31:0] pattern, output logic [31:0] data,
                                     output logic [3:0] strb);
    data = pattern;
    strb = 4'hF;
    case (addr)
      // MODE, OUT_LANES, LANE_EN and CLK_EN keep their values in the field bits
      32'h008: data = {pattern[31:2], 2'(sweep_mode)};
      32'h00C: data = {pattern[31:3], 3'd2};
      32'h010: data = (pattern & ~32'(all_lanes())) | 32'(sweep_lane_en);
      32'h014: data = {pattern[31:5], sweep_enables};
      // byte 0 left out, so that no swap is armed
      32'h018: strb = 4'hE;
      // Bit 19 is the inverse of bit 18, so a threshold and its complement both stay above
      // the largest score (16 x 128^2 = 0x40000) and no trigger bit or count depends on when
      // the write lands
      32'h1800, 32'h1804: data[19] = ~pattern[18];
      // ZS_THR is taken at the read-out, and only zero suppression uses it
      32'h1814: return sweep_mode != 1 || sweep_lanes_off;
      // QOFFSET only matters in encoder mode
      32'h1600: return sweep_mode != 0 || sweep_lanes_off;
      default: if (calibration_address(addr)) return sweep_lanes_off;
    endcase
    return 1;
  endfunction

  // Pattern whose threshold values both stay above the largest score
  function automatic logic [31:0] sweep_pattern();
    logic [31:0] pattern;
    do pattern = $urandom;
    while (pattern[17:0] == '0 || pattern[17:0] == '1);
    return pattern;
  endfunction

  task automatic sweep_pass(logic [31:0] addresses[$], logic [31:0] pattern);
    int slice;
    int word;
    int shadow = sae_dpi_info(INFO_ACTIVE_BANK) ^ 1;
    bit saved_rush = rush;
    rush = 1;
    foreach (addresses[i]) begin
      logic [31:0] data;
      logic [3:0] strb;
      if (!sweep_value(addresses[i], pattern, data, strb)) continue;
      void'(post(1, addresses[i], data, strb));
      sweep_writes++;
    end

    // one word of each bank, the active one read only
    do begin
      slice = $urandom_range(39, 0);
      word = $urandom_range(9, 0);
    end while (!word_mapped(slice, word));
    void'(post(1, bank_addr(shadow, slice, word, 0), pattern));
    void'(post(1, bank_addr(shadow, slice, word, 1), ~pattern));
    drain_axi();

    foreach (addresses[i]) void'(post(0, addresses[i]));
    for (int half = 0; half < 2; half++) begin
      void'(post(0, bank_addr(shadow, slice, word, half)));
      void'(post(0, bank_addr(shadow ^ 1, slice, word, half)));
    end
    sweep_reads += addresses.size() + 4;
    drain_axi();
    rush = saved_rush;
  endtask

  // The map with the pedestals and gains of eight random channels only
  function automatic void sweep_sample(logic [31:0] addresses[$], ref logic [31:0] sample[$]);
    bit picked[int];
    while (picked.size() < 8) picked[$urandom_range(int'(CHANNELS) - 1, 0)] = 1;
    foreach (addresses[i]) begin
      logic [31:0] a = addresses[i];
      int channel = int'(a[7:2]);
      if (a >= 32'h1400 && a < 32'h1600 && channel < int'(CHANNELS) && !picked.exists(channel)) continue;
      sample.push_back(a);
    end
  endfunction

  // One clock enable setting: every writable register written with a pattern, then with its
  // complement, and every register read back after each
  task automatic sweep_step(logic [31:0] addresses[$], logic [4:0] enables, bit lanes_off, bit every_channel);
    logic [31:0] pattern = sweep_pattern();
    logic [31:0] sample[$];
    if (every_channel) sample = addresses;
    else sweep_sample(addresses, sample);
    sweep_lanes_off = lanes_off;
    if (lanes_off) begin
      config_write(32'h0010, 32'h0);
      sweep_lane_en = 8'h0;
      wait_crossings(2);
    end
    config_write(32'h0014, 32'(enables));
    sweep_enables = enables;
    wait_crossings(1);
    sweep_pass(sample, pattern);
    sweep_pass(sample, ~pattern);
    config_write(32'h0014, 32'h1F);
    sweep_enables = 5'h1F;

    // every lane frame read out after this has passed calibration with its clock on
    if (lanes_off) begin
      wait_crossings(10);
      config_write(32'h0010, 32'(all_lanes()));
      sweep_lane_en = all_lanes();
    end
    sweep_lanes_off = 0;
    sweep_steps++;
  endtask

  task automatic test_registers_modes();
    logic [31:0] addresses[$];
    int modes[3] = '{1, 2, 0};
    bring_up(20);
    sweep_lane_en = all_lanes();
    sweep_enables = 5'h1F;
    sweep_addresses(addresses);
    lanes.pattern.kind = 4;
    lanes.pattern.occupancy = 100;

    // values that the final encoder run should use again
    foreach (addresses[i])
      if (calibration_address(addresses[i]) ||
          addresses[i] inside {32'h1800, 32'h1804, 32'h1808, 32'h1814, 32'h2004}) begin
        logic [31:0] value;
        read_reg(addresses[i], value);
        sweep_saved[int'(addresses[i])] = value;
      end

    // Every channel while the calibration clock is off, eight at random otherwise
    foreach (modes[m]) begin
      sweep_mode = modes[m];
      config_write(32'h0008, 32'(sweep_mode));
      wait_crossings(IDLE_DRAIN);
      if (sweep_mode == 0) begin
        sweep_step(addresses, 5'h1F, 0, 0);
        sweep_step(addresses, 5'h0F, 0, 0);
      end else begin
        sweep_step(addresses, 5'h1B, 0, 0);
        sweep_step(addresses, 5'h17, 0, 0);
      end
      sweep_step(addresses, 5'h1E, 1, 1);
      sweep_step(addresses, 5'h1D, 1, 0);
    end

    // The prescaler count may have taken a PRESCALE write a crossing apart from the model,
    // so PRESCALE 1 brings both back to 0 before the saved values return
    write_reg(32'h1808, 32'h1);
    wait_crossings(3);
    config_write(32'h0008, 32'h1);
    wait_crossings(IDLE_DRAIN);
    config_write(32'h0010, 32'h0);
    wait_crossings(2);
    foreach (sweep_saved[addr]) void'(post(1, 32'(addr), sweep_saved[addr]));
    drain_axi();
    wait_crossings(10);
    config_write(32'h0010, 32'(all_lanes()));
    config_write(32'h0008, 32'h0);
    mixed_traffic(100);
    $display("registers_modes: %0d steps, %0d writes and %0d reads of %0d addresses", sweep_steps, sweep_writes,
             sweep_reads, addresses.size());
    read_counters();
  endtask
