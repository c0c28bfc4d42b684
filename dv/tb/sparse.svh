// Encoder runs at low channel occupancy, with crossings built by the testbench

  int unsigned sparse_ped[64];
  int unsigned sparse_gain[64];
  int unsigned sparse_qoffset;
  int sparse_next;
  int sparse_crossings;
  int sparse_hits;
  int sparse_active;
  int sparse_empty;
  int sparse_zero_cycles;
  int sparse_cycles;
  int sparse_run;
  int sparse_longest_run;

  // Known calibration, so that the testbench can tell which channels quantize to nonzero
  task automatic sparse_calibrate();
    // Every frame carries calibrated energies, so the lanes send zeros around these
    // writes. The crossing that a write reaches first is left open by the specification.
    lanes.pattern.kind = 0;
    lanes.pattern.occupancy = 0;
    config_write(32'h0008, 32'h1);
    wait_crossings(15);
    for (int ch = 0; ch < int'(CHANNELS); ch++) begin
      sparse_ped[ch] = $urandom_range(80, 20);
      sparse_gain[ch] = $urandom_range(400, 180);
      void'(post(1, 32'h1400 + 32'(4 * ch), 32'(sparse_ped[ch])));
      void'(post(1, 32'h1500 + 32'(4 * ch), 32'(sparse_gain[ch])));
    end
    sparse_qoffset = $urandom_range(4, 0);
    void'(post(1, 32'h1600, 32'(sparse_qoffset)));
    drain_axi();
    wait_crossings(2);
    config_write(32'h0008, 32'h0);
  endtask

  function automatic int sparse_bitlen(longint unsigned value);
    int length = 0;
    while (value != 0) begin
      length++;
      value >>= 1;
    end
    return length;
  endfunction

  // Activations of one crossing as the specification computes them
  function automatic void sparse_activations(logic [15:0] energy[64], output int activation[64]);
    longint unsigned calibrated[64];
    longint unsigned sum = 0;
    int exponent;
    for (int ch = 0; ch < int'(CHANNELS); ch++) begin
      longint unsigned above = energy[ch] > sparse_ped[ch] ? energy[ch] - sparse_ped[ch] : 0;
      calibrated[ch] = (above * sparse_gain[ch] + 128) >> 8;
      if (calibrated[ch] > 65535) calibrated[ch] = 65535;
      sum += calibrated[ch];
    end
    exponent = sparse_bitlen(sum) - 7 - int'(sparse_qoffset);
    if (exponent < 0) exponent = 0;
    if (exponent > 15) exponent = 15;
    for (int ch = 0; ch < 64; ch++) begin
      longint unsigned value = 0;
      if (ch < int'(CHANNELS)) begin
        longint unsigned rest = calibrated[ch] & ((64'd1 << exponent) - 1);
        longint unsigned half = exponent == 0 ? 0 : 64'd1 << (exponent - 1);
        value = calibrated[ch] >> exponent;
        if (exponent > 0 && (rest > half || (rest == half && value[0]))) value++;
        if (value > 127) value = 127;
      end
      activation[ch] = int'(value);
    end
  endfunction

  // Hands the senders one crossing and counts its nonzero operand cycles
  function automatic void sparse_put(logic [15:0] energy[64]);
    sae_crossing x = new();
    int activation[64];
    x.bx = (lanes.first_bx + int'(sparse_next)) % ORBIT_LEN;
    x.energy = energy;
    lanes.sent[sparse_next] = x;
    sparse_next++;

    sparse_activations(energy, activation);
    sparse_crossings++;
    for (int ch = 0; ch < int'(CHANNELS); ch++) begin
      if (energy[ch] != 0) sparse_active++;
      if (activation[ch] != 0) sparse_hits++;
    end
    if (activation.sum() == 0) sparse_empty++;
    for (int k = 0; k < int'(N_LANES); k++) begin
      bit zero = 1;
      for (int r = 0; r < 8; r++) if (activation[8 * k + r] != 0) zero = 0;
      sparse_cycles++;
      if (zero) begin
        sparse_zero_cycles++;
        sparse_run++;
        if (sparse_run > sparse_longest_run) sparse_longest_run = sparse_run;
      end else begin
        sparse_run = 0;
      end
    end
  endfunction

  // Raw energies of a channel left out: zero or at most its pedestal
  function automatic logic [15:0] sparse_quiet(int ch);
    return $urandom_range(1, 0) != 0 ? 16'($urandom_range(sparse_ped[ch], 0)) : 16'h0;
  endfunction

  function automatic logic [15:0] sparse_hit(int ch);
    return 16'(sparse_ped[ch] + $urandom_range(4000, 1500));
  endfunction

  // First sender crossing that no lane has asked for yet
  function automatic int sparse_first_free();
    return (tick - lanes.start_cycle) / 10 + 2;
  endfunction

  task automatic test_sparse();
    int crossings;
    int lone;
    int percent;
    int first;
    int random_hits;
    if (!$value$plusargs("crossings=%d", crossings)) crossings = 1000;
    if (!$value$plusargs("lone=%d", lone)) lone = 0;
    if (!$value$plusargs("occupancy=%d", percent)) percent = 5;
    bring_up(30);
    sparse_calibrate();
    wait_crossings(15);

    // Random channels hit with the given probability
    sparse_next = sparse_first_free();
    first = sparse_next;
    for (int k = 0; k < crossings; k++) begin
      logic [15:0] energy[64];
      for (int ch = 0; ch < 64; ch++)
        energy[ch] = ch >= int'(CHANNELS) ? 16'h0 : $urandom_range(99, 0) < percent ? sparse_hit(ch) : sparse_quiet(ch);
      sparse_put(energy);
    end
    random_hits = sparse_hits;

    // One lone channel of the first operand cycle, the other cycles all zero
    for (int k = 0; k < lone; k++) begin
      logic [15:0] energy[64];
      int ch = $urandom_range(7, 0);
      for (int c = 0; c < 64; c++) energy[c] = c >= int'(CHANNELS) || k % 2 == 0 ? 16'h0 : sparse_quiet(c);
      if (k % 5 != 4) energy[ch] = sparse_hit(ch);
      sparse_put(energy);
    end

    wait_crossings(sparse_next - first + 14);
    $display("sparse: %0d crossings, nonzero activations %0d of %0d (%0d per mille), nonzero energies %0d, all-zero crossings %0d",
             sparse_crossings, sparse_hits, sparse_crossings * int'(CHANNELS),
             sparse_hits * 1000 / (sparse_crossings * int'(CHANNELS)), sparse_active, sparse_empty);
    $display("sparse: all-zero layer-one operand cycles %0d of %0d, longest run %0d", sparse_zero_cycles,
             sparse_cycles, sparse_longest_run);
    if (crossings > 0)
      sae_checks::check(random_hits >= crossings * int'(CHANNELS) * percent / 200 &&
                        random_hits <= crossings * int'(CHANNELS) * percent * 3 / 200,
                        $sformatf("%0d nonzero activations over %0d crossings at %0d%%", random_hits, crossings,
                                  percent));
    sae_checks::check(sparse_longest_run >= int'(N_LANES) * 2, "no long run of all-zero operand cycles");

    config_write(32'h0008, 32'h1);
    wait_crossings(12);
    read_counters();
  endtask
