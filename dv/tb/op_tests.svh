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

  // Trigger and zero-suppression thresholds landed around schedule moves

  int op_move_phase[int];
  int op_move_bx[int];
  int op_move_score[int];
  bit [1:0] op_move_bits[int];
  int op_move_least_hit[int];
  int op_move_prescale = 1;
  int op_move_landings;
  int op_move_dependent;
  int op_move_dependent_moved;
  int op_move_zs_dependent;
  int op_move_late_posts;
  int op_move_offsets[string];

  sae_axi_op op_move_ops[$];
  int op_move_olds[$];
  int op_move_moved_bx;
  string op_move_name;

  // Scores, trigger bits and the least hit energy of every frame, by BX
  task automatic op_move_frames();
    logic [15:0] words[40];
    int n = 0;
    int count = 0;
    bit in_frame = 0;
    forever begin
      wait_cycles(1);
      if (out_sof) begin
        in_frame = 1;
        n = $countones(out_valid);
        count = 0;
      end
      if (in_frame) begin
        for (int lane = 0; lane < 4; lane++)
          if (lane < n && count < 10) words[count * n + lane] = out_data[lane];
        count++;
        if (out_eof) begin
          int bx = int'(words[0][11:0]);
          in_frame = 0;
          if (count == 10 && words[1][7:6] == 2'd0) begin
            op_move_score[bx] = int'(words[10]) | (int'(words[11][3:0]) << 16);
            op_move_bits[bx] = words[11][15:14];
          end
          if (count == 10 && words[1][7:6] == 2'd1) begin
            int kept = int'(words[2]) < 10 * n - 8 ? int'(words[2]) : 10 * n - 8;
            op_move_least_hit[bx] = 65536;
            for (int i = 0; i < kept; i++)
              if (int'(words[7 + i]) < op_move_least_hit[bx]) op_move_least_hit[bx] = int'(words[7 + i]);
          end
        end
      end
    end
  endtask

  // A threshold from recent scores on the other side of their median from the old one
  function automatic int op_move_pick(int old);
    int sorted[$] = op_scores;
    int half;
    if (sorted.size() < 2) return op_pick_threshold();
    sorted.sort();
    half = sorted.size() / 2;
    if (old <= sorted[half]) return sorted[$urandom_range(sorted.size() - 1, half)] + 1;
    return sorted[$urandom_range(half - 1, 0)];
  endfunction

  function automatic int op_move_value(logic [31:0] addr);
    if (addr == 32'h1800) return op_versions[$].thr_hi;
    if (addr == 32'h1804) return op_versions[$].thr_lo;
    if (addr == 32'h1814) return op_versions[$].zs_thr;
    return op_move_prescale;
  endfunction

  function automatic int op_move_new_value(logic [31:0] addr);
    if (addr == 32'h1808) return 3 - op_move_prescale;
    if (addr == 32'h1814) return $urandom_range(400, 0);
    return op_move_pick(op_move_value(addr));
  endfunction

  // Sample cycles of the full periods in the trace, by the specification's rule. They
  // only pick the crossings on either side of a write, the model decides the frames.
  function automatic void op_move_samples(bit zero_suppression, ref int bx[$], ref int at[$]);
    foreach (op_move_phase[t])
      if (op_move_phase[t] == 9 && op_move_phase.exists(t - 2) && op_move_phase[t - 1] == 8 &&
          op_move_phase[t - 2] == 7) begin
        int start = -1;
        for (int s = t + 1; s <= t + 30 && op_move_phase.exists(s); s++)
          if (op_move_phase[s] == 0) begin
            start = s;
            break;
          end
        if (start < 0) continue;
        bx.push_back(op_move_bx[t]);
        if (zero_suppression) at.push_back(t + 11);
        else at.push_back(start <= t + 10 ? start + 40 : t + 41);
      end
  endfunction

  // Posts one landing write and keeps the old value for the dependency count
  function automatic void op_move_post(logic [31:0] addr);
    sae_axi_op op;
    op_move_olds.push_back(op_move_value(addr));
    op = op_post(addr, op_move_new_value(addr));
    if (addr == 32'h1808) op_move_prescale = int'(op.data);
    timed_ops.push_back(op);
    op_move_ops.push_back(op);
  endfunction

  // Crossings on either side of each write's first cycle in effect whose trigger bit,
  // or in zero suppression whose hit map, differs between the old and the new value.
  // With PRESCALE 1 or 2 and THR_LO 0, the low bit of the crossing after one depends
  // on which PRESCALE it took exactly when its own counter is 0, that is, its low bit is set.
  function automatic void op_move_count(bit zero_suppression);
    int bx[$];
    int at[$];
    op_move_samples(zero_suppression, bx, at);
    foreach (op_move_ops[w]) begin
      sae_axi_op op = op_move_ops[w];
      int effect = op.pass + 1;
      int old_value = op_move_olds[w];
      int new_value = int'(op.data);
      int low = old_value < new_value ? old_value : new_value;
      int high = old_value < new_value ? new_value : old_value;
      string log = "";
      for (int i = 1; i < bx.size(); i++)
        if (at[i - 1] < effect && at[i] >= effect)
          for (int k = i - 1; k <= i; k++) begin
            bit dependent = 0;
            if (op.addr == 32'h1814) begin
              dependent = op_move_least_hit.exists(bx[k]) && op_move_least_hit[bx[k]] <= high &&
                          op_move_least_hit[bx[k]] > low;
              op_move_zs_dependent += dependent;
            end else if (op_move_bits.exists(bx[k])) begin
              int score = op_move_score[bx[k]];
              if (op.addr == 32'h1808) dependent = old_value != new_value && op_move_bits[bx[k]][0];
              else dependent = (score >= old_value) != (score >= new_value);
              op_move_dependent += dependent;
              if (dependent && bx[k] == op_move_moved_bx) op_move_dependent_moved++;
            end
            log = {log, $sformatf(" bx %0d sample %0d%s", bx[k], at[k], dependent ? " dependent" : "")};
          end
      $display("op move %s: %s %0d to %0d, handshake %0d phase %0d, in effect %0d, moved bx %0d,%s", op_move_name,
               op_register_name(op.addr), old_value, new_value, op.accepted,
               op_move_phase.exists(op.accepted) ? op_move_phase[op.accepted] : -1, effect,
               op_move_moved_bx, log);
    end
  endfunction

  // A resync with the given lanes enabled, and one write in the first cycles of the
  // move and one whose first cycle in effect lies near the sample cycle of the last
  // crossing before the move, or for ZS_THR of the first one after it. The phase
  // reads 10 in an added cycle.
  task automatic op_move_land(bit [7:0] enabled, string move, logic [31:0] addr);
    bit saved_rush = rush;
    bit zero_suppression = addr == 32'h1814;
    int early_wait = $urandom_range(9, 0);
    int late_offset = int'($urandom_range(19, 0)) - 9;
    int start_move;
    op_begin();
    op_move_phase.delete();
    op_move_bx.delete();
    op_move_score.delete();
    op_move_bits.delete();
    op_move_least_hit.delete();
    op_move_ops.delete();
    op_move_olds.delete();
    op_move_moved_bx = -1;
    op_move_name = move;
    op_window_label = {op_register_name(addr), " ", move};
    config_write(32'h0010, 32'(enabled));
    latency_armed = 0;
    reference_lanes = enabled;
    wait_cycles($urandom_range(9, 0));
    start_move = sae_dpi_info(INFO_LAST_MOVE);
    rush = 1;
    fork
      begin
        fast_command(1);
        wait_aligned();
      end
      begin
        int limit = cycle + 3000;
        int first_move_cycle = -1;
        int new_start = -1;
        int last_before = -1;
        int late_post = -1;
        bit early_done = 0;
        bit late_done = 0;
        while (cycle < limit) begin
          int q;
          wait_cycles(1);
          q = sae_dpi_info(INFO_CYCLE);
          op_move_phase[q] = sae_dpi_info(INFO_PHASE);
          op_move_bx[q] = sae_dpi_info(INFO_BX);
          if (first_move_cycle < 0 && op_move_phase.exists(q - 1) &&
              (op_move_phase[q] == 10 || (op_move_phase[q] == 8 && op_move_phase[q - 1] == 9)))
            first_move_cycle = q;
          if (new_start < 0 && sae_dpi_info(INFO_LAST_MOVE) != start_move) begin
            int target;
            new_start = sae_dpi_info(INFO_LAST_MOVE);
            for (int t = new_start - 1; t > new_start - 40 && last_before < 0; t--)
              if (op_move_phase.exists(t - 2) && op_move_phase[t] == 9 && op_move_phase[t - 1] == 8 &&
                  op_move_phase[t - 2] == 7)
                last_before = t;
            sae_checks::check(last_before >= 0, $sformatf("%s: no full period before the move at %0d", move,
                                                          new_start));
            op_move_moved_bx = op_move_bx[last_before];
            if (zero_suppression) target = new_start + 9 + 11;
            else target = new_start <= last_before + 10 ? new_start + 40 : last_before + 41;
            // the write is posted in the cycle before its handshake
            late_post = target + late_offset - 3 - 1;
            if (late_post < q) begin
              late_post = q;
              op_move_late_posts++;
            end
            op_window_log = $sformatf(" %s, last full period %0d (bx %0d), new schedule from %0d, lane delays %p",
                                      move, last_before, op_move_moved_bx, new_start, lanes.delay);
          end
          if (!early_done && first_move_cycle >= 0 && q >= first_move_cycle + early_wait) begin
            op_move_post(addr);
            early_done = 1;
          end
          if (!late_done && late_post >= 0 && q >= late_post) begin
            op_move_post(addr);
            late_done = 1;
          end
          if (late_done && q >= new_start + 90) break;
        end
        sae_checks::check(early_done && late_done, $sformatf("%s: move not seen by cycle %0d", move, cycle));
        if (early_done && late_done) begin
          op_move_offsets[$sformatf("%s early %0d", move, op_move_ops[0].accepted - first_move_cycle)]++;
          op_move_offsets[$sformatf("%s late %0d", move, late_offset)]++;
        end
      end
    join
    op_end();
    rush = saved_rush;
    op_move_landings++;
    wait_crossings(3);
    op_move_count(zero_suppression);
  endtask

  // Moves there and back on lanes placed distance cycles apart. Writes land on the
  // earlier move when landing_earlier is set, and on the later one when landing_later is.
  task automatic op_move_rounds(int distance, bit landing_earlier, bit landing_later, logic [31:0] addr, int rounds);
    int latest;
    bit [7:0] all_lanes = 8'((1 << N_LANES) - 1);
    bit [7:0] without_latest;
    place_lanes(distance, latest);
    without_latest = all_lanes & ~(8'(1) << latest);
    for (int round = 0; round < rounds; round++) begin
      logic [31:0] target = addr;
      if (addr == 32'h1800 && round % 2 != 0) target = 32'h1804;
      if (landing_earlier) op_move_land(without_latest, $sformatf("earlier by %0d", distance), target);
      else resync_with(without_latest);
      if (landing_later) op_move_land(all_lanes, $sformatf("later by %0d", distance), target);
      else resync_with(all_lanes);
    end
  endtask

  task automatic op_move_distances(logic [31:0] addr, int rounds);
    op_move_rounds(1, 1, 1, addr, rounds);
    op_move_rounds(3, 0, 1, addr, rounds);
    op_move_rounds(9, 0, 1, addr, rounds);
    op_move_rounds(10, 1, 0, addr, rounds);
    op_move_rounds(25, 1, 0, addr, rounds);
    op_move_rounds(49, 1, 0, addr, rounds);
  endtask

  // THR_HI and THR_LO with PRESCALE 1, then PRESCALE between 1 and 2 with THR_LO 0, then
  // ZS_THR, each landing in and after moves to a later schedule by 1, 3 and 9 cycles and
  // to an earlier one by 1, 10, 25 and 49. Frames and the trigger port are compared
  // with the model, which takes each write at the cycle the specification names.
  task automatic test_op_trigger_move();
    bring_up(30);
    op_setup();
    lanes.pattern.kind = 2;
    lanes.pattern.occupancy = 100;
    op_raw_check = 0;
    fork
      op_move_frames();
    join_none
    wait_crossings(10);

    op_move_distances(32'h1800, 6);

    op_land($urandom_range(9, 0), '{32'h1804}, '{0}, 0);
    op_prescale_one = 0;
    op_move_distances(32'h1808, 4);
    if (op_move_prescale != 1) begin
      op_begin();
      write_reg(32'h1808, 32'h1);
      op_end();
      op_move_prescale = 1;
    end
    wait_crossings(10);
    op_prescale_one = 1;

    config_write(32'h0008, 32'h1);
    wait_crossings(10);
    op_move_distances(32'h1814, 4);
    config_write(32'h0008, 32'h0);

    while (cycle < op_settle_cycle) wait_cycles(1);
    wait_crossings(10);
    drain_axi();
    op_report();
    $display("op move landings %0d, late writes posted at once %0d, offsets %p", op_move_landings,
             op_move_late_posts, op_move_offsets);
    $display("op move crossings with a trigger bit depending on the value taken %0d (%0d of them the last before a move), with a hit map depending on ZS_THR %0d",
             op_move_dependent, op_move_dependent_moved, op_move_zs_dependent);

    // seven landing moves in each of six THR, four PRESCALE and four ZS_THR rounds
    sae_checks::check(op_move_landings == 7 * 14, $sformatf("%0d landing moves", op_move_landings));
    sae_checks::check(change_frames >= OP_WINDOW_FRAMES * op_windows,
                      $sformatf("%0d change windows, %0d frames in them compared with the model", op_windows,
                                change_frames));
    sae_checks::check(op_move_dependent >= 60 && op_move_dependent_moved >= 10 && op_move_zs_dependent >= 10,
                      "too few crossings near a move depended on which value they took");
    foreach (outstanding[i])
      sae_checks::check(outstanding[i].done, $sformatf("AXI %h posted in cycle %0d still open", outstanding[i].addr,
                                                       outstanding[i].posted));
  endtask
