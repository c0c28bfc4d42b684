// Frame format in every mode, and configuration changes while crossings are in flight

  // Frames starting this many cycles after the last write of a change use only the
  // new values. A crossing's first lane header can come 49 cycles before its phase 9
  // and its frame starts 53 cycles after it, so we leave some room beyond 102.
  localparam int OP_SETTLE = 130;

  // Every window holds at least 13 frame starts
  localparam int OP_WINDOW_FRAMES = 10;
  int op_windows;

  // The short frames of BX 5 as the specification lists them
  task automatic op_short_examples();
    logic [15:0] examples[3][8] = '{
        '{16'h5005, 16'h00C0, 16'h0000, 16'h7B24, 0, 0, 0, 0},
        '{16'h5005, 16'h00D0, 16'h0000, 16'h0000, 16'h0000, 16'h3117, 0, 0},
        '{16'h5005, 16'h00E0, 16'h0000, 16'h0000, 16'h0000, 16'h0000, 16'h0000, 16'h63E9}};
    for (int n = 2; n <= 4; n++) begin
      logic [15:0] crc = 16'hFFFF;
      for (int i = 0; i < 2 * n - 1; i++) crc = crc16_word(crc, examples[n - 2][i]);
      sae_checks::check(crc == examples[n - 2][2 * n - 1],
                        $sformatf("short frame of BX 5 on %0d lanes: CRC %h, specification %h", n, crc,
                                  examples[n - 2][2 * n - 1]));
    end
  endtask

  // Calibration and trigger registers as the design holds them, as version 0
  task automatic op_read_config();
    op_config_t values;
    logic [31:0] data;
    for (int ch = 0; ch < 64; ch++) begin
      values.ped[ch] = 0;
      values.gain[ch] = 256;
      if (ch < int'(CHANNELS)) begin
        read_reg(32'h1400 + 32'(4 * ch), data);
        values.ped[ch] = int'(data[15:0]);
        read_reg(32'h1500 + 32'(4 * ch), data);
        values.gain[ch] = int'(data[11:0]);
      end
    end
    read_reg(32'h1600, data);
    values.qoffset = int'(data[3:0]);
    read_reg(32'h1814, data);
    values.zs_thr = int'(data[15:0]);
    read_reg(32'h1800, data);
    values.thr_hi = int'(data[19:0]);
    read_reg(32'h1804, data);
    values.thr_lo = int'(data[19:0]);
    op_versions.delete();
    op_versions.push_back(values);
    op_first = 0;
    op_least = 0;
    op_least_calibration = 0;
    op_change_cycle = 0;
    op_settle_cycle = 0;
  endtask

  // PRESCALE 1 is written in zero suppression after the drain, and a few encoder
  // crossings bring the selection count to 0 before the low bit is checked
  task automatic op_setup();
    op_lane_en = 8'((1 << N_LANES) - 1);
    config_write(32'h0008, 32'h1);
    wait_crossings(IDLE_DRAIN);
    write_reg(32'h1808, 32'h1);
    op_read_config();
    op_raw_check = 1;
    op_watch = 1;
    config_write(32'h0008, 32'h0);
    wait_crossings(10);
    op_prescale_one = 1;
  endtask

  task automatic op_begin();
    while (cycle < op_settle_cycle) wait_cycles(1);
    drain_axi();
    op_first = op_versions.size() - 1;
    op_least = op_first;
    op_least_calibration = op_first;
    op_change_cycle = cycle;
    op_settle_cycle = 32'h7FFF_FFFF;
    change_from = cycle - 2;
    change_to = op_settle_cycle;
    op_windows++;
  endtask

  task automatic op_end();
    drain_axi();
    op_settle_cycle = cycle + OP_SETTLE;
    change_to = op_settle_cycle;
  endtask

  // Posts one write and records the configuration it makes
  function automatic sae_axi_op op_post(logic [31:0] addr, int value);
    op_config_t values = op_versions[$];
    if (addr == 32'h1800) values.thr_hi = value;
    else if (addr == 32'h1804) values.thr_lo = value;
    else if (addr == 32'h1814) values.zs_thr = value;
    else if (addr == 32'h1600) values.qoffset = value;
    else if (addr >= 32'h1400 && addr < 32'h1500) values.ped[(addr - 32'h1400) / 4] = value;
    else if (addr >= 32'h1500 && addr < 32'h1600) values.gain[(addr - 32'h1500) / 4] = value;
    op_versions.push_back(values);
    return post(1, addr, 32'(value));
  endfunction

  // Returns in the cycle before the given phase, so that a write posted now with
  // empty queues has its handshake on that phase
  task automatic op_wait_phase(int phase);
    int limit = cycle + 200;
    while (sae_dpi_info(INFO_PHASE) != (phase + 9) % 10 && cycle < limit) wait_cycles(1);
    sae_checks::check(cycle < limit, "schedule phase never reached");
  endtask

  // Writes whose handshakes fall on the given phase and gap cycles apart, each timed
  // in the model from its pass cycle
  task automatic op_land(int phase, logic [31:0] addr[$], int value[$], int gap);
    bit saved_rush = rush;
    sae_axi_op ops[$];
    op_begin();
    op_wait_phase(phase);
    rush = 1;
    foreach (addr[i]) begin
      if (i > 0 && gap > 0) wait_cycles(gap);
      ops.push_back(op_post(addr[i], value[i]));
      timed_ops.push_back(ops[$]);
    end
    op_window_label = "";
    foreach (ops[i]) op_window_label = {op_window_label, i > 0 ? "+" : "", op_register_name(ops[i].addr)};
    op_end();
    rush = saved_rush;
    op_window_log = "";
    foreach (ops[i])
      op_window_log = {op_window_log, $sformatf(" %s %0d (AW handshake %0d)", op_register_name(ops[i].addr),
                                                ops[i].data, ops[i].accepted)};
    op_window_log = {op_window_log, $sformatf(", last pass %0d, aimed at phase %0d", last_write_pass, phase)};
    op_window_log = {op_window_log, $sformatf(", lane delays %p", lanes.delay)};
  endtask

  function automatic string op_register_name(logic [31:0] addr);
    if (addr == 32'h1800) return "THR_HI";
    if (addr == 32'h1804) return "THR_LO";
    if (addr == 32'h1814) return "ZS_THR";
    if (addr == 32'h1808) return "PRESCALE";
    if (addr == 32'h1600) return "QOFFSET";
    if (addr >= 32'h1400 && addr < 32'h1500) return $sformatf("PED[%0d]", (addr - 32'h1400) / 4);
    if (addr >= 32'h1500 && addr < 32'h1600) return $sformatf("GAIN[%0d]", (addr - 32'h1500) / 4);
    return $sformatf("%h", addr);
  endfunction

  function automatic int op_pick_threshold();
    if (op_scores.size() == 0) return $urandom_range(20000, 0);
    return op_scores[$urandom_range(op_scores.size() - 1, 0)] + $urandom_range(1, 0);
  endfunction

  function automatic int op_pick_channel();
    return $urandom_range(CHANNELS - 1, 0);
  endfunction

  task automatic op_pattern();
    int occupancies[3] = '{5, 30, 100};
    lanes.pattern.kind = $urandom_range(4, 0);
    lanes.pattern.occupancy = occupancies[$urandom_range(2, 0)];
  endtask

  task automatic op_report();
    $display("op change windows %0d, frames in them compared with the model %0d, %0d of them differing",
             op_windows, change_frames, change_differing_frames);
    $display("op frames %0d checked (%0d short, %0d with raw energies), %0d in change windows, %0d took a later value",
             op_frames_checked, op_short_checked, op_raw_frames, op_window_frames, op_late_versions);
    $display("op encoder high bits %0d, low bits %0d, saturated %0d, truncated zero-suppression frames %0d",
             op_high_bits, op_low_bits, op_saturated, op_truncated);
    foreach (op_model_differs[label])
      $display("op frames that differ from the model after %s: %0d", label, op_model_differs[label]);
  endtask

  // Every mode and lane count on every pattern, with the frame monitor and a move
  // to an earlier schedule for short frames
  task automatic test_op_frame_format();
    int latest;
    bit [7:0] all_lanes = 8'((1 << N_LANES) - 1);
    op_short_examples();
    bring_up(30);
    op_setup();
    // thresholds and QOFFSET change in top-12 and ZS_THR in encoder mode, so that no
    // crossing of the mode that uses them is in flight
    for (int n = 2; n <= 4; n++) begin
      int modes[3] = '{1, 2, 0};
      config_write(32'h000C, 32'(n));
      foreach (modes[i]) begin
        if (modes[i] == 0)
          op_land($urandom_range(9, 0), '{32'h1800, 32'h1804, 32'h1600}, '{op_pick_threshold(), op_pick_threshold(),
                                                                           $urandom_range(4, 0)}, 0);
        if (modes[i] == 1) op_land($urandom_range(9, 0), '{32'h1814}, '{$urandom_range(60, 0)}, 0);
        config_write(32'h0008, 32'(modes[i]));
        for (int kind = 0; kind < 5; kind++) begin
          lanes.pattern.kind = kind;
          lanes.pattern.occupancy = kind == 0 || kind == 2 ? 100 : ($urandom_range(1, 0) != 0 ? 30 : 5);
          wait_crossings(12);
        end
      end
    end

    // earlier by 25 on each lane count, then back
    op_raw_check = 0;
    place_lanes(25, latest);
    for (int n = 2; n <= 4; n++) begin
      config_write(32'h0008, 32'(n - 2));
      config_write(32'h000C, 32'(n));
      resync_with(all_lanes & ~(8'(1) << latest));
      wait_crossings(15);
      resync_with(all_lanes);
      wait_crossings(15);
    end
    wait_crossings(10);
    op_report();
    sae_checks::check(op_short_checked >= 12 && op_raw_frames > 400 && op_truncated > 0 && op_saturated > 0 &&
                      op_high_bits > 0 && op_low_bits > 0,
                      "op_frame_format did not reach short frames, raw checks, truncation, saturation and both bits");
  endtask

  // One lane late in the four-crossing window and the others early, by a distance
  // that is not a whole number of periods, so that the two groups pass calibration
  // at different phases. Pedestals and gains of a channel on each side land on every
  // phase, in each of the given modes, and ZS_THR as well if asked.
  task automatic op_flight_skewed(int modes[$], bit with_zs_thr);
    int latest;
    int early;
    int distance = $urandom_range(38, 22);
    if (distance % 10 == 0) distance += 3;

    // frames around the restart can carry partly sent crossings
    op_raw_check = 0;
    place_lanes(distance, latest);
    wait_crossings(5);
    op_raw_check = 1;
    early = (latest + $urandom_range(N_LANES - 1, 1)) % N_LANES;
    $display("op lanes %0d cycles apart, early lane %0d, late lane %0d, delays %p", distance, early, latest,
             lanes.delay);

    foreach (modes[m]) begin
      config_write(32'h0008, 32'(modes[m]));
      for (int phase = 0; phase < 10; phase++) begin
        int early_channel = 8 * early + $urandom_range(7, 0);
        int late_channel = 8 * latest + $urandom_range(7, 0);
        // the frame monitor keeps one calibration version per crossing, so a pair of
        // writes goes to one channel
        int pair_channel = phase % 2 != 0 ? early_channel : late_channel;
        op_pattern();
        op_land(phase, '{32'h1400 + 32'(4 * early_channel)}, '{$urandom_range(3000, 0)}, 0);
        op_land(phase, '{32'h1500 + 32'(4 * early_channel)}, '{$urandom_range(1000, 64)}, 0);
        op_land(phase, '{32'h1400 + 32'(4 * late_channel)}, '{$urandom_range(3000, 0)}, 0);
        op_land(phase, '{32'h1500 + 32'(4 * late_channel)}, '{$urandom_range(1000, 64)}, 0);
        op_land(phase, '{32'h1500 + 32'(4 * pair_channel), 32'h1400 + 32'(4 * pair_channel)},
                '{$urandom_range(1000, 64), $urandom_range(3000, 0)}, phase % 3);
        if (with_zs_thr) begin
          op_land(phase, '{32'h1814}, '{$urandom_range(400, 0)}, 0);
          op_land(phase, '{32'h1500 + 32'(4 * late_channel), 32'h1814}, '{$urandom_range(1000, 64),
                                                                        $urandom_range(200, 0)}, phase % 2);
        end
      end
    end
  endtask

  // Trigger thresholds, QOFFSET, one pedestal and one gain written on every phase of
  // an encoder crossing, alone, twice in a row and next to another register, then
  // calibration writes with the lanes apart, and PRESCALE. The trigger counters are
  // read before the PRESCALE writes and at the end.
  task automatic op_flight_encoder();
    config_write(32'h0008, 32'h1);
    wait_crossings(IDLE_DRAIN);
    write_reg(32'h180C, 32'h0);
    write_reg(32'h1810, 32'h0);
    config_write(32'h0008, 32'h0);
    op_high_bits = 0;
    op_low_bits = 0;
    wait_crossings(10);
    for (int phase = 0; phase < 10; phase++) begin
      int channel = op_pick_channel();
      op_pattern();
      op_land(phase, '{32'h1800}, '{op_pick_threshold()}, 0);
      op_land(phase, '{32'h1804}, '{op_pick_threshold()}, 0);
      op_land(phase, '{32'h1600}, '{$urandom_range(4, 0)}, 0);
      op_land(phase, '{32'h1400 + 32'(4 * channel)}, '{$urandom_range(3000, 0)}, 0);
      op_land(phase, '{32'h1500 + 32'(4 * channel)}, '{$urandom_range(1000, 64)}, 0);
      op_land(phase, '{32'h1800, 32'h1800}, '{op_pick_threshold(), op_pick_threshold()}, 1 + phase % 3);
      op_land(phase, '{32'h1800, 32'h1804, 32'h1800}, '{op_pick_threshold(), op_pick_threshold(),
                                                         op_pick_threshold()}, phase % 2);
      op_land(phase, '{32'h1600, 32'h1400 + 32'(4 * channel)}, '{$urandom_range(4, 0), $urandom_range(3000, 0)},
              1);
    end
    op_flight_skewed('{0}, 0);
    op_trigger_counters(1);

    // PRESCALE on every phase, alone and with THR_LO. The frame monitor checks the
    // low bit only while PRESCALE is 1, so from here on the model alone decides it.
    config_write(32'h0008, 32'h0);
    wait_crossings(10);
    op_prescale_one = 0;
    for (int phase = 0; phase < 10; phase++) begin
      op_pattern();
      op_land(phase, '{32'h1808}, '{$urandom_range(4, 2)}, 0);
      op_land(phase, '{32'h1808, 32'h1804}, '{$urandom_range(3, 0), op_pick_threshold()}, phase % 2);
    end
    op_trigger_counters(0);
  endtask

  // CNT_HI and CNT_LO read in zero suppression, where they stand still, and compared
  // with the model and with the trigger bits of the frames. CNT_LO counts every
  // crossing at or above THR_LO, selected or not, so it equals the low bits only
  // while PRESCALE is 1.
  task automatic op_trigger_counters(bit prescale_one);
    sae_axi_op counter_read[2];
    config_write(32'h0008, 32'h1);
    wait_crossings(IDLE_DRAIN);
    while (cycle < op_settle_cycle) wait_cycles(1);

    counter_read[0] = post(0, 32'h180C);
    counter_read[1] = post(0, 32'h1810);
    drain_axi();
    sae_checks::check(int'(counter_read[0].rdata) == op_high_bits &&
                      (prescale_one ? int'(counter_read[1].rdata) == op_low_bits
                                    : int'(counter_read[1].rdata) >= op_low_bits),
                      $sformatf("CNT_HI %0d and CNT_LO %0d, frames carried %0d high and %0d low bits",
                                counter_read[0].rdata, counter_read[1].rdata, op_high_bits, op_low_bits));
    foreach (counter_read[i])
      sae_checks::check(counter_read[i].exp_mask == 32'hFFFF_FFFF,
                        $sformatf("model predicts bits %h of counter %h", counter_read[i].exp_mask,
                                  counter_read[i].addr));
    $display("op CNT_HI %0d, CNT_LO %0d", counter_read[0].rdata, counter_read[1].rdata);
  endtask

  // One pedestal and one gain on every phase in both bypass modes, then with the lanes apart
  task automatic op_flight_bypass();
    for (int mode = 1; mode <= 2; mode++) begin
      config_write(32'h0008, 32'(mode));
      for (int phase = 0; phase < 10; phase++) begin
        int channel = op_pick_channel();
        op_pattern();
        op_land(phase, '{32'h1400 + 32'(4 * channel)}, '{$urandom_range(3000, 0)}, 0);
        op_land(phase, '{32'h1500 + 32'(4 * channel)}, '{$urandom_range(1000, 64)}, 0);
        op_land(phase, '{32'h1400 + 32'(4 * channel), 32'h1500 + 32'(4 * channel)},
                '{$urandom_range(3000, 0), $urandom_range(1000, 64)}, phase % 3);
      end
    end
    op_flight_skewed('{1, 2}, 0);
  endtask

  // ZS_THR on every phase of a zero-suppression crossing, alone, twice in a row and
  // after a gain, then with the lanes apart
  task automatic op_flight_zero_suppression();
    config_write(32'h0008, 32'h1);
    for (int phase = 0; phase < 10; phase++) begin
      int channel = op_pick_channel();
      op_pattern();
      op_land(phase, '{32'h1814}, '{$urandom_range(400, 0)}, 0);
      op_land(phase, '{32'h1814, 32'h1814}, '{$urandom_range(400, 0), $urandom_range(60, 0)}, 1 + phase % 3);
      op_land(phase, '{32'h1500 + 32'(4 * channel), 32'h1814}, '{$urandom_range(1000, 64), $urandom_range(200, 0)},
              phase % 2);
    end
    op_flight_skewed('{1}, 1);
  endtask

  // The scoreboard compares every frame and the trigger port with the model, which
  // takes each write from the crossing the specification names. The frame monitor
  // only asks that a crossing take one value of each register in the change window,
  // and never an older one after a newer one.
  task automatic test_op_config_flight();
    string part;
    int windows_expected;
    if (!$value$plusargs("part=%s", part)) part = "encoder";
    bring_up(30);
    op_setup();
    lanes.pattern.kind = 2;
    lanes.pattern.occupancy = 100;
    case (part)
      "encoder": begin
        op_flight_encoder();
        windows_expected = 150;
      end
      "bypass": begin
        op_flight_bypass();
        windows_expected = 160;
      end
      "zero_suppression": begin
        op_flight_zero_suppression();
        windows_expected = 100;
      end
      default: sae_checks::check(0, {"unknown part ", part});
    endcase
    while (cycle < op_settle_cycle) wait_cycles(1);
    wait_crossings(10);
    op_report();
    sae_checks::check(op_window_frames > 100 && op_late_versions > 0 && op_raw_frames > 300,
                      "op_config_flight checked too few frames in change windows");
    sae_checks::check(op_windows == windows_expected && change_frames >= OP_WINDOW_FRAMES * op_windows,
                      $sformatf("%0d change windows of %0d, %0d frames in them compared with the model", op_windows,
                                windows_expected, change_frames));
  endtask

  // Two MODE or OUT_LANES writes posted zero to three cycles apart, and MODE and
  // OUT_LANES posted together, landing on every phase. The target takes a new AW two
  // cycles after the last at the earliest. These registers have exact first crossings,
  // so the model decides every frame as well.
  int op_pair_distances[int];

  task automatic op_pair(int phase, logic [31:0] first_addr, int first_value, logic [31:0] second_addr,
                         int second_value, int gap);
    bit saved_rush = rush;
    sae_axi_op first;
    sae_axi_op second;
    drain_axi();
    op_wait_phase(phase);
    rush = 1;
    first = post(1, first_addr, 32'(first_value));
    if (gap > 0) wait_cycles(gap);
    second = post(1, second_addr, 32'(second_value));
    drain_axi();
    rush = saved_rush;
    op_pair_distances[second.accepted - first.accepted]++;
    wait_crossings($urandom_range(2, 0));
  endtask

  // OUT_LANES and MODE writes every few cycles while a resync moves the schedule, so
  // that some land in the short periods and added cycles of the move
  task automatic op_move_writes(bit [7:0] enabled);
    config_write(32'h0010, 32'(enabled));
    latency_armed = 0;
    reference_lanes = enabled;
    fork
      begin
        fast_command(1);
        wait_aligned();
      end
      begin
        bit saved_rush = rush;
        rush = 1;
        repeat (70) begin
          void'(post(1, 32'h000C, 32'($urandom_range(4, 2))));
          if ($urandom_range(3, 0) == 0) void'(post(1, 32'h0008, 32'($urandom_range(2, 0))));
          wait_cycles($urandom_range(5, 2));
        end
        drain_axi();
        rush = saved_rush;
      end
    join
    wait_crossings(10);
  endtask

  task automatic test_op_back_to_back();
    int mode = 0;
    int n = 2;
    bring_up(30);
    op_setup();
    for (int round = 0; round < 3; round++)
      for (int phase = 0; phase < 10; phase++)
        for (int gap = 0; gap <= 3; gap++) begin
          int first_mode = (mode + 1 + $urandom_range(1, 0)) % 3;
          int second_mode = (first_mode + 1 + $urandom_range(1, 0)) % 3;
          int first_n = 2 + (n - 2 + 1 + $urandom_range(1, 0)) % 3;
          int second_n = 2 + (first_n - 2 + 1 + $urandom_range(1, 0)) % 3;
          op_pattern();
          if (gap > 0) begin
            op_pair(phase, 32'h0008, first_mode, 32'h0008, second_mode, gap);
            op_pair(phase, 32'h000C, first_n, 32'h000C, second_n, gap);
            mode = second_mode;
            n = second_n;
          end else begin
            op_pair(phase, 32'h0008, first_mode, 32'h000C, first_n, 0);
            op_pair(phase, 32'h000C, second_n, 32'h0008, second_mode, 0);
            mode = second_mode;
            n = second_n;
          end
        end
    $display("op pair AW handshake distances: %p", op_pair_distances);

    begin
      int latest;
      int first_short = op_short_checked;
      bit [7:0] all_lanes = 8'((1 << N_LANES) - 1);
      op_raw_check = 0;
      place_lanes(49, latest);
      for (int round = 0; round < 4; round++) begin
        op_move_writes(all_lanes & ~(8'(1) << latest));
        op_move_writes(all_lanes);
      end
      sae_checks::check(op_short_checked - first_short >= 28, $sformatf("%0d short frames in the moves",
                                                                       op_short_checked - first_short));
    end
    config_write(32'h0008, 32'h0);
    wait_crossings(15);
    op_report();
  endtask
