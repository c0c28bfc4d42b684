// Orbit-zero and bank-swap commands in the period of a swap cutoff

  localparam logic [31:0] WEIGHT_STATUS = 32'h2000;
  localparam logic [31:0] OZ_MISS_ADDR = 32'h080C;
  // Weight store STATUS bits
  localparam logic [31:0] STATUS_PENDING = 32'h2;
  localparam logic [31:0] STATUS_INIT_DONE = 32'h8;

  // Half a cycle after a falling edge the model has not yet taken this cycle's
  // inputs, so a command queued there reaches it two model cycles later
  task automatic command_at(int target, int command);
    sae_checks::check(sae_dpi_info(INFO_CYCLE) + 2 <= target,
                      $sformatf("command %0d for cycle %0d queued too late", command, target));
    while (sae_dpi_info(INFO_CYCLE) + 2 < target) begin
      wait_cycles(1);
      #0.5ns;
    end
    fc_queue.push_back(command);
    wait_cycles(1);
    #0.5ns;
    sae_checks::check(fc_valid && fc_cmd == 2'(command) && sae_dpi_info(INFO_CYCLE) + 1 == target,
                      $sformatf("command %0d not driven in cycle %0d", command, target));
  endtask

  // A read whose AR handshake falls in the cycle before the given pass cycle
  task automatic read_passed_at(int pass, logic [31:0] addr, output logic [31:0] data);
    sae_axi_op op;
    bit saved_rush = rush;
    drain_axi();
    while (sae_dpi_info(INFO_CYCLE) + 3 < pass) begin
      wait_cycles(1);
      #0.5ns;
    end
    rush = 1;
    op = post(0, addr);
    wait_op(op);
    rush = saved_rush;
    sae_checks::check(op.pass == pass, $sformatf("read %h passed in cycle %0d, aimed at %0d", addr, op.pass, pass));
    data = op.rdata;
  endtask

  // Traffic up to a few crossings before the cycle
  task automatic traffic_until(int target);
    while (sae_dpi_info(INFO_CYCLE) + 1100 < target) mixed_traffic(100);
    while (sae_dpi_info(INFO_CYCLE) + 60 < target) wait_cycles(10);
  endtask

  // A swap armed by a SWAP write with the schedule running, and an orbit-zero
  // 1 to 8 cycles before each of three cutoffs. Each wrap swaps a fresh image in.
  task automatic test_swap_orbit_zero();
    int offsets[3] = '{-1, -8, -4};
    bring_up(20);
    for (int wrap = 0; wrap < 3; wrap++) begin
      int shadow = sae_dpi_info(INFO_ACTIVE_BANK) ^ 1;
      int cutoff;
      logic [31:0] status;
      logic [31:0] misses;
      make_image(shadow, 0, 0);
      load_image(shadow, shadow);
      write_reg(32'h0018, 32'h1);
      cutoff = next_cutoff();
      traffic_until(cutoff);
      command_at(cutoff + offsets[wrap], 0);
      read_passed_at(cutoff + 60, WEIGHT_STATUS, status);
      read_reg(OZ_MISS_ADDR, misses);
      sae_checks::check(sae_dpi_info(INFO_LAST_CUTOFF) == cutoff && sae_dpi_info(INFO_ACTIVE_BANK) == shadow,
                        $sformatf("model at the cutoff in cycle %0d: last cutoff %0d, active bank %0d", cutoff,
                                  sae_dpi_info(INFO_LAST_CUTOFF), sae_dpi_info(INFO_ACTIVE_BANK)));
      sae_checks::check(status == (STATUS_INIT_DONE | 32'(shadow)) && misses == 0,
                        $sformatf("orbit-zero at C%0d: STATUS %h, OZ_MISS %0d", offsets[wrap], status, misses));
      $display("wrap %0d: orbit-zero at C%0d, STATUS at C+60 %h, OZ_MISS %0d", wrap, offsets[wrap], status, misses);
      wait_crossings(50);
    end
    read_image(0);
    read_image(1);
    read_counters();
  endtask

  // Nothing armed, one bank-swap command at C+offset and the STATUS read at
  // C+60, each offset from a fresh reset with an image in bank 1
  task automatic test_swap_command_cutoff();
    for (int offset = -12; offset <= 1; offset++) begin
      int cutoff;
      logic [31:0] status;
      logic [31:0] expected;
      reset_design(4);
      lanes.active = 0;
      make_image(1, 0, 0);
      load_image(1, 1);
      start_lanes(20);
      wait_aligned();
      cutoff = next_cutoff();
      sae_checks::check(cutoff - sae_dpi_info(INFO_CYCLE) > 30, "cutoff too close after the alignment");
      command_at(cutoff + offset, 3);

      // the old roles in C, with nothing pending unless the command armed the swap first
      if (offset <= -5) begin
        read_passed_at(cutoff, WEIGHT_STATUS, status);
        $display("command at C%0d: STATUS at C %h", offset, status);
      end

      read_passed_at(cutoff + 60, WEIGHT_STATUS, status);
      expected = offset <= 0 ? STATUS_INIT_DONE | 32'h1 : STATUS_INIT_DONE | STATUS_PENDING;
      sae_checks::check((sae_dpi_info(INFO_LAST_CUTOFF) == cutoff) == (offset <= 0),
                        $sformatf("model: command at C%s%0d, last cutoff %0d, cutoff %0d", offset < 0 ? "-" : "+",
                                  offset < 0 ? -offset : offset, sae_dpi_info(INFO_LAST_CUTOFF), cutoff));
      sae_checks::check(status == expected, $sformatf("command at C%s%0d: STATUS at C+60 %h, expected %h",
                                                      offset < 0 ? "-" : "+", offset < 0 ? -offset : offset,
                                                      status, expected));
      $display("command at C%s%0d: STATUS at C+60 %h", offset < 0 ? "-" : "+", offset < 0 ? -offset : offset,
               status);
      wait_crossings(20);
    end
    read_counters();
  endtask

  // A resync 60 to 69 cycles before the cutoff, with the lanes where they
  // were, asks for the running schedule in the cutoff's period. That request
  // is no move, so the armed swap still takes place at C.
  task automatic test_swap_resync_matching();
    int offsets[3] = '{-69, -65, -60};
    foreach (offsets[round]) begin
      int cutoff;
      logic [31:0] status;
      reset_design(4);
      lanes.active = 0;
      make_image(1, 0, 0);
      load_image(1, 1);
      start_lanes(20);
      wait_aligned();
      write_reg(32'h0018, 32'h1);
      cutoff = next_cutoff();
      sae_checks::check(cutoff + offsets[round] - sae_dpi_info(INFO_CYCLE) > 10,
                        "cutoff too close after the alignment");
      command_at(cutoff + offsets[round], 1);
      read_passed_at(cutoff + 60, WEIGHT_STATUS, status);
      sae_checks::check(sae_dpi_info(INFO_LAST_CUTOFF) == cutoff,
                        $sformatf("model: resync at C%0d, last cutoff %0d, cutoff %0d", offsets[round],
                                  sae_dpi_info(INFO_LAST_CUTOFF), cutoff));
      sae_checks::check(status == (STATUS_INIT_DONE | 32'h1),
                        $sformatf("resync at C%0d: STATUS at C+60 %h", offsets[round], status));
      $display("resync at C%0d: STATUS at C+60 %h", offsets[round], status);
      wait_crossings(20);
    end
    read_counters();
  endtask
