// Schedule moves, mode and clock changes between a swap cutoff and the release

  localparam int WINDOW_FIRST_BX = 3505;

  localparam int WINDOW_MODE_ON = 0;
  localparam int WINDOW_CLOCK_ON = 1;
  localparam int WINDOW_MODE_OFF = 2;
  localparam int WINDOW_CLOCK_OFF = 3;

  // Short periods and added cycles of a move to an earlier schedule, from the table of the specification
  function automatic void earlier_move(int distance, output int short_periods, output int added);
    case (distance)
      1: begin short_periods = 1; added = 7; end
      9: begin short_periods = 2; added = 7; end
      10: begin short_periods = 2; added = 6; end
      25: begin short_periods = 4; added = 7; end
      49: begin short_periods = 7; added = 7; end
      default: begin short_periods = 5; added = 1; end
    endcase
  endfunction

  // All lanes enabled, one of them distance cycles late, so that the schedule
  // follows it. Beyond 40 cycles the other lanes are out of the window until the
  // late lane is left out.
  task automatic late_schedule(int distance, output int latest);
    bit [7:0] all_lanes = 8'((1 << N_LANES) - 1);
    int base = distance <= 40 ? $urandom_range(40 - distance, 0) : $urandom_range(5, 0);
    lanes.active = 0;
    latency_armed = 0;
    start_lanes(0, WINDOW_FIRST_BX);
    latest = $urandom_range(N_LANES - 1, 0);
    for (int l = 0; l < int'(N_LANES); l++) lanes.delay[l] = base;
    lanes.delay[latest] = base + distance;
    config_write(32'h0010, 32'(all_lanes));
    reference_lanes = all_lanes;
    wait_crossings(2);
    fast_command(2);
    wait_aligned();
  endtask

  // The late lane is disabled and a resync takes effect in R, periods_before
  // periods before the cutoff. Every other lane delivers a crossing in R-1 or
  // later, and the request for the earlier schedule reaches the timing unit in
  // R+52 to R+61. The move then starts after the period that ends in T = R+59,
  // or R+69 for a move of one or two cycles. R is chosen so that the first short
  // period is C+1+10*start_period.
  task automatic earlier_round(int distance, int start_period, int parity);
    bit [7:0] all_lanes = 8'((1 << N_LANES) - 1);
    int latest;
    int cutoff;
    int resync;
    int last_full;
    int short_periods;
    int added;
    int first_added;
    int first_full;
    int periods_before = (distance <= 2 ? 7 : 6) - start_period;

    write_reg(32'h0018, 32'h1);
    late_schedule(distance, latest);
    config_write(32'h000C, 32'($urandom_range(4, 2)));
    latency_armed = 0;
    config_write(32'h0010, 32'(all_lanes & ~(8'(1) << latest)));
    reference_lanes = all_lanes & ~(8'(1) << latest);
    cutoff = next_cutoff();
    sae_checks::check(cutoff - sae_dpi_info(INFO_CYCLE) > 10 * periods_before + 20, "cutoff too close after the restart");

    resync = cutoff - 10 * periods_before + 1;
    last_full = resync + (distance <= 2 ? 69 : 59);
    earlier_move(distance, short_periods, added);
    first_added = last_full + 2 * short_periods + 1;
    first_full = first_added + added;
    $display("cutoff in cycle %0d, lane %0d left out, earlier by %0d, short periods from %s, added cycles from %s",
             cutoff, latest, distance, after_cutoff(last_full + 1 - cutoff), after_cutoff(first_added - cutoff));
    plan_access(PLAN_COMMAND, resync - 5, 32'd0, 32'd1);
    plan_release_checks(cutoff, stretch_release(cutoff, last_full + 1, 2 * short_periods + added), parity);
    run_plan(cutoff, cutoff + 90);
    wait_crossings(12);
    latency_armed = 1;
    wait_crossings(10);

    sae_checks::check(sae_dpi_info(INFO_LAST_CUTOFF) == cutoff,
                      $sformatf("no swap at the cutoff in cycle %0d", cutoff));
    sae_checks::check(sae_dpi_info(INFO_LAST_MOVE) == first_full,
                      $sformatf("earlier move after the cutoff in cycle %0d: first new period in %s, planned %s", cutoff,
                                after_cutoff(sae_dpi_info(INFO_LAST_MOVE) - cutoff), after_cutoff(first_full - cutoff)));
    check_release(cutoff, stretch_release(cutoff, last_full + 1, 2 * short_periods + added));
    $display("release after %s", after_cutoff(sae_dpi_info(INFO_RELEASE) - cutoff));
  endtask

  // A first resync moves the schedule nine cycles later from C+11, as in
  // swap_move, so the release comes at C+D+9. A second one, sent in C+5 with the
  // late lane disabled again, waits for the first full period on the new
  // schedule (C+20), and its move back to the earlier schedule comes after
  // C+79. A resync takes effect only at a full period start and its request
  // reaches the timing unit at least 52 cycles later, so the second move cannot
  // come before the release.
  task automatic second_alignment_round(int parity);
    bit [7:0] all_lanes = 8'((1 << N_LANES) - 1);
    int latest;
    int cutoff;

    write_reg(32'h0018, 32'h1);
    early_schedule(9, latest, WINDOW_FIRST_BX);
    config_write(32'h000C, 32'($urandom_range(4, 2)));
    latency_armed = 0;
    config_write(32'h0010, 32'(all_lanes));
    reference_lanes = all_lanes;
    cutoff = next_cutoff();
    sae_checks::check(cutoff - sae_dpi_info(INFO_CYCLE) > 100, "cutoff too close after the restart");

    $display("cutoff in cycle %0d, late lane %0d by 9 cycles, two resyncs", cutoff, latest);
    plan_access(PLAN_COMMAND, cutoff - 64, 32'd0, 32'd1);
    plan_access(PLAN_WRITE, cutoff + 1, 32'h0010, 32'(all_lanes & ~(8'(1) << latest)));
    plan_access(PLAN_COMMAND, cutoff + 5, 32'd0, 32'd1);
    plan_release_checks(cutoff, cutoff + SWAP_DRAIN + 9, parity);
    run_plan(cutoff, cutoff + 100);
    reference_lanes = all_lanes & ~(8'(1) << latest);
    wait_crossings(12);
    latency_armed = 1;
    wait_crossings(10);

    sae_checks::check(sae_dpi_info(INFO_LAST_CUTOFF) == cutoff,
                      $sformatf("no swap at the cutoff in cycle %0d", cutoff));
    sae_checks::check(sae_dpi_info(INFO_LAST_MOVE) == cutoff + 91,
                      $sformatf("second move after the cutoff in cycle %0d: first new period in %s, planned C+91",
                                cutoff, after_cutoff(sae_dpi_info(INFO_LAST_MOVE) - cutoff)));
    check_release(cutoff, cutoff + SWAP_DRAIN + 9);
  endtask

  // Rounds in which the encoder clock starts or stops in C+effect.
  //   WINDOW_MODE_ON    bypass past the drain, MODE into encoder mode
  //   WINDOW_CLOCK_ON   encoder mode with CLK_EN bit 2 clear, the bit set
  //   WINDOW_MODE_OFF   encoder mode, MODE out of it in C+effect-(L+40)
  //   WINDOW_CLOCK_OFF  MODE out of encoder mode in C+26-(L+40), bit 2 cleared
  // In the last kind the drain keeps the encoder clocked up to C+25, and the
  // last encoder frame has left by C-20.
  // The frames of encoder crossings read out while bit 2 is clear are not
  // defined and only their header and CRC are compared. In the other kinds
  // every frame is compared.
  task automatic clock_window_round(int kind, int effect, int parity);
    logic [31:0] bypass = 32'($urandom_range(2, 1));
    int cutoff;
    string names[4] = '{"MODE into encoder mode", "CLK_EN bit 2 set", "encoder gated after MODE out of it",
                        "CLK_EN bit 2 cleared"};

    write_reg(32'h0018, 32'h1);
    if (kind == WINDOW_CLOCK_ON) begin
      undefined_from = cycle;
      undefined_to = 1 << 30;
      config_write(32'h0008, 32'h0);
    end
    restart_lanes(WINDOW_FIRST_BX);
    cutoff = next_cutoff();
    sae_checks::check(cutoff - sae_dpi_info(INFO_CYCLE) > CLOCK_DRAIN + 14, "cutoff too close after the restart");

    $display("cutoff in cycle %0d, %s in %s", cutoff, names[kind], after_cutoff(effect));
    case (kind)
      WINDOW_MODE_ON: plan_access(PLAN_WRITE, cutoff + effect - 3, 32'h0008, 32'h0);
      WINDOW_CLOCK_ON: begin
        plan_access(PLAN_WRITE, cutoff + effect - 3, 32'h0014, 32'h1F);
        undefined_to = cutoff + effect;
      end
      WINDOW_MODE_OFF: plan_access(PLAN_WRITE, cutoff + effect - CLOCK_DRAIN - 3, 32'h0008, bypass);
      default: begin
        plan_access(PLAN_WRITE, cutoff + 26 - CLOCK_DRAIN - 3, 32'h0008, bypass);
        plan_access(PLAN_WRITE, cutoff + effect - 3, 32'h0014, 32'h1B);
      end
    endcase
    plan_release_checks(cutoff, cutoff + SWAP_DRAIN, parity);
    run_plan(cutoff, cutoff + 90);
    wait_crossings(12);

    sae_checks::check(sae_dpi_info(INFO_LAST_CUTOFF) == cutoff,
                      $sformatf("no swap at the cutoff in cycle %0d", cutoff));
    check_release(cutoff, cutoff + SWAP_DRAIN);
  endtask

  // PRESCALE 1 selects every crossing, so that undefined frames cannot shift the selection
  task automatic select_every_crossing();
    config_write(32'h0008, 32'h1);
    wait_crossings(IDLE_DRAIN);
    write_reg(32'h1808, 32'h1);
    config_write(32'h0008, 32'h0);
  endtask

  task automatic test_swap_window();
    string part;
    if (!$value$plusargs("part=%s", part)) part = "moves";
    bring_up(20);
    lanes.pattern.occupancy = 100;

    // Both banks hold random images from here on, and every round swaps them
    // without a reload. A cycle of each round's plan meets D, the other D+1.
    make_image(0, 0, 0);
    load_image(0, 0);

    // Nine added cycles after each period of the drain, up to the period that
    // holds D and one more, and earlier moves whose short periods start in the
    // last periods of the drain and in its second one
    if (part == "moves") begin
      int last = (SWAP_DRAIN - 1) / 10;
      int earlier[8][2] = '{'{25, last}, '{9, last - 1}, '{10, last - 2}, '{39, last}, '{1, last}, '{39, 1},
                            '{49, last}, '{49, 1}};
      for (int parity = 0; parity < 2; parity++) begin
        for (int late = 0; late <= last; late++) begin
          lanes.pattern.kind = $urandom_range(4, 0);
          move_round(9, late, parity, 0, WINDOW_FIRST_BX);
        end
        foreach (earlier[i]) begin
          lanes.pattern.kind = $urandom_range(4, 0);
          earlier_round(earlier[i][0], earlier[i][1], parity);
        end
        second_alignment_round(parity);
      end
    end else begin
      int kinds[2] = '{WINDOW_CLOCK_OFF, WINDOW_CLOCK_ON};
      if (part == "mode") kinds = '{WINDOW_MODE_OFF, WINDOW_MODE_ON};
      if (part == "clock") select_every_crossing();
      for (int parity = 0; parity < 2; parity++)
        for (int effect = 1; effect <= 16; effect++)
          foreach (kinds[i]) begin
            lanes.pattern.kind = $urandom_range(4, 0);
            clock_window_round(kinds[i], effect, (effect + i + parity) % 2);
          end
      // trigger counts of undefined frames are not defined either
      config_write(32'h0008, 32'h1);
      wait_crossings(IDLE_DRAIN);
      write_reg(32'h180C, 32'h0);
      write_reg(32'h1810, 32'h0);
    end

    $display("weight STATUS reads by pass cycle after D: %p", release_reads);
    $display("old-bank writes by pass cycle after D: %p", release_writes);
    check_release_writes();
    read_image(0);
    read_image(1);
    read_counters();
  endtask
