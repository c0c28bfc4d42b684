// Mode, lane count and unit enable changes landing on every phase of the crossing

  localparam int LANDING_MODE = 0;
  localparam int LANDING_LANES = 1;
  localparam int LANDING_CLK_EN = 2;
  localparam int LANDING_LANE_EN = 3;
  localparam int LANDING_SWAP = 4;
  localparam int LANDING_KINDS = 5;
  localparam int LOG_DEPTH = 256;

  bit  landing_watch;
  int  landing_phase_log[LOG_DEPTH];
  int  landing_frame_log[LOG_DEPTH];
  int  landing_count[LANDING_KINDS];
  int  landing_phases[LANDING_KINDS][10];
  int  landing_frame_slots[11];
  int  queued_landings;
  int  queued_delays[int];
  int  current_mode;
  int  current_lanes;
  bit [4:0] current_clk_en;
  bit [7:0] current_lane_en;
  int  swaps_seen;

  // Phase and frame position of every cycle
  always @(negedge clk) begin
    #1.5ns;
    if (landing_watch && running && cycle > 0) begin
      automatic int slot = (cycle - 1) % LOG_DEPTH;
      landing_phase_log[slot] = sae_dpi_info(INFO_PHASE);
      if (in_expected_frame) landing_frame_log[slot] = frame_cycle - 1;
      else if (tick == last_eof_tick) landing_frame_log[slot] = last_short ? 1 : 9;
      else landing_frame_log[slot] = 10;
    end
  end

  // One register write, aimed so that its address and data handshake falls on the given
  // phase with both queues empty
  task automatic land_write(int kind, logic [31:0] addr, logic [31:0] data);
    sae_axi_op op;
    bit saved_rush = rush;
    int phase = landing_count[kind] % 10;
    int limit;

    drain_axi();
    limit = cycle + 200;
    while (sae_dpi_info(INFO_PHASE) != (phase + 9) % 10 && cycle < limit) wait_cycles(1);
    rush = 1;
    op = post(1, addr, data);
    wait_op(op);
    rush = saved_rush;
    wait_cycles(1);

    if (last_write_pass != last_write_handshake + 2)
      $display("cycle %0d: write %h with empty queues passed %0d cycles after its handshake", cycle, addr,
               last_write_pass - last_write_handshake);
    landing_phases[kind][landing_phase_log[last_write_handshake % LOG_DEPTH]]++;
    landing_frame_slots[landing_frame_log[last_write_handshake % LOG_DEPTH]]++;
    landing_count[kind]++;
  endtask

  // The same write behind a few scratch and shadow-bank writes whose responses are held
  // back for a while, so that its pass cycle comes later than two cycles after its handshake
  task automatic land_queued(logic [31:0] addr, logic [31:0] data);
    sae_axi_op op;
    int saved_valid = valid_percent;
    int saved_ready = ready_percent;
    int earlier = $urandom_range(3, 1);

    drain_axi();
    valid_percent = 100;
    ready_percent = 0;
    for (int i = 0; i < earlier; i++) begin
      if ($urandom_range(1, 0) != 0) begin
        void'(post(1, 32'h0020, $urandom));
      end else begin
        sae_axi_op bank_write;
        int slice;
        int word;
        do begin
          slice = $urandom_range(39, 0);
          word = $urandom_range(9, 0);
        end while (!word_mapped(slice, word));
        bank_write = post(1, bank_addr(sae_dpi_info(INFO_ACTIVE_BANK) ^ 1, slice, word, $urandom_range(1, 0)),
                          $urandom);
        timed_ops.push_back(bank_write);
      end
    end
    op = post(1, addr, data);
    wait_cycles($urandom_range(12, 2));
    ready_percent = $urandom_range(1, 0) != 0 ? 100 : 40;
    wait_op(op);
    valid_percent = saved_valid;
    ready_percent = saved_ready;
    wait_cycles(1);
    queued_delays[last_write_pass - last_write_handshake]++;
    queued_landings++;
  endtask

  task automatic land_mode(int mode);
    if ($urandom_range(3, 0) == 0) land_queued(32'h0008, 32'(mode));
    else land_write(LANDING_MODE, 32'h0008, 32'(mode));
    current_mode = mode;
  endtask

  task automatic land_lanes(int lanes);
    if ($urandom_range(3, 0) == 0) land_queued(32'h000C, 32'(lanes));
    else land_write(LANDING_LANES, 32'h000C, 32'(lanes));
    current_lanes = lanes;
  endtask

  task automatic land_clk_en(bit [4:0] enables);
    land_write(LANDING_CLK_EN, 32'h0014, 32'(enables));
    current_clk_en = enables;
  endtask

  task automatic land_lane_en(bit [7:0] enables);
    land_write(LANDING_LANE_EN, 32'h0010, 32'(enables));
    current_lane_en = enables;
  endtask

  function automatic int other_value(int value, int low, int high);
    int pick = $urandom_range(high - 1, low);
    return pick >= value ? pick + 1 : pick;
  endfunction

  task automatic pick_pattern();
    int kinds[4] = '{0, 1, 2, 4};
    int occupancies[3] = '{5, 30, 100};
    lanes.pattern.kind = kinds[$urandom_range(3, 0)];
    lanes.pattern.occupancy = occupancies[$urandom_range(2, 0)];
  endtask

  // A few writes to random mapped words of the shadow bank, checked by pass cycle
  task automatic shadow_writes(int count);
    for (int i = 0; i < count; i++) begin
      sae_axi_op op;
      int bank = sae_dpi_info(INFO_ACTIVE_BANK) ^ 1;
      int slice;
      int word;
      do begin
        slice = $urandom_range(39, 0);
        word = $urandom_range(9, 0);
      end while (!word_mapped(slice, word));
      op = post(1, bank_addr(bank, slice, word, $urandom_range(1, 0)), $urandom,
                $urandom_range(3, 0) == 0 ? 4'($urandom) : 4'hF);
      timed_ops.push_back(op);
    end
    drain_axi();
  endtask

  // Mode and lane count changes, one crossing or a few apart
  task automatic change_burst(int changes, bit bypass_only);
    for (int i = 0; i < changes; i++) begin
      if ($urandom_range(2, 0) == 0) begin
        land_lanes(other_value(current_lanes, 2, 4));
      end else if (bypass_only) begin
        land_mode(current_mode == 1 ? 2 : 1);
      end else begin
        land_mode(other_value(current_mode, 0, 2));
      end
      if ($urandom_range(4, 0) == 0) pick_pattern();
      if ($urandom_range(5, 0) == 0) shadow_writes($urandom_range(6, 1));
      wait_crossings($urandom_range(3, 0));
    end
  endtask

  // One input lane off for a few crossings; the schedule and the reference lanes stay
  task automatic lane_enable_blink();
    bit [7:0] all_lanes = 8'((1 << N_LANES) - 1);
    int lane = $urandom_range(N_LANES - 1, 0);
    land_lane_en(all_lanes & ~(8'(1) << lane));
    wait_crossings($urandom_range(4, 0));
    land_lane_en(all_lanes);
  endtask

  // Trigger on or off, written after the drain so that no encoder crossing is still in flight
  task automatic trigger_settings();
    case ($urandom_range(2, 0))
      0: begin
        void'(post(1, 32'h1800, 32'hFFFFF));
        void'(post(1, 32'h1804, 32'hFFFFF));
      end
      1: begin
        void'(post(1, 32'h1800, 32'($urandom_range(20000, 200))));
        void'(post(1, 32'h1804, 32'($urandom_range(5000, 0))));
      end
      default: begin
        void'(post(1, 32'h1800, 32'h0));
        void'(post(1, 32'h1804, 32'h0));
      end
    endcase
    void'(post(1, 32'h1808, 32'($urandom_range(5, 0))));
    drain_axi();
  endtask

  // Bypass modes with the encoder and trigger clocks off, then back to the encoder
  task automatic bypass_segment();
    if (current_mode == 0) land_mode($urandom_range(2, 1));
    wait_crossings(IDLE_DRAIN);
    trigger_settings();
    land_clk_en(5'h13);
    change_burst($urandom_range(12, 6), 1);
    if ($urandom_range(1, 0) != 0) lane_enable_blink();
    land_clk_en(5'h1F);
    wait_crossings($urandom_range(3, 1));
    land_mode(0);
  endtask

  // Encoder mode with the bypass clock off, then out to a bypass mode
  task automatic encoder_segment();
    if (current_mode != 0) land_mode(0);
    wait_crossings(IDLE_DRAIN);
    land_clk_en(5'h0F);
    for (int i = $urandom_range(6, 3); i > 0; i--) begin
      land_lanes(other_value(current_lanes, 2, 4));
      wait_crossings($urandom_range(3, 0));
    end
    if ($urandom_range(1, 0) != 0) lane_enable_blink();
    land_clk_en(5'h1F);
    wait_crossings($urandom_range(3, 1));
    land_mode($urandom_range(2, 1));
  endtask

  task automatic mixed_segments(int segments);
    for (int s = 0; s < segments; s++) begin
      pick_pattern();
      case ($urandom_range(3, 0))
        0: bypass_segment();
        1: encoder_segment();
        2: lane_enable_blink();
        default: change_burst($urandom_range(15, 5), 0);
      endcase
    end
  endtask

  // New shadow image, swap armed on a landed write, and a link-reset that moves the
  // schedule near the orbit wrap while mode and lane count writes keep landing
  task automatic swap_with_move();
    int bank = sae_dpi_info(INFO_ACTIVE_BANK) ^ 1;
    make_image(bank, 0, 0);
    load_image(bank, bank);
    land_write(LANDING_SWAP, 32'h0018, 32'h1);
    land_lane_en(8'((1 << N_LANES) - 1));
    latency_armed = 0;
    start_lanes(30);
    wait_crossings(2);
    fork
      begin
        fast_command(2);
        wait_aligned();
      end
      change_burst(4, 0);
    join
    wait_swap_landing();
    change_burst(10, 0);
  endtask

  task automatic wait_swap_landing();
    int limit = cycle + 3000;
    while (sae_dpi_info(INFO_SWAP_PENDING) != 0 && cycle < limit) change_burst(1, 0);
    sae_checks::check(cycle < limit, "swap after the move never took effect");
    swaps_seen++;
  endtask

  task automatic test_mode_phase();
    int crossings;
    int start;
    if (!$value$plusargs("crossings=%d", crossings)) crossings = 3000;
    bring_up(30);
    current_mode = 0;
    current_lanes = 2;
    current_clk_en = 5'h1F;
    current_lane_en = 8'((1 << N_LANES) - 1);
    landing_watch = 1;
    start = cycle;

    // every phase for each kind before anything else
    change_burst(40, 0);
    mixed_segments(6);
    swap_with_move();
    mixed_segments(6);
    swap_with_move();
    while (cycle - start < 10 * crossings) mixed_segments(1);
    if (current_clk_en != 5'h1F) land_clk_en(5'h1F);
    land_mode(0);
    wait_crossings(20);
    landing_watch = 0;

    for (int kind = 0; kind < LANDING_KINDS; kind++) begin
      string text = "";
      for (int phase = 0; phase < 10; phase++) text = {text, $sformatf(" %0d", landing_phases[kind][phase])};
      $display("landings of kind %0d by phase:%s", kind, text);
      if (kind <= LANDING_LANE_EN)
        foreach (landing_phases[kind][phase])
          sae_checks::check(landing_phases[kind][phase] > 0,
                            $sformatf("no write of kind %0d landed in phase %0d", kind, phase));
    end
    $display("landings by frame cycle (10 between frames): %p", landing_frame_slots);
    for (int slot = 0; slot < 10; slot++)
      sae_checks::check(landing_frame_slots[slot] > 0, $sformatf("no write landed in frame cycle %0d", slot));
    $display("queued landings %0d, pass cycles after the handshake: %p", queued_landings, queued_delays);
    sae_checks::check(queued_landings > 0, "no write landed behind queued writes");
    $display("swaps %0d, crossings %0d", swaps_seen, (cycle - start) / 10);
    read_image(0);
    read_image(1);
    read_counters();
  endtask
