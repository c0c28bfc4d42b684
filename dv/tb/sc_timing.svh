// Timing registers and status fields on a running schedule, predicted from the lane timing

  int sc_orbit_reads;
  int sc_phase_reads;

  // The latest lane's CRC word of crossing k arrives in phase 9 of the period of BX first_bx + k
  function automatic int sc_phase_zero_tick(int k);
    int latest = 0;
    for (int l = 0; l < int'(N_LANES); l++) if (lanes.delay[l] > latest) latest = lanes.delay[l];
    return lanes.start_cycle + latest + 10 * k;
  endfunction

  function automatic void sc_schedule_at(int pass, output int phase, output int bx, output int k);
    int offset = pass + release_tick - sc_phase_zero_tick(0);
    k = offset >= 0 ? offset / 10 : -((9 - offset) / 10);
    phase = offset - 10 * k;
    bx = (int'(lanes.first_bx) + k) % ORBIT_LEN;
    if (bx < 0) bx += ORBIT_LEN;
  endfunction

  // Periods of BX 0 that start in the cycles after one pass cycle up to and including another
  function automatic int sc_wraps_between(int from_pass, int to_pass);
    int count = 0;
    int phase;
    int bx;
    int k_from;
    int k_to;
    sc_schedule_at(from_pass, phase, bx, k_from);
    sc_schedule_at(to_pass, phase, bx, k_to);
    for (int k = k_from + 1; k <= k_to; k++) if ((int'(lanes.first_bx) + k) % ORBIT_LEN == 0) count++;
    return count;
  endfunction

  // One read of BX, ORBIT and the timing STATUS each; lone reads are passed in the cycle after
  // their AR handshake, reads in a burst in the cycle that the tracker gives
  task automatic sc_timing_sample(bit burst, ref int last_pass, ref logic [31:0] last_orbit, ref bit have_orbit);
    sae_axi_op ops[3];
    int order[3] = '{0, 1, 2};
    order.shuffle();
    if (!burst) drain_axi();
    foreach (order[i]) begin
      ops[order[i]] = post(0, 32'h0800 + 32'(4 * order[i]));
      if (!burst) begin
        wait_op(ops[order[i]]);
        wait_cycles($urandom_range(12, 0));
      end
    end
    drain_axi();
    foreach (ops[i]) begin
      int pass = burst ? ops[i].pass : ops[i].accepted + 1;
      int phase;
      int bx;
      int k;
      sc_schedule_at(pass, phase, bx, k);
      if (!burst)
        sae_checks::check(ops[i].pass == pass, $sformatf("tracker passes a lone read of %h in %0d, not %0d",
                                                         ops[i].addr, ops[i].pass, pass));
      case (i)
        0: sae_checks::check(ops[i].rdata == 32'(bx), $sformatf("BX read passed in %0d: %0d, schedule gives %0d",
                                                                 pass, ops[i].rdata, bx));
        1: begin
          if (have_orbit)
            sae_checks::check(ops[i].rdata == last_orbit + 32'(sc_wraps_between(last_pass, pass)),
                              $sformatf("ORBIT read passed in %0d (BX %0d phase %0d): %0d, %0d at %0d with %0d wraps between",
                                        pass, bx, phase, ops[i].rdata, last_orbit, last_pass,
                                        sc_wraps_between(last_pass, pass)));
          last_orbit = ops[i].rdata;
          last_pass = pass;
          have_orbit = 1;
          sc_orbit_reads++;
        end
        default: begin
          sae_checks::check(ops[i].rdata == 32'(phase), $sformatf(
                            "timing STATUS read passed in %0d (BX %0d): %h, phase %0d and nothing pending",
                            pass, bx, ops[i].rdata, phase));
          sc_phase_reads++;
        end
      endcase
    end
  endtask

  task automatic sc_status_fields(int bank);
    logic [31:0] value;
    logic [31:0] all = 32'((1 << N_LANES) - 1);
    read_reg(32'h001C, value);
    sae_checks::check(value == (32'h3 | 32'(bank << 3)), $sformatf("global STATUS %h with bank %0d", value, bank));
    read_reg(32'h2000, value);
    sae_checks::check(value == (32'h8 | 32'(bank)), $sformatf("weight store STATUS %h with bank %0d", value, bank));
    read_reg(32'h1008, value);
    sae_checks::check(value == (32'h1_0000 | (all << 8) | all), $sformatf("link STATUS %h", value));
    for (int l = 0; l < int'(N_LANES); l++) begin
      read_reg(32'h1100 + 32'(32 * l), value);
      sae_checks::check(value == 32'h3, $sformatf("L_STATUS of lane %0d: %h", l, value));
    end
  endtask

  // Samples until a given number of BX 0 periods have started
  task automatic sc_timing_until(int wraps, ref int last_pass, ref logic [31:0] last_orbit, ref bit have_orbit);
    int start = cycle;
    int limit = cycle + 10 * ORBIT_LEN * wraps + 4000;
    while (sc_wraps_between(start, cycle) < wraps && cycle < limit) begin
      sc_timing_sample($urandom_range(3, 0) == 0, last_pass, last_orbit, have_orbit);
      wait_cycles($urandom_range(200, 0));
    end
    for (int i = 0; i < 20; i++) sc_timing_sample(1'($urandom_range(1, 0)), last_pass, last_orbit, have_orbit);
  endtask

  task automatic test_sc_timing();
    int last_pass;
    logic [31:0] last_orbit;
    bit have_orbit = 0;
    int phase;
    int bx;
    int k;
    bring_up(20);
    sc_status_fields(1);

    // one orbit wrap on the schedule as it came up
    sc_timing_until(1, last_pass, last_orbit, have_orbit);
    sc_status_fields(1);

    // a resync clears ORBIT; it is sent well away from BX 0, so no wrap comes before it takes effect
    do begin
      wait_cycles(10);
      sc_schedule_at(cycle, phase, bx, k);
    end while (bx < 200 || bx > ORBIT_LEN - 200);
    latency_armed = 0;
    fast_command(1);
    wait_aligned();
    have_orbit = 0;
    sc_timing_sample(0, last_pass, last_orbit, have_orbit);
    sae_checks::check(last_orbit == 0, $sformatf("ORBIT reads %0d after a resync with no wrap since", last_orbit));
    sc_timing_until(1, last_pass, last_orbit, have_orbit);
    sae_checks::check(last_orbit == 1, $sformatf("ORBIT reads %0d after the first wrap since a resync", last_orbit));
    sc_status_fields(1);
    $display("sc_timing: %0d phase reads, %0d orbit reads", sc_phase_reads, sc_orbit_reads);
    read_counters();
  endtask
