// Read-point moves and deskew clears in mid-traffic

  // One latest lane, the others at least distance cycles earlier and within the
  // window where the distance allows it. Beyond 40 cycles the other lanes fall
  // out of the window while the latest lane is enabled, and their frames are
  // flagged and counted in ALIGN_ERR until the move. They then share one delay,
  // because a lane that delivers the alignment target more than 50 cycles after
  // the first one is left out of the measurement.
  task automatic place_lanes(int distance, output int latest);
    int base;
    int second;
    int low;
    latest = $urandom_range(N_LANES - 1, 0);
    second = (latest + $urandom_range(N_LANES - 1, 1)) % N_LANES;
    base = distance <= 40 ? $urandom_range(40 - distance, 0) : $urandom_range(5, 0);
    low = base + distance > 40 ? base + distance - 40 : 0;
    if (base - 5 > low) low = base - 5;
    if (low > base) low = base;

    latency_armed = 0;
    start_lanes(0);
    for (int l = 0; l < int'(N_LANES); l++) lanes.delay[l] = $urandom_range(base, low);
    lanes.delay[second] = base;
    lanes.delay[latest] = base + distance;
    wait_crossings(2);
    fast_command(2);
    wait_aligned();
  endtask

  // Resync with the given lanes enabled; the read point follows the latest of them
  task automatic resync_with(bit [7:0] enabled);
    config_write(32'h0010, 32'(enabled));
    latency_armed = 0;
    reference_lanes = enabled;
    wait_cycles($urandom_range(9, 0));
    fast_command(1);
    wait_aligned();
  endtask

  task automatic test_moves();
    int distance;
    int latest;
    int short_periods;
    int added;
    int first_short;
    bit [7:0] all_lanes = 8'((1 << N_LANES) - 1);
    if (!$value$plusargs("distance=%d", distance)) distance = 9;
    earlier_move(distance, short_periods, added);
    bring_up(20);
    place_lanes(distance, latest);
    $display("moves of %0d cycles, latest lane %0d, delays %p", distance, latest, lanes.delay);

    for (int mode = 0; mode < 3; mode++)
      for (int n = 2; n <= 4; n++) begin
        config_write(32'h0008, 32'(mode));
        config_write(32'h000C, 32'(n));
        lanes.pattern.kind = $urandom_range(4, 0);
        lanes.pattern.occupancy = $urandom_range(1, 0) != 0 ? 100 : 30;

        // earlier by distance, then back
        first_short = short_frames;
        resync_with(all_lanes & ~(8'(1) << latest));
        wait_crossings(15);
        sae_checks::check(short_frames - first_short == short_periods,
                          $sformatf("earlier by %0d: %0d short frames, %0d expected", distance,
                                    short_frames - first_short, short_periods));
        first_short = short_frames;
        resync_with(all_lanes);
        wait_crossings(15);
        sae_checks::check(short_frames == first_short, $sformatf("later by %0d: %0d short frames", distance,
                                                            short_frames - first_short));
      end

    // the same move by link-reset
    config_write(32'h0010, 32'(all_lanes & ~(8'(1) << latest)));
    reference_lanes = all_lanes & ~(8'(1) << latest);
    latency_armed = 0;
    fast_command(2);
    wait_aligned();
    wait_crossings(15);
    config_write(32'h0010, 32'(all_lanes));
    reference_lanes = all_lanes;
    latency_armed = 0;
    fast_command(2);
    wait_aligned();
    wait_crossings(15);

    // Lanes out of the window count ALIGN_ERR in every crossing, and the
    // specification gives no cycle for that count. The senders stop, so that
    // every lane drops to hunt and the counters stand still when they are read.
    if (distance > 40) begin
      latency_armed = 0;
      lanes.active = 0;
      wait_crossings(20);
    end
    read_counters();
  endtask

  task automatic test_clears();
    bring_up(30);
    for (int mode = 0; mode < 3; mode++)
      for (int n = 2; n <= 4; n++) begin
        config_write(32'h0008, 32'(mode));
        config_write(32'h000C, 32'(n));
        lanes.pattern.kind = $urandom_range(4, 0);
        lanes.pattern.occupancy = $urandom_range(1, 0) != 0 ? 100 : 30;
        wait_crossings(10);

        // clear on a random phase, one command of each kind and then both together
        for (int command = 1; command <= 3; command++) begin
          latency_armed = 0;
          wait_cycles($urandom_range(9, 0));
          if (command == 3) begin
            fc_queue.push_back(1);
            fast_command(2);
          end else begin
            fast_command(command);
          end
          wait_aligned();
          wait_crossings(5);
        end
      end
    read_counters();
  endtask
