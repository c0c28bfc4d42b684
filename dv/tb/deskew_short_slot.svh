// A frame of a short crossing that arrives after its short period, and the same BX in
// the same deskew slot eight periods later

  int  short_slot_rounds;
  int  short_slot_stale;

  // Words of the zero-suppression frame of BX 7 after the orbit-zero, on four output lanes
  bit  short_slot_capture;
  int  short_slot_cycle = -1;
  logic [15:0] short_slot_words[40];

  always @(negedge clk) begin
    #1ns;
    if (short_slot_capture && running) begin
      if (short_slot_cycle < 0 && out_sof && out_data[0] == 16'h5007 && out_data[1][7:6] == 2'd1)
        short_slot_cycle = 0;
      if (short_slot_cycle >= 0 && short_slot_cycle < 10) begin
        for (int lane = 0; lane < 4; lane++) short_slot_words[4 * short_slot_cycle + lane] = out_data[lane];
        short_slot_cycle++;
      end
    end
  end

  // Payload of a zero-suppression frame with unity gains, zero pedestals and ZS_THR 0,
  // from the senders' raw energies of the enabled lanes
  function automatic bit short_slot_payload(sae_crossing x, bit [7:0] enabled);
    int hits = 0;
    bit ok = 1;
    logic [15:0] map[4] = '{default: 16'h0};
    for (int ch = 0; ch < int'(CHANNELS); ch++)
      if (enabled[ch / 8] && x.energy[ch] != 0) begin
        map[ch / 16][ch % 16] = 1'b1;
        if (hits < 32 && short_slot_words[7 + hits] != x.energy[ch]) ok = 0;
        hits++;
      end
    if (short_slot_words[2] != 16'(hits)) ok = 0;
    for (int i = 0; i < 4; i++) if (short_slot_words[3 + i] != map[i]) ok = 0;
    return ok;
  endfunction

  // The senders go back eight crossings after label 7, as the schedule does at an orbit-zero
  // in the period of BX 7. With crc_errors set, labels 0 to 6 of the second pass fail their
  // CRC on every lane, so that only the second BX 7 can be used.
  task automatic short_slot_renumber(bit crc_errors, output int seven);
    int now = slots_sending();
    seven = now + int'((7 + ORBIT_LEN - repeat_bx(now)) % ORBIT_LEN);
    for (int k = now; k <= seven; k++) void'(lanes.crossing(k));
    lanes.first_bx = (lanes.first_bx + ORBIT_LEN - 8) % ORBIT_LEN;
    for (int k = seven + 1; k <= seven + 8; k++) begin
      sae_crossing x = lanes.crossing(k);
      if (crc_errors && k < seven + 8) x.crc_error = '{default: 1};
    end
  endtask

  task automatic short_slot_poll(int bx, int phase_from, int phase_to, int bound, string what);
    int limit = cycle + bound;
    do begin
      wait_cycles(1);
      #0.5ns;
    end while (!(sae_dpi_info(INFO_BX) == bx && sae_dpi_info(INFO_PHASE) >= phase_from &&
                 sae_dpi_info(INFO_PHASE) <= phase_to) && cycle < limit);
    sae_checks::check(cycle < limit, $sformatf("%s: the schedule never reached phase %0d of bx %0d", what, phase_from,
                                               bx));
  endtask

  // One lane distance cycles behind the others carries the schedule, and is disabled
  // before a resync in the period of BX q. The move to the earlier schedule comes after
  // the period P that ends 60 cycles after the resync's period start (70 for a move of one
  // or two cycles) and gives short periods up to BX 7. An orbit-zero from the period of P
  // turns the first full period after them into BX 0, and the senders follow, so the full
  // period of BX 7 eight periods after the short one reads the same slot.
  task automatic short_slot_round(int distance, bit crc_errors);
    bit [7:0] all_lanes = 8'((1 << N_LANES) - 1);
    int latest;
    int short_periods;
    int added;
    int quiet = distance <= 2 ? 7 : 6;
    int last_full;
    int resync_bx;
    int resync_cycle;
    int zero_at = -1;
    int shorts_before;
    int seven;
    bit [7:0] enabled;
    bit fresh;
    bit stale;
    string what;

    earlier_move(distance, short_periods, added);
    last_full = 7 - short_periods;
    resync_bx = (last_full - quiet + ORBIT_LEN) % ORBIT_LEN;
    what = $sformatf("earlier by %0d, %s", distance, crc_errors ? "bx 0 to 6 spoilt" : "every bx good");
    late_schedule(distance, latest);
    latency_armed = 0;
    enabled = all_lanes & ~(8'(1) << latest);
    config_write(32'h0010, 32'(enabled));
    reference_lanes = enabled;

    short_slot_poll(resync_bx, 1, 4, 10 * ORBIT_LEN, what);
    short_slot_renumber(crc_errors, seven);
    fast_command(1);
    resync_cycle = cycle;
    slots_record_bx.delete();
    slots_record_mask.delete();
    slots_record_realign.delete();
    slots_record = 1;
    slots_watch = 1;
    shorts_before = short_frames;
    short_slot_cycle = -1;
    short_slot_capture = 0;

    short_slot_poll(last_full, 1, 4, 200, what);
    fast_command(0);
    short_slot_poll(0, 0, 0, 200, what);
    short_slot_capture = 1;
    while (sae_dpi_info(INFO_LAST_MOVE) < resync_cycle && cycle < resync_cycle + 300) wait_cycles(1);
    sae_checks::check(sae_dpi_info(INFO_LAST_MOVE) > resync_cycle, $sformatf("%s: the model made no move", what));
    $display("short slot: %s, lane %0d left out, resync in cycle %0d, first full period after the move in cycle %0d",
             what, latest, resync_cycle, sae_dpi_info(INFO_LAST_MOVE));
    wait_cycles(LATENCY + 2);
    latency_armed = 1;
    wait_crossings(12);
    slots_record = 0;
    slots_watch = 0;
    short_slot_capture = 0;

    sae_checks::check(short_frames - shorts_before == short_periods,
                      $sformatf("%s: %0d short frames, %0d expected", what, short_frames - shorts_before,
                                short_periods));
    foreach (slots_record_bx[i])
      if (zero_at < 0 && slots_record_bx[i] == 0 && slots_record_realign[i]) zero_at = i;
    sae_checks::check(zero_at > 0 && slots_record_bx[zero_at - 1] == last_full && slots_record_bx.size() >= zero_at + 8,
                      $sformatf("%s: frames %p, bx 0 with realign at %0d", what, slots_record_bx, zero_at));
    if (zero_at > 0 && slots_record_bx.size() >= zero_at + 8)
      for (int i = 0; i < 8; i++) begin
        int expected = crc_errors && i < 7 ? int'(enabled) : 0;
        sae_checks::check(slots_record_bx[zero_at + i] == i && slots_record_mask[zero_at + i] == expected,
                          $sformatf("%s: frame bx %0d after the orbit-zero, lane error mask %02h, expected %02h", what,
                                    slots_record_bx[zero_at + i], slots_record_mask[zero_at + i], expected));
      end

    // the frame must carry the new frames of BX 7, not those of its short period
    fresh = short_slot_cycle == 10 && short_slot_payload(lanes.crossing(seven + 8), enabled);
    stale = short_slot_cycle == 10 && short_slot_payload(lanes.crossing(seven), enabled);
    sae_checks::check(fresh, $sformatf("%s: the frame of bx 7 after the orbit-zero carries %s", what,
                                       stale ? "the energies of the short period's frames of bx 7" :
                                       short_slot_cycle == 10 ? "neither frame of bx 7" : "no frame"));
    if (stale) short_slot_stale++;
    short_slot_rounds++;
  endtask

  task automatic test_deskew_short_slot();
    int distances[6] = '{1, 9, 10, 25, 39, 49};
    bring_up(20);
    lanes.pattern.kind = 2;
    lanes.pattern.occupancy = 100;

    // raw energies reach the frames unchanged
    config_write(32'h0008, 32'h1);
    config_write(32'h000C, 32'h4);
    for (int ch = 0; ch < int'(CHANNELS); ch++) begin
      void'(post(1, 32'h1400 + 32'(4 * ch), 32'h0));
      void'(post(1, 32'h1500 + 32'(4 * ch), 32'd256));
    end
    void'(post(1, 32'h1814, 32'h0));
    // eight bad frames in a row keep a lane locked
    void'(post(1, 32'h1004, 32'd15));
    drain_axi();

    foreach (distances[i])
      for (int spoil = 1; spoil >= 0; spoil--) short_slot_round(distances[i], spoil != 0);
    $display("short slot: %0d rounds, %0d frames of bx 7 with the short period's energies", short_slot_rounds,
             short_slot_stale);
    quiet_lanes();
    read_counters();
  endtask
