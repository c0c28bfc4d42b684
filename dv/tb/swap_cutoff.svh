// Bank-swap command and STATUS reads around the swap cutoff

  localparam int NO_COMMAND = 1000;
  localparam logic [31:0] STATUS_ADDR[3] = '{32'h001C, 32'h0808, 32'h2000};

  sae_axi_op   status_reads[$];
  int          status_checked;

  // Model cycle of the next swap cutoff, phase 9 of BX 3563
  function automatic int next_cutoff();
    return sae_dpi_info(INFO_CYCLE) + 9 - sae_dpi_info(INFO_PHASE) +
           10 * ((ORBIT_LEN - 1 - sae_dpi_info(INFO_BX) + ORBIT_LEN) % ORBIT_LEN);
  endfunction

  // The loop runs half a cycle after the falling edge, before the model takes
  // this cycle's inputs, so a command queued there reaches the model two model
  // cycles later. Reads are kept up to depth in flight, so that with depth 1 every
  // read meets empty queues and with more the pass cycles trail the handshakes.
  task automatic cutoff_window(int cutoff, int offset, int depth);
    int next_register = 0;
    bit saved_rush = rush;
    rush = 1;
    while (sae_dpi_info(INFO_CYCLE) < cutoff + 75) begin
      int at;
      int in_flight = 0;
      wait_cycles(1);
      #0.5ns;
      at = sae_dpi_info(INFO_CYCLE);
      foreach (status_reads[n]) if (!status_reads[n].done) in_flight++;
      if (at + 2 == cutoff + offset) fc_queue.push_back(3);
      if (at + 1 == cutoff + offset)
        sae_checks::check(fc_valid && fc_cmd == 2'd3, "bank-swap command not driven in its cycle");
      if (at + 1 >= cutoff - 15 && at + 1 <= cutoff + 65 && in_flight < depth) begin
        status_reads.push_back(post(0, STATUS_ADDR[next_register]));
        next_register = (next_register + 1) % 3;
      end
    end
    drain_axi();
    status_checked += status_reads.size();
    status_reads.delete();
    rush = saved_rush;
  endtask

  // One cutoff with a fresh image in the shadow bank
  task automatic cutoff_round(bit armed, int offset, bit swap_expected, bit pending_expected, int depth = 1);
    int shadow = sae_dpi_info(INFO_ACTIVE_BANK) ^ 1;
    int cutoff;
    string write_text;
    string command_text;
    string swap_text;
    string pending_text;
    make_image(shadow, 0, 0);
    load_image(shadow, shadow);
    if (armed) write_reg(32'h0018, 32'h1);
    restart_lanes();
    cutoff = next_cutoff();
    sae_checks::check(cutoff - sae_dpi_info(INFO_CYCLE) > 60, "cutoff too close after the restart");
    while (sae_dpi_info(INFO_CYCLE) < cutoff - 30) wait_cycles(1);
    cutoff_window(cutoff, offset, depth);
    wait_crossings(30);

    sae_checks::check((sae_dpi_info(INFO_LAST_CUTOFF) == cutoff) == swap_expected &&
                      sae_dpi_info(INFO_SWAP_PENDING) == int'(pending_expected),
                      $sformatf("model after the cutoff in cycle %0d: last cutoff %0d, pending %0d", cutoff,
                                sae_dpi_info(INFO_LAST_CUTOFF), sae_dpi_info(INFO_SWAP_PENDING)));
    write_text = armed ? "SWAP written" : "no SWAP write";
    command_text = offset == NO_COMMAND ? "none" :
                   $sformatf("at cutoff%s%0d", offset < 0 ? "-" : "+", offset < 0 ? -offset : offset);
    swap_text = sae_dpi_info(INFO_LAST_CUTOFF) == cutoff ? "swap" : "no swap";
    pending_text = sae_dpi_info(INFO_SWAP_PENDING) != 0 ? "one" : "none";
    $display("cutoff in cycle %0d, %s, command %s, %0d reads in flight: %s, %s pending", cutoff, write_text,
             command_text, depth, swap_text, pending_text);
  endtask

  // Bypass crossings on both sides of a cutoff while the encoder clock still
  // runs, so that the first crossing after the swap that reads the array comes
  // up to six crossings late. One shadow-bank write meets the end of draining.
  task automatic bypass_round(int ahead, int behind, int kind);
    int shadow = sae_dpi_info(INFO_ACTIVE_BANK) ^ 1;
    int cutoff;
    lanes.active = 0;
    latency_armed = 0;
    make_image(shadow, 0, 0);
    load_image(shadow, shadow);
    write_reg(32'h0018, 32'h1);
    restart_lanes();
    cutoff = next_cutoff();
    sae_checks::check(cutoff - sae_dpi_info(INFO_CYCLE) > 10 * ahead + 40, "cutoff too close after the restart");

    while (sae_dpi_info(INFO_CYCLE) < cutoff - 10 * ahead - 12) wait_cycles(1);
    config_write(32'h0008, 32'($urandom_range(2, 1)));
    if (behind < 5) begin
      while (sae_dpi_info(INFO_CYCLE) < cutoff + 10 * behind - 10) wait_cycles(1);
      config_write(32'h0008, 32'h0);
    end
    while (sae_dpi_info(INFO_CYCLE) <= cutoff) wait_cycles(1);
    race_single(cutoff, sae_dpi_info(INFO_RELEASE) - 2 + kind, kind == 0 ? "end of draining" : "after draining");
    if (behind >= 5) begin
      while (sae_dpi_info(INFO_CYCLE) < cutoff + 10 * behind - 10) wait_cycles(1);
      config_write(32'h0008, 32'h0);
    end
    wait_swap();
    wait_crossings(20);
    sae_checks::check(sae_dpi_info(INFO_LAST_CUTOFF) == cutoff,
                      $sformatf("no swap at the cutoff in cycle %0d", cutoff));
    $display("cutoff in cycle %0d, bypass from %0d crossings before it to %0d after", cutoff, ahead, behind);
  endtask

  task automatic test_swap_bypass();
    bring_up(20);
    for (int behind = 1; behind <= 6; behind++)
      for (int kind = 0; kind < 2; kind++) bypass_round($urandom_range(2, 0), behind, kind);
    read_image(0);
    read_image(1);
    read_counters();
  endtask

  // A round without a SWAP write or command after each folded command shows in
  // the frames whether the design armed a second swap. A command in the cutoff
  // period is folded into the swap at C, armed or not.
  task automatic test_swap_cutoff();
    if ($test$plusargs("bypass")) begin
      test_swap_bypass();
      return;
    end
    bring_up(20);
    cutoff_round(0, -10, 1, 0);
    cutoff_round(0, NO_COMMAND, 0, 0, 3);
    cutoff_round(1, -9, 1, 0);
    cutoff_round(0, NO_COMMAND, 0, 0);
    cutoff_round(1, -4, 1, 0, 3);
    cutoff_round(0, NO_COMMAND, 0, 0);
    cutoff_round(1, 0, 1, 0);
    cutoff_round(0, NO_COMMAND, 0, 0, 3);
    cutoff_round(1, 1, 1, 1, 3);
    cutoff_round(0, NO_COMMAND, 1, 0);
    cutoff_round(0, -5, 1, 0, 3);
    cutoff_round(0, NO_COMMAND, 0, 0);

    // the encoder clock off, which leaves the release at C+D as well
    config_write(32'h0008, 32'h1);
    wait_crossings(IDLE_DRAIN);
    cutoff_round(1, NO_COMMAND, 1, 0);
    cutoff_round(1, NO_COMMAND, 1, 0, 3);
    config_write(32'h0008, 32'h0);
    wait_crossings(IDLE_DRAIN);

    $display("STATUS reads around cutoffs: %0d", status_checked);
    read_image(0);
    read_image(1);
    read_counters();
  endtask
