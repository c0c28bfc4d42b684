// Second frames of one lane for one crossing, and senders that spoil, relabel or drop frames

  // Sender changes by lane and sender crossing index (key lane + 8 * index)
  int  repeat_label[int];   // header BX of a frame that still carries a correct CRC
  bit  repeat_flip[int];    // header bit 0 flipped on the link, so the CRC fails
  bit [7:0] repeat_dead;    // lanes that send nothing

  bit  repeat_watch;
  int  repeat_masks[int];
  int  repeat_cases;

  // Applied after the senders' words of the cycle are on the lanes
  always @(negedge clk) begin
    #0.5ns;
    for (int l = 0; l < int'(N_LANES); l++) begin
      int sent;
      int key;
      if (repeat_dead[l]) begin
        lane_data[l] = 16'h0;
        lane_valid[l] = 1'b0;
        continue;
      end
      sent = tick - lanes.delay[l] - lanes.start_cycle;
      if (!lanes.active || sent < 0) continue;
      key = l + 8 * (sent / 10);
      if (repeat_label.exists(key)) begin
        sae_crossing x;
        logic [15:0] header;
        logic [15:0] crc;
        x = lanes.crossing(sent / 10);
        header = {4'hA, 12'(repeat_label[key])};
        crc = crc16_word(16'hFFFF, header);
        for (int i = 0; i < 8; i++) crc = crc16_word(crc, x.energy[8 * l + i]);
        if (sent % 10 == 0) lane_data[l] = header;
        if (sent % 10 == 9) lane_data[l] = x.crc_error[l] ? crc ^ 16'h0100 : crc;
      end
      if (repeat_flip.exists(key) && sent % 10 == 0) lane_data[l][0] = ~lane_data[l][0];
    end
  end

  // Lane error masks of the full frames the design sends, by BX
  always @(negedge clk) begin
    #1ns;
    if (repeat_watch && running && out_sof && out_data[1][7:6] != 2'd3)
      repeat_masks[int'(out_data[0][11:0])] = int'(out_data[1][15:8]);
  end

  function automatic int repeat_sending(int l);
    return (tick - lanes.start_cycle - lanes.delay[l]) / 10;
  endfunction

  function automatic int repeat_bx(int index);
    return int'((lanes.first_bx + 32'(index)) % ORBIT_LEN);
  endfunction

  // Lane 0 leads the latest lane by lead cycles, and the other lanes lie between them
  task automatic repeat_place(int lead);
    int base = $urandom_range(8, 3);
    int latest = $urandom_range(N_LANES - 1, 1);
    latency_armed = 0;
    repeat_label.delete();
    repeat_flip.delete();
    start_lanes(0, 3300 + $urandom_range(150, 0));
    lanes.pattern.kind = 2;
    lanes.pattern.occupancy = 100;
    lanes.delay[0] = base;
    for (int l = 1; l < int'(N_LANES); l++) lanes.delay[l] = base + $urandom_range(lead, 0);
    lanes.delay[latest] = base + lead;
    wait_crossings(2);
    fast_command(2);
    wait_aligned();
    $display("deskew repeat: lane 0 leads by %0d, delays %p", lead, lanes.delay);
  endtask

  task automatic repeat_check(int bx, bit flagged, string what);
    int expected = flagged ? 1 : 0;
    if (!repeat_masks.exists(bx)) begin
      sae_checks::check(0, $sformatf("%s: no frame of bx %0d", what, bx));
      return;
    end
    sae_checks::check(repeat_masks[bx] == expected, $sformatf("%s: bx %0d lane error mask %02h, expected %02h", what,
                                                              bx, repeat_masks[bx], expected));
  endtask

  // One case on lane 0, from a frame t a few crossings ahead whose BX b is even
  //   kind 0: frame b+1 with header bit 0 flipped reads b and fails its CRC
  //   kind 1: frame b with header bit 0 flipped reads b+1 and fails, frame b+1 is good
  //   kind 2: frame b+step sent as b with a correct CRC, after the good frame b
  //   kind 3 to 5: frame b sent as b+2, then the true b+2 with a bad CRC, a lost word or good
  task automatic repeat_case(int lead, int kind, int step = 0);
    int t = repeat_sending(0) + 3;
    int b;
    string what;
    if (repeat_bx(t) % 2 != 0) t++;
    b = repeat_bx(t);
    what = $sformatf("lane 0 %0d cycles early, case %0d step %0d, bx %0d", lead, kind, step, b);
    repeat_masks.delete();
    case (kind)
      0: repeat_flip[8 * (t + 1)] = 1;
      1: repeat_flip[8 * t] = 1;
      2: repeat_label[8 * (t + step)] = b;
      default: begin
        sae_crossing x = lanes.crossing(t + 2);
        repeat_label[8 * t] = (b + 2) % ORBIT_LEN;
        if (kind == 3) x.crc_error[0] = 1;
        if (kind == 4) begin
          x.lost[0] = 1;
          x.lost_word[0] = $urandom_range(8, 1);
        end
      end
    endcase
    repeat_watch = 1;
    wait_crossings(22);
    repeat_watch = 0;
    case (kind)
      0: begin
        repeat_check(b, 0, what);
        repeat_check((b + 1) % ORBIT_LEN, 1, what);
      end
      1: begin
        repeat_check(b, 1, what);
        repeat_check((b + 1) % ORBIT_LEN, 0, what);
      end
      2: begin
        repeat_check(b, 0, what);
        for (int i = 1; i < step; i++) repeat_check((b + i) % ORBIT_LEN, 0, what);
        repeat_check((b + step) % ORBIT_LEN, 1, what);
      end
      default: begin
        repeat_check(b, 1, what);
        repeat_check((b + 1) % ORBIT_LEN, 0, what);
        repeat_check((b + 2) % ORBIT_LEN, 0, what);
      end
    endcase
    repeat_cases++;
  endtask

  task automatic test_deskew_repeat();
    int leads[4] = '{0, 8, 14, 20};
    bring_up(20);

    // lane 0 25 to 38 cycles ahead, so its frames wait up to four periods for the read-out
    for (int lead = 25; lead <= 38; lead++) begin
      repeat_place(lead);
      repeat_case(lead, 0);
      repeat_case(lead, 1);
      // a second frame with its header in the period of b or earlier, the last ones
      // with the CRC word after phase 9
      for (int step = 1; 10 * step <= lead + 9; step++) repeat_case(lead, 2, step);
    end

    // a frame labelled two crossings ahead is accepted only within four periods
    foreach (leads[i]) begin
      repeat_place(leads[i]);
      for (int kind = 3; kind <= 5; kind++) repeat_case(leads[i], kind);
    end
    $display("deskew repeat: %0d cases", repeat_cases);
    read_counters();
  endtask
