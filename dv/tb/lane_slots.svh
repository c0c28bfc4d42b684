// Deskew slots lane by lane: distinct delays, lane errors, lock losses and lane enables

  int  slots_offset[8];
  bit  slots_feed;
  bit  slots_signature;
  int  slots_error_every;
  int  slots_burst_lane = -1;
  int  slots_burst_from;
  int  slots_burst_to;
  bit  slots_watch;
  bit  slots_record;
  int  slots_record_bx[$];
  int  slots_record_mask[$];
  bit  slots_record_realign[$];

  // Coverage of the run
  int  slots_classes[8][6];
  int  slots_alone[8];
  int  slots_losses[8];
  int  slots_disabled[8];
  int  slots_clean;
  int  slots_stale_frames;
  int  slots_repeats;

  function automatic string slots_list(int values[8], int count = N_LANES);
    string text = "";
    for (int l = 0; l < count; l++) text = {text, $sformatf(" %0d", values[l])};
    return text;
  endfunction

  function automatic int slots_class(int offset);
    return (offset + 9) / 10;
  endfunction

  // Sender crossing that the earliest lane is sending now
  function automatic int slots_sending();
    int earliest;
    int sent;
    earliest = lanes.delay[0];
    for (int l = 1; l < int'(N_LANES); l++) if (lanes.delay[l] < earliest) earliest = lanes.delay[l];
    sent = tick - lanes.start_cycle - earliest;
    return sent < 0 ? 0 : sent / 10;
  endfunction

  // Each lane gets its own energy range, so that a lane read under another lane's
  // index moves hits in the map, the top-12 list and the latent values. Errors go to
  // one lane at a time, a CRC error and then a lost word, with the lane rotating.
  function automatic void slots_make(int index);
    sae_crossing x = new();
    x.bx = (lanes.first_bx + 32'(index)) % ORBIT_LEN;
    lanes.pattern.fill(x.energy);
    if (slots_signature) begin
      bit noise = $urandom_range(3, 0) == 0;
      for (int ch = 0; ch < 64; ch++) x.energy[ch] = noise ? 16'($urandom_range(60, 1)) : 16'h0;
      for (int l = 0; l < int'(N_LANES); l++)
        repeat ($urandom_range(2, 0)) x.energy[8 * l + $urandom_range(7, 0)] = 16'(700 + 500 * l + $urandom_range(400, 0));
    end
    // the header and the CRC word can be lost too
    for (int l = 0; l < 8; l++) x.lost_word[l] = $urandom_range(9, 0);

    if (slots_error_every > 0 && index % slots_error_every == 0) begin
      int turn = index / slots_error_every;
      int victim = (turn / 2) % int'(N_LANES);
      if (turn % 2 == 0) x.crc_error[victim] = 1;
      else x.lost[victim] = 1;
    end
    if (slots_burst_lane >= 0 && index >= slots_burst_from && index < slots_burst_to) x.crc_error[slots_burst_lane] = 1;

    lanes.sent[index] = x;
    if (lanes.sent.exists(index - 40)) lanes.sent.delete(index - 40);
  endfunction

  // Crossings are built a few ahead of the earliest lane, so none is made by the senders
  always @(negedge clk) begin
    if (slots_feed && lanes.active) begin
      int first;
      first = slots_sending();
      for (int k = first; k <= first + 3; k++) if (!lanes.sent.exists(k)) slots_make(k);
    end
  end

  // Lane error masks of the full frames the design sends
  always @(negedge clk) begin
    #1ns;
    if (slots_watch && running && out_sof && out_data[1][7:6] != 2'd3) begin
      int mask;
      mask = int'(out_data[1][15:8]);
      if (mask == 0) slots_clean++;
      for (int l = 0; l < int'(N_LANES); l++) if (mask == 1 << l) slots_alone[l]++;
      if (slots_record) begin
        slots_record_bx.push_back(int'(out_data[0][11:0]));
        slots_record_mask.push_back(mask);
        slots_record_realign.push_back(out_data[1][0]);
      end
    end
  end

  // Offsets from the latest lane, all different. The latest lane rotates, and every
  // other lane takes a distance class j = ceil(offset / 10) that it has not had yet,
  // on a class edge where one is free. One lane can be placed out of the window.
  task automatic slots_plan(int round, bit outside);
    int latest = round % int'(N_LANES);
    int outside_lane = -1;
    bit taken[50];
    taken = '{default: 0};
    taken[0] = 1;
    slots_offset = '{default: 0};
    if (outside) outside_lane = (latest + 1 + $urandom_range(N_LANES - 2, 0)) % int'(N_LANES);
    for (int i = 1; i < int'(N_LANES); i++) begin
      int l = (latest + i) % int'(N_LANES);
      int value;
      if (l == outside_lane) begin
        value = $urandom_range(49, 41);
      end else begin
        int open[$];
        int j;
        for (int c = 1; c <= 4; c++) if (slots_classes[l][c] == 0) open.push_back(c);
        j = open.size() > 0 ? open[$urandom_range(open.size() - 1, 0)] : $urandom_range(4, 1);
        if (!taken[10 * j] && $urandom_range(3, 0) != 0) value = 10 * j;
        else if (!taken[10 * j - 9] && $urandom_range(3, 0) != 0) value = 10 * j - 9;
        else
          do value = $urandom_range(10 * j, 10 * j - 9);
          while (taken[value]);
      end
      taken[value] = 1;
      slots_offset[l] = value;
    end
    for (int l = 0; l < int'(N_LANES); l++) slots_classes[l][slots_class(slots_offset[l])]++;
  endtask

  task automatic slots_restart(int unsigned first_bx);
    int base = 49 + $urandom_range(9, 0);
    latency_armed = 0;
    start_lanes(0, first_bx);
    for (int l = 0; l < int'(N_LANES); l++) lanes.delay[l] = base - slots_offset[l];
    wait_crossings(2);
    fast_command(2);
    wait_aligned();
  endtask

  // OFFSET and L_STATUS against the placement, which the model must agree with too
  task automatic slots_check_offsets();
    for (int l = 0; l < int'(N_LANES); l++) begin
      logic [31:0] offset;
      logic [31:0] status;
      read_reg(32'h1110 + 32'(32 * l), offset);
      read_reg(32'h1100 + 32'(32 * l), status);
      sae_checks::check(offset == 32'(slots_offset[l]) && status == {30'h0, slots_offset[l] <= 40, 1'b1},
                        $sformatf("lane %0d placed %0d cycles before the latest: OFFSET %0d, L_STATUS %h", l,
                                  slots_offset[l], offset, status));
    end
  endtask

  // Link counters and status, read while no lane counts. A lane out of the window
  // counts ALIGN_ERR in every crossing, so that counter waits for the final read.
  task automatic slots_read_link(bit outside);
    for (int l = 0; l < int'(N_LANES); l++)
      for (int r = 0; r < 5; r++) if (r != 3 || !outside) void'(post(0, 32'h1100 + 32'(32 * l + 4 * r)));
    void'(post(0, 32'h1008));
    drain_axi();
  endtask

  // A run of CRC errors that takes the lane out of lock. Errors past LOCK_BAD move the
  // hunt off the header, so the lane also walks the word positions back to it.
  task automatic slots_burst(int lane, int length);
    int limit = cycle + 10 * (length + 40);
    slots_burst_from = slots_sending() + 5;
    slots_burst_to = slots_burst_from + length;
    slots_burst_lane = lane;
    while (((sae_dpi_info(INFO_LOCKED) >> lane) & 1) != 0 && cycle < limit) wait_cycles(1);
    while (((sae_dpi_info(INFO_LOCKED) >> lane) & 1) == 0 && cycle < limit) wait_cycles(1);
    sae_checks::check(cycle < limit, $sformatf("lane %0d did not lose and regain lock after %0d bad frames", lane,
                                               length));
    slots_burst_lane = -1;
    slots_losses[lane]++;
    wait_crossings(2);
  endtask

  // An orbit-zero in the period of BX 7 sends the schedule back eight crossings, onto the
  // slots that hold BX 0 to 7 from one round of the eight slots before. Those frames
  // were used in their own periods and no new frame is in the window, so every lane
  // must be flagged until the resync.
  task automatic slots_repeat_orbit();
    bit [7:0] all_lanes = 8'((1 << N_LANES) - 1);
    int limit = cycle + 10 * ORBIT_LEN;
    int start = -1;
    while (!(sae_dpi_info(INFO_BX) == 7 && sae_dpi_info(INFO_PHASE) <= 5) && cycle < limit) wait_cycles(1);
    sae_checks::check(cycle < limit, "the schedule never reached bx 7");
    latency_armed = 0;
    slots_record_bx.delete();
    slots_record_mask.delete();
    slots_record_realign.delete();
    slots_record = 1;
    fast_command(0);
    wait_crossings(18);
    slots_record = 0;

    foreach (slots_record_bx[i])
      if (start < 0 && slots_record_bx[i] == 0 && slots_record_realign[i]) start = i;
    sae_checks::check(start >= 0 && slots_record_bx.size() >= start + 8, $sformatf(
                      "orbit-zero at bx 7: %0d frames recorded, bx 0 with realign at %0d", slots_record_bx.size(),
                      start));
    if (start >= 0)
      for (int i = start; i < start + 8 && i < slots_record_bx.size(); i++) begin
        sae_checks::check(slots_record_bx[i] == i - start && slots_record_mask[i] == int'(all_lanes), $sformatf(
                          "bx %0d after the orbit-zero: lane error mask %02h, expected %02h", slots_record_bx[i],
                          slots_record_mask[i], all_lanes));
        slots_stale_frames++;
      end
    slots_repeats++;

    fast_command(1);
    wait_aligned();
  endtask

  task automatic slots_round(int round);
    bit [7:0] all_lanes = 8'((1 << N_LANES) - 1);
    bit outside = round % 4 == 1 && N_LANES > 2;
    bit repeat_orbit = round % 4 == 3;
    int mode = round % 3;

    slots_plan(round, outside);
    $display("lane slots round %0d: mode %0d, offsets%s", round, mode, slots_list(slots_offset));
    slots_signature = round % 4 != 2;
    lanes.pattern.kind = 4;
    lanes.pattern.occupancy = 100;
    config_write(32'h0008, 32'(mode));
    config_write(32'h000C, 32'(mode == 1 ? 4 : 2 + (round / 3) % 3));
    slots_restart(repeat_orbit ? 3480 : 3300 + $urandom_range(200, 0));
    slots_check_offsets();

    // resync on a random phase, which finds the same read point
    latency_armed = 0;
    wait_cycles($urandom_range(9, 0));
    fast_command(1);
    wait_aligned();
    wait_crossings(20);

    if (repeat_orbit) slots_repeat_orbit();

    // errors on one lane at a time, two turns round the lanes
    slots_error_every = 3;
    wait_crossings(12 * int'(N_LANES));

    // lock lost and regained, lane by lane, while the errors go on
    for (int i = 0; i < int'(N_LANES); i++) slots_burst((round + i) % int'(N_LANES), 4 + (round + i) % 6);

    // one lane disabled at a time
    for (int i = 0; i < int'(N_LANES); i++) begin
      int l = (round + i) % int'(N_LANES);
      config_write(32'h0010, 32'(all_lanes & ~(8'(1) << l)));
      slots_disabled[l]++;
      wait_crossings(3);
    end
    config_write(32'h0010, 32'(all_lanes));

    slots_error_every = 0;
    wait_crossings(12);
    slots_read_link(outside);
  endtask

  task automatic test_lane_slots();
    int rounds;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 8;
    bring_up(20);
    slots_feed = 1;
    slots_watch = 1;
    for (int round = 0; round < rounds; round++) slots_round(round);
    slots_watch = 0;

    for (int l = 0; l < int'(N_LANES); l++)
      $display("lane slots: lane %0d in classes 0 to 5%s", l, slots_list('{slots_classes[l][0], slots_classes[l][1],
               slots_classes[l][2], slots_classes[l][3], slots_classes[l][4], slots_classes[l][5], 0, 0}, 6));
    $display("lane slots: frames flagged on one lane alone%s, clean %0d", slots_list(slots_alone), slots_clean);
    $display("lane slots: lock losses%s, disables%s", slots_list(slots_losses), slots_list(slots_disabled));
    $display("lane slots: orbit repeats %0d, frames checked after them %0d", slots_repeats, slots_stale_frames);
    for (int l = 0; l < int'(N_LANES); l++) begin
      for (int c = 0; c <= 4; c++)
        sae_checks::check(slots_classes[l][c] > 0, $sformatf("lane %0d never placed in class %0d", l, c));
      sae_checks::check(slots_alone[l] >= 2 * rounds, $sformatf("lane %0d flagged alone in %0d frames", l,
                                                                slots_alone[l]));
      sae_checks::check(slots_losses[l] == rounds && slots_disabled[l] == rounds,
                        $sformatf("lane %0d: %0d lock losses and %0d disables", l, slots_losses[l],
                                  slots_disabled[l]));
    end
    sae_checks::check(slots_clean >= 50 * rounds, $sformatf("%0d frames without a lane error", slots_clean));
    sae_checks::check(slots_stale_frames == 8 * (rounds / 4), $sformatf("%0d frames after orbit repeats",
                                                                        slots_stale_frames));

    slots_feed = 0;
    read_counters();
  endtask
