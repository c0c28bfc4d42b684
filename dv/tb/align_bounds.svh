// Alignments whose frame B, second lane or LANE_EN write falls on a boundary cycle

  int  bounds_rounds;

  function automatic bit [7:0] bounds_all();
    return 8'((1 << N_LANES) - 1);
  endfunction

  // Crossing index of the model's target crossing B
  function automatic int bounds_index();
    return (sae_dpi_info(ALIGN_INFO_TARGET) - int'(lanes.first_bx) + ORBIT_LEN) % ORBIT_LEN;
  endfunction

  // Lane 0 alone aligns after a link-reset on the given delays, so that phase 9 falls on its
  // CRC word and a resync takes lane 0's frame at R-1 as the first good frame. The other
  // lanes lock while they are disabled.
  task automatic bounds_anchor(int delays[8], string what);
    int limit;
    config_write(32'h0010, 32'h1);
    latency_armed = 0;
    start_lanes(0, 3300 + $urandom_range(150, 0));
    lanes.delay = delays;
    reference_lanes = 8'h1;
    wait_crossings(2);
    fast_command(2);
    wait_aligned();

    limit = cycle + 3000;
    while (sae_dpi_info(INFO_LOCKED) != int'(bounds_all()) && cycle < limit) wait_cycles(1);
    sae_checks::check(cycle < limit, $sformatf("%s: lanes %h locked, expected every lane", what,
                                               sae_dpi_info(INFO_LOCKED)));
    config_write(32'h0010, 32'(bounds_all()));
  endtask

  // Resync, and the crossing index of frame B once the model measures. The first good frame
  // must be lane 0's, whose verdict the model has just taken.
  task automatic bounds_resync(string what, output int index);
    latency_armed = 0;
    fast_command(1);
    rules_wait_measure(200, what);
    index = bounds_index();
    sae_checks::check(cycle - lock_verdict(0, index - 5) >= 0 && cycle - lock_verdict(0, index - 5) <= 2,
                      $sformatf("%s: first good frame bx %0d not lane 0's frame ending in cycle %0d (now %0d)",
                                what, lock_bx(index - 5), lock_crc(0, index - 5), cycle));
  endtask

  // STATUS read in every cycle of a stretch, each compared with the model in its pass cycle.
  // The log gives the pass cycles and the cycle in which the model turned aligned.
  task automatic bounds_reads(int count, string what);
    sae_axi_op ops[$];
    int aligned_from = -1;
    string passes = "";
    for (int i = 0; i < count; i++) begin
      ops.push_back(post(0, 32'h001C));
      wait_cycles(1);
      if (aligned_from < 0 && sae_dpi_info(INFO_ALIGNED) != 0) aligned_from = sae_dpi_info(INFO_CYCLE);
    end
    foreach (ops[i]) begin
      wait_op(ops[i]);
      passes = {passes, $sformatf(" %0d", ops[i].pass)};
    end
    $display("%s: STATUS passes%s, model aligned by cycle %0d", what, passes, aligned_from);
  endtask

  task automatic bounds_status(int from, int count, string what);
    bit saved_rush = rush;
    drain_axi();
    lock_wait_cycle(from - 2);
    rush = 1;
    bounds_reads(count, what);
    rush = saved_rush;
    drain_axi();
  endtask

  task automatic bounds_finish(int first_b, string what);
    bounds_status(first_b + 50, 8, what);
    rules_poll_aligned(600, what);
    wait_aligned();
    wait_crossings(10);
  endtask

  function automatic void bounds_delays(output int delays[8], input int last_gap);
    for (int l = 0; l < 8; l++) delays[l] = 4 + $urandom_range(40, 1);
    delays[0] = 4;
    delays[N_LANES-1] = 4 + last_gap;
  endfunction

  // Offsets as the specification gives them, for frame B at crossing index and a first good
  // frame whose CRC word came in cycle first. Lanes in spoilt send frame B with a bad CRC, and
  // a frame B before the first good frame is not timed. Returns the first CRC word of frame B.
  function automatic int bounds_offsets(int index, int first, bit [7:0] spoilt, output int offsets[8]);
    int crc[8];
    int first_b = -1;
    int latest = -1;
    for (int l = 0; l < int'(N_LANES); l++) begin
      crc[l] = lock_crc(l, index);
      if (spoilt[l] || crc[l] < first) crc[l] = -1;
      else if (first_b < 0 || crc[l] < first_b) first_b = crc[l];
    end
    for (int l = 0; l < int'(N_LANES); l++)
      if (crc[l] >= 0 && crc[l] > first_b + 50) crc[l] = -1;
      else if (crc[l] > latest) latest = crc[l];
    for (int l = 0; l < 8; l++) offsets[l] = l < int'(N_LANES) && crc[l] >= 0 ? latest - crc[l] : 255;
    return first_b;
  endfunction

  // ---------------------------------------------------------------------------
  // Frame B of the only delivering lane 100, 101 or 102 cycles after the first good frame.
  // Lane 0 gives the first good frame, and the last lane is placed gap - 50 cycles after it.
  // Frame B has a bad CRC on every other lane. Up to 101 cycles the last lane delivers frame
  // B alone. At 102 the measurement starts again on the lowest lane with a CRC word in that
  // cycle. With early set that is lane 1, two cycles after lane 0, and every lane but the
  // last then delivers the new frame B. Otherwise it is the last lane's frame B itself, and
  // lane 0 sends the new frame B before that, so it is left out.

  task automatic restart_round(int gap, bit early);
    int delays[8];
    int offsets[8];
    int index;
    int first;
    int first_b;
    int restart_lane;
    int last = int'(N_LANES) - 1;
    bit [7:0] spoilt = bounds_all() & ~(8'(1) << last);
    string what = $sformatf("restart round %0d, frame B %0d cycles after the first good frame", bounds_rounds,
                            gap);
    bounds_delays(delays, gap - 50);
    for (int l = 1; l < last; l++) if ((delays[l] - 4) % 10 == 2) delays[l]++;
    if (gap > 101 && early) delays[1] = 6;
    restart_lane = last;
    for (int l = last - 1; l >= 0; l--) if ((delays[l] - 4) % 10 == 2) restart_lane = l;
    $display("%s: delays %p", what, delays);
    bounds_anchor(delays, what);

    bounds_resync(what, index);
    for (int l = 0; l < last; l++) lanes.crossing(index).crc_error[l] = 1;
    first = lock_crc(0, index - 5);
    sae_checks::check(lock_crc(last, index) - first == gap,
                      $sformatf("%s: frame B of lane %0d %0d cycles after the first good frame", what, last,
                                lock_crc(last, index) - first));
    if (gap <= 101) begin
      first_b = bounds_offsets(index, first, spoilt, offsets);
    end else begin
      // the crossing of the frame 102 cycles after the first one, plus five
      index = index + (102 - (delays[restart_lane] - 4)) / 10;
      first = first + 102;
      first_b = bounds_offsets(index, first, 0, offsets);
    end
    reference_lanes = 0;
    for (int l = 0; l < int'(N_LANES); l++) reference_lanes[l] = offsets[l] != 255;

    if (gap <= 101) begin
      bounds_finish(first_b, what);
    end else begin
      // the model starts again at the verdict of that frame
      int target = sae_dpi_info(ALIGN_INFO_TARGET);
      int limit = cycle + 200;
      while (sae_dpi_info(ALIGN_INFO_TARGET) == target && cycle < limit) wait_cycles(1);
      sae_checks::check(cycle - first - 2 >= 0 && cycle - first - 2 <= 2 &&
                        sae_dpi_info(ALIGN_INFO_TARGET) == lock_bx(index),
                        $sformatf("%s: measurement started again in cycle %0d on bx %0d, expected %0d on bx %0d",
                                  what, cycle, sae_dpi_info(ALIGN_INFO_TARGET), first + 2, lock_bx(index)));
      bounds_finish(first_b, what);
    end
    for (int l = 0; l < int'(N_LANES); l++) rules_check_lane(l, offsets[l], 1, offsets[l] <= 40, what);
    void'(post(0, 32'h0810));
    void'(post(0, 32'h1008));
    drain_axi();
    bounds_rounds++;
  endtask

  task automatic test_align_restart_edge();
    bring_up(20);
    for (int round = 0; round < 6; round++) restart_round(100 + round % 3, round < 3);
    quiet_lanes();
    read_counters();
  endtask

  // ---------------------------------------------------------------------------
  // The last lane's frame B 50 or 51 cycles after lane 0's, which comes first. At 50 the
  // last lane joins and sets phase 9, at 51 it is left out with offset 255. The others lie
  // 1 to 40 cycles after lane 0.

  task automatic window_round(int gap);
    int delays[8];
    int index;
    int latest_other = 0;
    int last = int'(N_LANES) - 1;
    int latest;
    string what = $sformatf("window round %0d, second lane %0d cycles after the first frame B", bounds_rounds,
                            gap);
    bounds_delays(delays, gap);
    for (int l = 1; l < last; l++) latest_other = delays[l] - 4 > latest_other ? delays[l] - 4 : latest_other;
    latest = gap <= 50 ? gap : latest_other;
    $display("%s: delays %p", what, delays);
    bounds_anchor(delays, what);

    bounds_resync(what, index);
    reference_lanes = gap <= 50 ? bounds_all() : bounds_all() & ~(8'(1) << last);
    bounds_finish(lock_crc(0, index), what);
    rules_check_lane(last, gap <= 50 ? 0 : 255, 1, gap <= 50, what);
    for (int l = 0; l < last; l++) rules_check_lane(l, latest - (delays[l] - 4), 1, latest - (delays[l] - 4) <= 40,
                                                    what);
    void'(post(0, 32'h0810));
    void'(post(0, 32'h1008));
    drain_axi();
    bounds_rounds++;
  endtask

  task automatic test_align_window_edge();
    bring_up(20);
    for (int round = 0; round < 6; round++) window_round(50 + round % 2);
    quiet_lanes();
    read_counters();
  endtask

  // ---------------------------------------------------------------------------
  // LANE_EN writes in effect from cycle V+side, for V the verdict of a lane's frame B and
  // side -2 to 2. A frame counts with the enables of its verdict cycle, so a participant
  // cleared at V or earlier leaves with offset 255, and one cleared later keeps its offset.
  // A lane that was clear at the resync stays out whenever it is set. The last lane is the
  // latest, two cycles after the next one and 20 to 32 after lane 0, the earliest.

  task automatic edge_land(logic [31:0] value, int effect, string what);
    sae_axi_op op;
    sae_axi_op reads[$];
    bit saved_rush = rush;
    int aligned_from = -1;
    string passes = "";
    drain_axi();
    sae_checks::check(sae_dpi_info(INFO_CYCLE) < effect - 8, $sformatf("%s: too late to land LANE_EN at %0d",
                                                                    what, effect));

    // STATUS posted in every cycle from E-8 to E+8, so that the aligned bit is compared in
    // every cycle around a request at V-1 to V+1. With empty queues the write's handshake
    // comes two cycles after its post, and E = H+3.
    rush = 1;
    for (int at = effect - 8; at <= effect + 8; at++) begin
      lock_wait_cycle(at);
      if (at == effect - 5) op = post(1, 32'h0010, value);
      reads.push_back(post(0, 32'h001C));
      if (aligned_from < 0 && sae_dpi_info(INFO_ALIGNED) != 0) aligned_from = at;
      if (at < effect + 8) wait_cycles(1);
    end
    wait_op(op);
    foreach (reads[i]) begin
      wait_op(reads[i]);
      passes = {passes, $sformatf(" %0d", reads[i].pass)};
    end
    rush = saved_rush;
    sae_checks::check(op.pass + 1 == effect, $sformatf("%s: LANE_EN %h in effect from %0d, aimed at %0d", what, value,
                                                       op.pass + 1, effect));
    $display("%s: LANE_EN %h in effect from cycle %0d, STATUS passes%s, model aligned by cycle %0d", what, value,
             op.pass + 1, passes, aligned_from);
    drain_axi();
  endtask

  //   kind 0: the last lane cleared
  //   kind 1: lane 0 cleared
  //   kind 2: lane 0 clear at the resync and set again
  task automatic enable_round(int kind, int side, int delays[8]);
    bit [7:0] all_lanes = bounds_all();
    int last = int'(N_LANES) - 1;
    int target = kind == 0 ? last : 0;
    bit [7:0] without = all_lanes & ~(8'(1) << target);
    bit keeps = kind != 2 && side > 0;
    int index;
    int latest;
    string what = $sformatf("enable round %0d, kind %0d, in effect at V%s%0d", bounds_rounds, kind,
                            side < 0 ? "-" : "+", side < 0 ? -side : side);
    $display("%s: delays %p", what, delays);

    if (kind == 2) config_write(32'h0010, 32'(without));
    latency_armed = 0;
    fast_command(1);
    rules_wait_measure(200, what);
    index = bounds_index();
    $display("%s: verdict of frame B of lane %0d in cycle %0d", what, target, lock_verdict(target, index));
    edge_land(kind == 2 ? all_lanes : without, lock_verdict(target, index) + side, what);
    reference_lanes = kind == 0 && !keeps ? without : all_lanes;

    rules_poll_aligned(600, what);
    wait_aligned();
    wait_crossings(10);
    latest = kind == 0 && !keeps ? delays[last] - 2 : delays[last];
    for (int l = 0; l < int'(N_LANES); l++)
      if (l == target && !keeps) rules_check_lane(l, 255, 1, 0, what);
      else rules_check_lane(l, latest - delays[l], 1, latest - delays[l] <= 40, what);
    void'(post(0, 32'h0810));
    void'(post(0, 32'h1008));
    drain_axi();
    lane_en_restore();
    bounds_rounds++;
  endtask

  task automatic test_align_enable_edge();
    int delays[8];
    int last = int'(N_LANES) - 1;
    int next = $urandom_range(last - 1, 1);
    int spread = $urandom_range(32, 20);
    bring_up(20);
    for (int l = 0; l < 8; l++) delays[l] = 4 + $urandom_range(spread - 3, 1);
    delays[0] = 4;
    delays[next] = 4 + spread - 2;
    delays[last] = 4 + spread;
    rules_place(delays);
    for (int kind = 0; kind < 3; kind++)
      for (int side = -2; side <= 2; side++) enable_round(kind, side, delays);
    read_counters();
  endtask
