// Global resets in mid-run, after which the senders start again at another first BX

  // Crossing the sender clock has reached, before the lane delays
  function automatic int newest_sent();
    return (tick - lanes.start_cycle) / 10;
  endfunction

  bit new_bx_watch;
  int new_bx_headers;

  // Every header on the lanes must carry the BX of the current start
  always @(negedge clk) begin
    int position;
    int unsigned bx;
    #0.5ns;
    if (new_bx_watch && lanes.active)
      for (int l = 0; l < int'(N_LANES); l++) begin
        position = tick - lanes.delay[l] - lanes.start_cycle;
        if (position < 0 || position % 10 != 0) continue;
        bx = (lanes.first_bx + 32'(position / 10)) % ORBIT_LEN;
        new_bx_headers++;
        if (lane_data[l] != {4'hA, 12'(bx)})
          sae_checks::check(0, $sformatf("tick %0d: lane %0d header %h for crossing %0d, first bx %0d", tick, l,
                                         lane_data[l], position / 10, lanes.first_bx));
      end
  end

  // The last frame must be of the current start. Its first word left the latency
  // after the latest lane's header of that crossing, and at most 19 cycles ago.
  function automatic void check_frames_bx(string when);
    int latest = 0;
    int behind = (int'(lanes.first_bx) + newest_sent() - last_sof_bx + ORBIT_LEN) % ORBIT_LEN;
    for (int l = 0; l < int'(N_LANES); l++) if (lanes.delay[l] > latest) latest = lanes.delay[l];
    sae_checks::check(behind >= (latest + LATENCY) / 10 && behind <= (latest + LATENCY + 19) / 10,
                      $sformatf("%s: last frame bx %0d is %0d crossings behind the senders (first bx %0d)", when,
                                last_sof_bx, behind, lanes.first_bx));
  endfunction

  // Traffic until the new start has passed every index the old one had built
  task automatic traffic_past(int reached);
    int done = 0;
    while (done < 200 || newest_sent() < reached + 20) begin
      mixed_traffic(100);
      done += 100;
    end
  endtask

  task automatic test_reset_new_bx();
    int reached;
    int unsigned first_bx;
    new_bx_watch = 1;
    bring_up(30);
    mixed_traffic(200);

    // senders stop at the release, then a full bring-up at a later first BX
    reached = newest_sent();
    reset_mid_frame();
    lanes.active = 0;
    first_cycle_access();
    configure_random();
    make_image(1, 0, 0);
    load_image(1, 1);
    write_reg(32'h0018, 32'h1);
    first_bx = $urandom_range(3520, 3490);
    $display("cycle %0d: reset, senders from bx %0d, old start at crossing %0d", cycle, first_bx, reached);
    start_lanes(30, first_bx);
    wait_aligned();
    wait_swap();
    config_write(32'h0008, 32'h0);
    traffic_past(reached);
    check_frames_bx("encoder traffic");

    // senders restart with the release, on the reset configuration
    reached = newest_sent();
    reset_mid_frame();
    first_bx = $urandom_range(3000, 100);
    $display("cycle %0d: reset, senders from bx %0d, old start at crossing %0d", cycle, first_bx, reached);
    start_lanes(20, first_bx);
    first_cycle_access();
    wait_aligned();
    traffic_past(reached);
    check_frames_bx("traffic on the reset configuration");

    // the design aligns on the old stream, then the senders restart with a link-reset
    reset_mid_frame();
    first_cycle_access();
    wait_aligned();
    mixed_traffic(100);
    check_frames_bx("traffic on the old stream");
    reached = newest_sent();
    first_bx = $urandom_range(40, 0);
    $display("cycle %0d: senders from bx %0d, old start at crossing %0d", cycle, first_bx, reached);
    restart_lanes(first_bx);
    traffic_past(reached);
    check_frames_bx("traffic after the link-reset");
    read_counters();
    sae_checks::check(new_bx_headers > 1000, $sformatf("only %0d lane headers checked", new_bx_headers));
    $display("lane headers checked %0d", new_bx_headers);
  endtask
