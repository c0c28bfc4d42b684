// CLK_EN bit 2 set just after a swap cutoff taken with the encoder clock off

  localparam logic [4:0] ENCODER_OFF = 5'h1B;

  // The lanes stay in a bypass mode, where the encoder clock counts as off with
  // or without bit 2, so every frame is defined. Draining must still end at C+D.
  task automatic clock_on_round(int pass_offset, int parity);
    int shadow = sae_dpi_info(INFO_ACTIVE_BANK) ^ 1;
    int cutoff;
    int clock_write;

    make_image(shadow, 0, 0);
    load_image(shadow, shadow);
    config_write(32'h0008, 32'($urandom_range(2, 1)));
    write_reg(32'h0018, 32'h1);
    restart_lanes();
    cutoff = next_cutoff();
    sae_checks::check(cutoff - sae_dpi_info(INFO_CYCLE) > 40, "cutoff too close after the restart");

    $display("cutoff in cycle %0d, CLK_EN write aimed at %s", cutoff, after_cutoff(pass_offset));
    plan_access(PLAN_WRITE, cutoff + pass_offset - 2, 32'h0014, 32'h1F);
    plan_release_checks(cutoff, cutoff + SWAP_DRAIN, parity);
    run_plan(cutoff, cutoff + 90);
    foreach (plan_ops[i])
      if (plan_ops[i].addr == 32'h0014) clock_write = plan_passes[i] - cutoff;
    wait_crossings(12);

    sae_checks::check(sae_dpi_info(INFO_LAST_CUTOFF) == cutoff,
                      $sformatf("no swap at the cutoff in cycle %0d", cutoff));
    sae_checks::check(clock_write == pass_offset,
                      $sformatf("cutoff %0d: CLK_EN write passed in %s, aimed at %s", cutoff,
                                after_cutoff(clock_write), after_cutoff(pass_offset)));
    check_release(cutoff, cutoff + SWAP_DRAIN);

    config_write(32'h0014, 32'(ENCODER_OFF));
  endtask

  task automatic test_swap_clock_on();
    int offsets[6] = '{1, 5, 10, 14, 15, 16};
    bring_up(20);
    lanes.pattern.occupancy = 100;
    config_write(32'h0008, 32'h1);
    wait_crossings(IDLE_DRAIN);
    config_write(32'h0014, 32'(ENCODER_OFF));
    foreach (offsets[i]) begin
      lanes.pattern.kind = $urandom_range(4, 0);
      clock_on_round(offsets[i], i % 2);
    end
    $display("weight STATUS reads by pass cycle after D: %p", release_reads);
    $display("old-bank writes by pass cycle after D: %p", release_writes);
    check_release_writes();
    read_image(0);
    read_image(1);
    read_counters();
  endtask
