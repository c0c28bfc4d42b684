// LOCK_GOOD and LOCK_BAD written while lanes hunt, lock and lose lock

  // Written values, and the lock losses we expect from our own count
  int lock_good_value = 4;
  int lock_bad_value = 4;
  int lock_losses[8];

  int lock_masks[int];
  int lock_landed[string];
  int lock_missed;
  int lock_rounds;
  int lock_slips;
  int lock_relinks;

  // A value of 0 acts as 1
  function automatic int lock_effective(int value);
    return value == 0 ? 1 : value;
  endfunction

  function automatic string lock_name(logic [31:0] addr);
    return addr == 32'h1000 ? "LOCK_GOOD" : "LOCK_BAD";
  endfunction

  // Crossing whose words lane l is sending now, the model cycle of the CRC word of
  // crossing index on lane l, and the cycle of that frame's verdict two cycles later
  function automatic int lock_sending(int l);
    return (tick - lanes.start_cycle - lanes.delay[l]) / 10;
  endfunction

  function automatic int lock_crc(int l, int index);
    return lanes.start_cycle + lanes.delay[l] + 10 * index + 9 - release_tick;
  endfunction

  function automatic int lock_verdict(int l, int index);
    return lock_crc(l, index) + 2;
  endfunction

  function automatic int lock_bx(int index);
    return int'((lanes.first_bx + 32'(index)) % ORBIT_LEN);
  endfunction

  // Waits to just after the falling edge of the given model cycle
  task automatic lock_wait_cycle(int at);
    #0.5ns;
    while (sae_dpi_info(INFO_CYCLE) < at) begin
      wait_cycles(1);
      #0.5ns;
    end
  endtask

  // Lane error masks of the full frames, by BX
  task automatic lock_watch();
    forever begin
      wait_cycles(1);
      if (out_sof && out_data[1][7:6] != 2'd3) lock_masks[int'(out_data[0][11:0])] = int'(out_data[1][15:8]);
    end
  endtask

  // Posts a write whose first cycle in effect is the given model cycle. With empty
  // queues the handshake comes two cycles after the post and E = H+3.
  task automatic lock_land(logic [31:0] addr, int value, int effect, string label);
    sae_axi_op op;
    bit saved_rush = rush;
    drain_axi();
    lock_wait_cycle(effect - 5);
    rush = 1;
    op = post(1, addr, 32'(value));
    wait_op(op);
    rush = saved_rush;
    if (addr == 32'h1000) lock_good_value = value;
    else lock_bad_value = value;
    $display("  handshake %0d, pass %0d, in effect %0d", op.paired, op.pass, op.pass + 1);
    if (op.pass + 1 == effect) begin
      lock_landed[$sformatf("%s %s", lock_name(addr), label)]++;
    end else begin
      lock_missed++;
      $display("note: %s %0d in effect at %0d, aimed at %0d", lock_name(addr), value, op.pass + 1, effect);
    end
  endtask

  // Bad CRCs or lost words on one lane from crossing first on
  function automatic void lock_corrupt(int l, int first, int count);
    for (int index = first; index < first + count; index++) begin
      sae_crossing x = lanes.crossing(index);
      if ($urandom_range(1, 0) != 0) begin
        x.crc_error[l] = 1;
      end else begin
        x.lost[l] = 1;
        x.lost_word[l] = $urandom_range(8, 1);
      end
    end
  endfunction

  // Lane error mask bit of the victim on either side of the flagged crossings
  task automatic lock_check_masks(int victim, int first, int last, string what);
    for (int index = first - 1; index <= last + 2; index++) begin
      int bx = lock_bx(index);
      bit flagged = index >= first && index <= last;
      if (!lock_masks.exists(bx)) begin
        sae_checks::check(0, $sformatf("%s: no frame of bx %0d", what, bx));
        continue;
      end
      sae_checks::check(lock_masks[bx] == (flagged ? 1 << victim : 0),
                        $sformatf("%s: bx %0d lane error mask %h, expected %h", what, bx, lock_masks[bx],
                                  flagged ? 1 << victim : 0));
    end
  endtask

  task automatic lock_check_losses(string what);
    for (int l = 0; l < int'(N_LANES); l++) begin
      logic [31:0] data;
      read_reg(32'h1108 + 32'(32 * l), data);
      sae_checks::check(int'(data) == lock_losses[l],
                        $sformatf("%s: LOCK_LOSS of lane %0d is %0d, expected %0d", what, l, data, lock_losses[l]));
    end
  endtask

  // One change of LOCK_GOOD or LOCK_BAD on a victim lane whose frames we spoil, in
  // effect one cycle before (side -1), in (0) or after (+1) the verdict it decides.
  // With side up to 0 the verdict takes the new value, with side +1 the old one.
  //   kind 0: LOCK_BAD lowered to n, n frames spoilt, loss only with the new value
  //   kind 1: LOCK_BAD raised, as many frames spoilt as the old value, loss only with the old
  //   kind 2: LOCK_GOOD lowered while the lane hunts after a loss, relock one frame earlier
  //   kind 3: LOCK_GOOD raised while the lane hunts, relock at the old value
  task automatic lock_round(int kind, int side);
    int victim = $urandom_range(N_LANES - 1, 0);
    int good = lock_effective(lock_good_value);
    int bad = lock_effective(lock_bad_value);
    int first = lock_sending(victim) + 3;
    int spoilt;
    int target;
    int value;
    int last;
    int lost_at = -1;
    logic [31:0] addr = kind < 2 ? 32'h1004 : 32'h1000;
    string what;

    case (kind)
      0: begin
        spoilt = $urandom_range(bad - 1, 1);
        value = spoilt == 1 && $urandom_range(1, 0) != 0 ? 0 : spoilt;
        target = first + spoilt - 1;
        if (side <= 0) lost_at = target;
      end
      1: begin
        spoilt = bad;
        value = $urandom_range(bad + 3, bad + 1);
        target = first + spoilt - 1;
        if (side > 0) lost_at = target;
      end
      2: begin
        spoilt = bad;
        lost_at = first + spoilt - 1;
        value = $urandom_range(good - 1, 1);
        target = lost_at + value;
        if (value == 1 && $urandom_range(1, 0) != 0) value = 0;
      end
      default: begin
        spoilt = bad;
        lost_at = first + spoilt - 1;
        value = $urandom_range(good + 3, good + 1);
        target = lost_at + good;
      end
    endcase

    // the lane relocks on the frame that brings its run of good frames to the value in effect
    last = first + spoilt - 1;
    if (kind < 2 && lost_at >= 0) last = lost_at + good;
    if (kind == 2) last = side <= 0 ? target : target + 1;
    if (kind == 3) last = side <= 0 ? lost_at + value : target;
    if (lost_at >= 0) lock_losses[victim]++;

    what = $sformatf("lane %0d, %s %0d to %0d in effect at verdict %0d of bx %0d, bx %0d to %0d spoilt", victim,
                     lock_name(addr), kind < 2 ? lock_bad_value : lock_good_value, value, side, lock_bx(target),
                     lock_bx(first), lock_bx(first + spoilt - 1));
    $display("op lock round: %s", what);
    lock_masks.delete();
    lock_corrupt(victim, first, spoilt);
    lock_land(addr, value, lock_verdict(victim, target) + side, $sformatf("side %0d", side));

    // the frame after the last flagged one leaves L cycles after the latest CRC word
    while (sae_dpi_info(INFO_CYCLE) < lock_verdict(victim, last + 3) + 50 + LATENCY) wait_cycles(1);
    lock_check_masks(victim, first, last, what);
    lock_rounds++;
  endtask

  // A word slip on a lane that is not the latest, so that the schedule stays. The
  // lane's verdicts keep their old cycles until it loses the lock, and every frame
  // from the slip on is bad there. LOCK_BAD changes at the verdict that decides the
  // loss, and the model decides the relock and the frames.
  task automatic lock_slip(int side);
    int latest = 0;
    int victim;
    int first;
    int slip_at;
    int bad = lock_effective(lock_bad_value);
    int value;
    int target;
    int step;
    bit lower = bad > 1 && $urandom_range(1, 0) != 0;

    for (int l = 0; l < int'(N_LANES); l++) if (lanes.delay[l] > lanes.delay[latest]) latest = l;
    victim = (latest + $urandom_range(N_LANES - 1, 1)) % N_LANES;
    step = lanes.delay[victim] + 2 < lanes.delay[latest] && (lanes.delay[victim] == 0 || $urandom_range(1, 0) != 0)
           ? 1 : -1;
    if (lanes.delay[victim] == 0 && step < 0) step = 1;
    reference_lanes[victim] = 0;
    first = lock_sending(victim) + 4;
    if (lower) value = $urandom_range(bad - 1, 1);
    else value = $urandom_range(bad + 2, bad + 1);
    target = first + (lower ? value : bad) - 1;
    slip_at = lock_crc(victim, first - 1) + $urandom_range(9, 1);
    lock_losses[victim]++;
    $display("op lock slip: lane %0d by %0d before bx %0d, LOCK_BAD %0d to %0d in effect at verdict %0d of bx %0d",
             victim, step, lock_bx(first), lock_bad_value, value, side, lock_bx(target));

    fork
      begin
        lock_wait_cycle(slip_at - 2);
        lanes.delay[victim] += step;
      end
      lock_land(32'h1004, value, lock_verdict(victim, target) + side, $sformatf("slip side %0d", side));
    join
    wait_crossings(lock_effective(lock_bad_value) + lock_effective(lock_good_value) + 14);
    sae_checks::check(sae_dpi_info(INFO_LOCKED) == (1 << N_LANES) - 1,
                      $sformatf("lane %0d not locked again after its slip", victim));
    lock_slips++;
  endtask

  // A link-reset puts every lane in hunt at R, and the frame in flight then is the
  // first good one. LOCK_GOOD changes at the verdict that can lock the lane whose
  // verdicts come last after R. The schedule is the same either way, so a timed read
  // of its L_STATUS shows which value the verdict took.
  task automatic lock_relink(int side);
    int last_lane = 0;
    int reset_at;
    int first[8];
    int good = lock_effective(lock_good_value);
    int value;
    int target;
    bit lower = good > 2 && $urandom_range(1, 0) != 0;

    latency_armed = 0;
    fc_queue.push_back(2);
    #0.5ns;
    while (sae_dpi_info(INFO_LOCKED) != 0) begin
      wait_cycles(1);
      #0.5ns;
    end
    reset_at = sae_dpi_info(INFO_CYCLE);
    for (int l = 0; l < int'(N_LANES); l++) begin
      first[l] = lock_sending(l) - 2;
      while (lock_crc(l, first[l]) < reset_at) first[l]++;
      if (lock_crc(l, first[l]) > lock_crc(last_lane, first[last_lane])) last_lane = l;
    end
    if (lower) value = $urandom_range(good - 1, 2);
    else value = $urandom_range(good + 2, good + 1);
    target = first[last_lane] + (lower ? value : good) - 1;
    $display("op lock link-reset at %0d: LOCK_GOOD %0d to %0d in effect at verdict %0d of bx %0d on lane %0d",
             reset_at, lock_good_value, value, side, lock_bx(target), last_lane);
    lock_land(32'h1000, value, lock_verdict(last_lane, target) + side, $sformatf("link-reset side %0d", side));

    // read passed between the two verdicts that could lock the lane
    lock_wait_cycle(lock_verdict(last_lane, target) + 4);
    begin
      bit saved_rush = rush;
      bit locked = lower ? side <= 0 : side > 0;
      sae_axi_op op;
      rush = 1;
      op = post(0, 32'h1100 + 32'(32 * last_lane));
      timed_ops.push_back(op);
      wait_op(op);
      rush = saved_rush;
      $display("  L_STATUS of lane %0d passed in %0d reads %h, model %h", last_lane, op.pass, op.rdata, op.exp_data);
      sae_checks::check(op.pass == lock_verdict(last_lane, target) + 7 && op.rdata[0] == locked,
                        $sformatf("L_STATUS of lane %0d passed in %0d reads %h, expected lock %0b", last_lane,
                                  op.pass, op.rdata, locked));
    end
    wait_aligned();
    lock_relinks++;
  endtask

  // Kinds in the order raise, lower, so that each lowering has room
  task automatic test_op_lock_flight();
    int kinds[4] = '{1, 0, 3, 2};
    bring_up(30);
    lanes.pattern.kind = 4;
    lanes.pattern.occupancy = 100;
    fork
      lock_watch();
    join_none
    wait_crossings(5);
    lock_check_losses("before the writes");

    change_from = cycle;
    change_to = 32'h7FFF_FFFF;
    for (int round = 0; round < 2; round++)
      for (int side = -1; side <= 1; side++)
        foreach (kinds[k]) lock_round(kinds[k], side);
    lock_check_losses("after the spoilt frames");

    for (int side = -1; side <= 1; side++) lock_slip(side);
    for (int side = -1; side <= 1; side++) lock_slip(side);
    lock_check_losses("after the slips");

    // a lane locking in the cycle of R would hide R from us
    write_reg(32'h1000, 32'h4);
    lock_good_value = 4;
    for (int round = 0; round < 2; round++)
      for (int side = -1; side <= 1; side++) lock_relink(side);
    wait_crossings(10);
    change_to = cycle;

    read_counters();
    $display("op lock rounds %0d, slips %0d, link-resets %0d, landings %p, missed %0d", lock_rounds, lock_slips,
             lock_relinks, lock_landed, lock_missed);
    $display("op lock frames after the first write compared with the model %0d, %0d of them differing",
             change_frames, change_differing_frames);
    sae_checks::check(lock_missed == 0, $sformatf("%0d writes missed the cycle they were aimed at", lock_missed));
    sae_checks::check(lock_rounds == 24 && lock_slips == 6 && lock_relinks == 6,
                      "op_lock_flight did not finish its rounds");
  endtask
