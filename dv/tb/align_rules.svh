// Alignments with dead lanes, lanes disabled while they measure, and a resync as one ends

  localparam int ALIGN_INFO_TARGET = 13;

  int  rules_rounds;

  // Waits until the model has taken the first good frame of a measurement
  task automatic rules_wait_measure(int bound, string what);
    int limit = cycle + bound;
    while (sae_dpi_info(ALIGN_INFO_TARGET) < 0 && cycle < limit) wait_cycles(1);
    sae_checks::check(cycle < limit, $sformatf("%s: the model took no first good frame in %0d cycles", what, bound));
  endtask

  // Global STATUS, read until aligned. Every read is compared with the model in its pass cycle.
  task automatic rules_poll_aligned(int bound, string what);
    int start = cycle;
    bit seen = 0;
    while (!seen && cycle < start + bound) begin
      sae_axi_op op = post(0, 32'h001C);
      wait_op(op);
      seen = op.rdata[1];
      wait_cycles($urandom_range(12, 4));
    end
    sae_checks::check(seen, $sformatf("%s: aligned still 0 %0d cycles after the command", what, cycle - start));
    if (seen) $display("%s: aligned within %0d cycles", what, cycle - start);
  endtask

  task automatic rules_check_lane(int l, int offset, bit locked, bit window, string what);
    logic [31:0] value;
    logic [31:0] status;
    read_reg(32'h1110 + 32'(32 * l), value);
    read_reg(32'h1100 + 32'(32 * l), status);
    sae_checks::check(value == 32'(offset) && status == {30'h0, window, locked},
                      $sformatf("%s: lane %0d OFFSET %0d L_STATUS %h, expected %0d and %h", what, l, value, status,
                                offset, {30'h0, window, locked}));
  endtask

  // Senders restarted with the given delays, and a link-reset
  task automatic rules_place(int delays[8]);
    latency_armed = 0;
    reference_lanes = 8'((1 << N_LANES) - 1);
    start_lanes(0, 3300 + $urandom_range(150, 0));
    lanes.delay = delays;
    wait_crossings(2);
    fast_command(2);
    wait_aligned();
  endtask

  // ---------------------------------------------------------------------------
  // A lane dies while the alignment has every lane out of lock

  //   kind 0: every lane slips one word earlier, a resync follows, and the latest lane dies
  //           30 cycles after it
  //   kind 1: a resync, every lane slips once the first good frame is in, so that no lane
  //           delivers frame B, and the latest lane dies 30 cycles after the resync
  //   kind 2: the same after a link-reset, with the latest lane dying at the slip
  task automatic dead_round(int kind);
    bit [7:0] all_lanes = 8'((1 << N_LANES) - 1);
    int dead = 0;
    int start;
    string what;
    for (int l = 1; l < int'(N_LANES); l++) if (lanes.delay[l] > lanes.delay[dead]) dead = l;
    what = $sformatf("dead lane round %0d, kind %0d, lane %0d", rules_rounds, kind, dead);
    $display("%s: delays %p", what, lanes.delay);
    latency_armed = 0;

    if (kind == 0) begin
      for (int l = 0; l < int'(N_LANES); l++) lanes.delay[l] -= 1;
      wait_cycles(12);
      fast_command(1);
      start = cycle;
      wait_cycles(30);
      repeat_dead[dead] = 1;
    end else begin
      fast_command(kind == 1 ? 1 : 2);
      start = cycle;
      rules_wait_measure(kind == 1 ? 200 : 600, what);
      for (int l = 0; l < int'(N_LANES); l++) lanes.delay[l] -= 1;
      if (kind == 1) wait_cycles(start + 30 - cycle);
      repeat_dead[dead] = 1;
    end
    reference_lanes = all_lanes & ~(8'(1) << dead);

    rules_poll_aligned(1500 - (cycle - start), what);
    wait_aligned();
    wait_crossings(10);
    rules_check_lane(dead, 255, 0, 0, what);
    void'(post(0, 32'h1008));
    drain_axi();

    // the lane comes back, and a link-reset aligns on every lane again
    repeat_dead[dead] = 0;
    latency_armed = 0;
    reference_lanes = all_lanes;
    fast_command(2);
    wait_aligned();
    rules_rounds++;
  endtask

  task automatic test_align_dead_lane();
    int delays[8];
    bring_up(20);
    write_reg(32'h1000, 32'h1);
    write_reg(32'h1004, 32'h8);
    for (int l = 0; l < 8; l++) delays[l] = $urandom_range(28, 8);
    delays[$urandom_range(N_LANES - 1, 0)] = 28;
    rules_place(delays);
    for (int round = 0; round < 6; round++) dead_round(round % 3);
    read_counters();
  endtask

  // ---------------------------------------------------------------------------
  // LANE_EN writes while a measurement runs. Lane 3 is the latest lane, two cycles after
  // the latest of the others.

  localparam int VICTIM = 3;

  task automatic lane_en_write(logic [31:0] value);
    bit saved_rush = rush;
    rush = 1;
    write_reg(32'h0010, value);
    rush = saved_rush;
  endtask

  // Every lane enabled and a resync, so that phase 9 falls on lane 3 again
  task automatic lane_en_restore();
    bit [7:0] all_lanes = 8'((1 << N_LANES) - 1);
    config_write(32'h0010, 32'(all_lanes));
    latency_armed = 0;
    reference_lanes = all_lanes;
    fast_command(1);
    wait_aligned();
    wait_crossings(5);
  endtask

  //   kind 0: lane 3 cleared after the first good frame of a resync's measurement
  //   kind 1: the same after a link-reset
  //   kind 2: lane 3 cleared and set again before its frame B
  //   kind 3: lane 3 clear at the resync and set once the measurement runs
  //   kind 4: lane 0, the earliest, cleared after its frame B, which keeps its offset
  //   kind 5: every lane cleared after the first good frame, so that none is left, and set
  //           again 30 cycles later, after which the alignment runs on every lane
  task automatic lane_en_round(int kind);
    bit [7:0] all_lanes = 8'((1 << N_LANES) - 1);
    bit [7:0] without = all_lanes & ~(8'(1) << VICTIM);
    string what = $sformatf("LANE_EN round %0d, kind %0d", rules_rounds, kind);
    $display("%s: delays %p", what, lanes.delay);
    latency_armed = 0;

    if (kind == 3) config_write(32'h0010, 32'(without));
    fast_command(kind == 1 ? 2 : 1);
    rules_wait_measure(600, what);
    if (kind == 4) begin
      int index = (sae_dpi_info(ALIGN_INFO_TARGET) - int'(lanes.first_bx) + ORBIT_LEN) % ORBIT_LEN;
      lock_wait_cycle(lock_crc(0, index) + 3);
      lane_en_write(32'(all_lanes & 8'hFE));
      reference_lanes = all_lanes;
    end else if (kind == 5) begin
      lane_en_write(32'h0);
      wait_cycles(30);
      lane_en_write(32'(all_lanes));
      reference_lanes = all_lanes;
    end else begin
      lane_en_write(32'(kind == 3 ? all_lanes : without));
      if (kind == 2) begin
        wait_cycles(4);
        lane_en_write(32'(all_lanes));
      end
      reference_lanes = without;
    end

    rules_poll_aligned(800, what);
    wait_aligned();
    wait_crossings(10);
    if (kind == 4) begin
      rules_check_lane(0, lanes.delay[VICTIM] - lanes.delay[0], 1, lanes.delay[VICTIM] - lanes.delay[0] <= 40, what);
      rules_check_lane(VICTIM, 0, 1, 1, what);
    end else if (kind == 5) begin
      rules_check_lane(0, lanes.delay[VICTIM] - lanes.delay[0], 1, 1, what);
      rules_check_lane(VICTIM, 0, 1, 1, what);
    end else begin
      rules_check_lane(VICTIM, 255, 1, 0, what);
    end
    void'(post(0, 32'h1008));
    drain_axi();
    lane_en_restore();
    rules_rounds++;
  endtask

  task automatic test_align_lane_en();
    int delays[8];
    int limit;
    bring_up(20);
    for (int l = 0; l < 8; l++) delays[l] = $urandom_range(24, 4);
    delays[0] = 4;
    delays[1] = 24;
    delays[VICTIM] = 24;
    rules_place(delays);

    // lane 3 slips two words later and locks again there
    latency_armed = 0;
    lanes.delay[VICTIM] += 2;
    limit = cycle + 2000;
    while (((sae_dpi_info(INFO_LOCKED) >> VICTIM) & 1) != 0 && cycle < limit) wait_cycles(1);
    while (((sae_dpi_info(INFO_LOCKED) >> VICTIM) & 1) == 0 && cycle < limit) wait_cycles(1);
    sae_checks::check(cycle < limit, "lane 3 did not lock again after its slip");
    lane_en_restore();
    for (int kind = 0; kind < 6; kind++) lane_en_round(kind);
    read_counters();
  endtask

  // ---------------------------------------------------------------------------
  // A second resync whose period start R falls just after the latest CRC word of frame B
  // of the first one's measurement. Lane S is one cycle earlier than the latest lane L,
  // which is disabled for the first resync, so that measurement moves the schedule one
  // cycle earlier and its latest CRC word falls at phase 8.

  //   kind 0: R two cycles after that CRC word, so the first request is still made
  //   kind 1: R eight cycles before it, so the first measurement is given up
  task automatic resync_end_round(int kind, int latest, int second);
    bit [7:0] all_lanes = 8'((1 << N_LANES) - 1);
    bit [7:0] without = all_lanes & ~(8'(1) << latest);
    logic [31:0] aligns_before;
    logic [31:0] aligns_after;
    int index;
    int last_word;
    string what = $sformatf("double resync round %0d, kind %0d", rules_rounds, kind);

    config_write(32'h0010, 32'(without));
    latency_armed = 0;
    reference_lanes = without;
    read_reg(32'h0810, aligns_before);
    wait_cycles($urandom_range(9, 0));
    fast_command(1);
    rules_wait_measure(200, what);
    index = (sae_dpi_info(ALIGN_INFO_TARGET) - int'(lanes.first_bx) + ORBIT_LEN) % ORBIT_LEN;
    last_word = lock_crc(second, index);
    $display("%s: frame b bx %0d, latest CRC word in cycle %0d", what, lock_bx(index), last_word);

    // a command pushed after cycle c is on the port in cycle c + 2
    lock_wait_cycle(last_word - (kind == 0 ? 7 : 16));
    fc_queue.push_back(1);
    wait (fc_queue.size() == 0);

    rules_poll_aligned(600, what);
    wait_aligned();
    wait_crossings(5);
    read_reg(32'h0810, aligns_after);
    sae_checks::check(aligns_after - aligns_before == 1, $sformatf("%s: ALIGNS counted %0d moves, expected 1", what,
                                                     aligns_after - aligns_before));
    rules_check_lane(latest, 255, 1, 0, what);
    rules_check_lane(second, 0, 1, 1, what);

    // back to the latest lane
    config_write(32'h0010, 32'(all_lanes));
    latency_armed = 0;
    reference_lanes = all_lanes;
    fast_command(1);
    wait_aligned();
    rules_rounds++;
  endtask

  task automatic test_align_resync_end();
    int latest = $urandom_range(N_LANES - 1, 0);
    int second = (latest + 1 + $urandom_range(N_LANES - 2, 0)) % int'(N_LANES);
    int spread = $urandom_range(20, 6);
    int delays[8];
    bring_up(20);
    for (int l = 0; l < 8; l++) delays[l] = 4 + $urandom_range(spread - 2, 0);
    delays[second] = 4 + spread - 1;
    delays[latest] = 4 + spread;
    rules_place(delays);
    for (int round = 0; round < 4; round++) resync_end_round(round % 2, latest, second);
    read_counters();
  endtask
