// Fast commands in every mode

task automatic test_cov_fast_commands();
  bring_up(20);
  for (int mode = 0; mode < 3; mode++) begin
    config_write(32'h0008, 32'(mode));
    lanes.pattern.kind = $urandom_range(4, 0);
    lanes.pattern.occupancy = $urandom_range(1, 0) != 0 ? 100 : 5;
    wait_crossings(20);

    // BX jumps to zero, so the lanes are out of window until the resync
    latency_armed = 0;
    fast_command(0);
    wait_crossings(50);
    latency_armed = 0;
    fast_command(1);
    wait_aligned();
    wait_crossings(20);

    latency_armed = 0;
    fast_command(2);
    wait_aligned();
    wait_crossings(20);

    fast_command(3);
    wait_crossings(30);
  end
  config_write(32'h0008, 32'h0);
  wait_crossings(20);
  read_counters();
endtask
