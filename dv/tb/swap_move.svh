// Bank swap followed at once by a move to a later schedule

  localparam int PLAN_READ = 0;
  localparam int PLAN_WRITE = 1;
  localparam int PLAN_COMMAND = 2;
  localparam int NOT_PASSED = -1000000;

  typedef struct {
    int          kind;
    int          handshake;
    logic [31:0] addr;
    logic [31:0] data;
  } plan_entry;

  plan_entry   plan[$];
  sae_axi_op   plan_ops[$];
  int          plan_offsets[$];
  int          plan_passes[$];
  int          release_writes[int];
  int          release_reads[int];

  function automatic void plan_access(int kind, int handshake, logic [31:0] addr, logic [31:0] data = 0);
    plan_entry entry;
    entry.kind = kind;
    entry.handshake = handshake;
    entry.addr = addr;
    entry.data = data;
    plan.push_back(entry);
  endfunction

  // Old-bank word that the release makes writable again
  function automatic logic [31:0] old_bank_word(int bank);
    int slice = $urandom_range(31, 0);
    int word = $urandom_range(N_LANES - 1, 0);
    image[bank][slice][word] = 'x;
    return bank_addr(bank, slice, word, $urandom_range(1, 0));
  endfunction

  function automatic string after_cutoff(int offset);
    return $sformatf("C%s%0d", offset < 0 ? "-" : "+", offset < 0 ? -offset : offset);
  endfunction

  function automatic void note_passes();
    foreach (plan_ops[i])
      if (plan_passes[i] == NOT_PASSED && plan_ops[i].seen)
        plan_passes[i] = plan_ops[i].write ? last_write_pass : last_read_pass;
  endfunction

  // Each entry is posted two model cycles ahead of its handshake, the same lead
  // as in race_single. Pass cycles are picked up one cycle after the response
  // appears, before the next response of the same direction can overwrite them.
  task automatic run_plan(int cutoff, int stop);
    bit saved_rush = rush;
    plan_ops.delete();
    plan_offsets.delete();
    plan_passes.delete();
    drain_axi();
    rush = 1;
    while (sae_dpi_info(INFO_CYCLE) < stop) begin
      int at;
      wait_cycles(1);
      #0.5ns;
      at = sae_dpi_info(INFO_CYCLE);
      note_passes();
      foreach (plan[i]) begin
        if (plan[i].handshake != at + 2) continue;
        if (plan[i].kind == PLAN_COMMAND) begin
          fc_queue.push_back(int'(plan[i].data));
        end else begin
          sae_axi_op op = post(plan[i].kind == PLAN_WRITE, plan[i].addr, plan[i].data);
          if (plan[i].kind == PLAN_WRITE) timed_ops.push_back(op);
          plan_ops.push_back(op);
          plan_offsets.push_back(plan[i].handshake - cutoff);
          plan_passes.push_back(NOT_PASSED);
        end
      end
    end

    while (outstanding.size() > 0 && !outstanding[$].done) begin
      wait_cycles(1);
      #0.5ns;
      note_passes();
    end
    wait_cycles(2);
    note_passes();
    rush = saved_rush;
    plan.delete();

    foreach (plan_ops[i]) begin
      int pass = plan_passes[i] - cutoff;
      int from_release = plan_passes[i] - sae_dpi_info(INFO_RELEASE);
      if (plan_ops[i].addr >= 32'h8000) release_writes[from_release]++;
      else if (plan_ops[i].addr == 32'h2000) release_reads[from_release]++;
      $display("  %s %h handshake %s pass %s (D%s%0d) resp %0d", plan_ops[i].write ? "write" : "read",
               plan_ops[i].addr, after_cutoff(plan_offsets[i]), after_cutoff(pass), from_release < 0 ? "-" : "+",
               from_release < 0 ? -from_release : from_release, plan_ops[i].resp);
    end
  endtask

  // True when some planned request of the given kind was passed in cycle C+offset
  function automatic bit passed_at(bit write, logic [31:0] addr_low, int cutoff, int offset);
    foreach (plan_ops[i])
      if (plan_ops[i].write == write && plan_ops[i].addr >= addr_low && plan_passes[i] == cutoff + offset)
        return 1;
    return 0;
  endfunction

  // STATUS reads passed at C, C+1 and around the release D that the round
  // expects, and two old-bank writes. The decoder takes no write in the cycle
  // after one, so a round covers D or D+1, chosen by parity. The model's own
  // release is compared with the expected one afterwards, because added cycles
  // can still move it after the requests near D have been sent.
  function automatic void plan_release_checks(int cutoff, int expected_release, int parity);
    int old_bank = sae_dpi_info(INFO_ACTIVE_BANK);
    int first_write = expected_release - 2 - parity;
    plan_access(PLAN_READ, cutoff - 1, 32'h2000);
    plan_access(PLAN_READ, cutoff, 32'h2000);
    for (int t = expected_release - 3; t <= expected_release + 1; t++) plan_access(PLAN_READ, t, 32'h2000);
    for (int t = first_write; t <= first_write + 2; t += 2)
      plan_access(PLAN_WRITE, t, old_bank_word(old_bank), $urandom);
  endfunction

  // Confirms that the model released the old bank where the round expected it
  // and that the plan reached the cycles it was aimed at
  function automatic void check_release(int cutoff, int expected_release);
    int release_cycle = sae_dpi_info(INFO_RELEASE);
    sae_checks::check(release_cycle == expected_release,
                      $sformatf("cutoff %0d: model releases the old bank after %s, expected %s", cutoff,
                                after_cutoff(release_cycle - cutoff), after_cutoff(expected_release - cutoff)));
    for (int t = release_cycle; t <= release_cycle + 1; t++)
      sae_checks::check(passed_at(0, 32'h2000, cutoff, t - cutoff),
                        $sformatf("cutoff %0d: no weight STATUS read passed in %s", cutoff, after_cutoff(t - cutoff)));
    foreach (plan_ops[i])
      if (plan_ops[i].write)
        sae_checks::check(plan_passes[i] == cutoff + plan_offsets[i] + 2,
                          $sformatf("cutoff %0d: write %h aimed at %s passed in %s", cutoff, plan_ops[i].addr,
                                    after_cutoff(plan_offsets[i] + 2), after_cutoff(plan_passes[i] - cutoff)));
  endfunction

  function automatic void check_release_writes();
    for (int t = 0; t <= 1; t++)
      sae_checks::check(release_writes.exists(t), $sformatf("no old-bank write passed in D+%0d", t));
  endfunction

  // Release for a stretch of cycles outside full periods that starts in first_added
  function automatic int stretch_release(int cutoff, int first_added, int added);
    return cutoff + SWAP_DRAIN + (first_added <= cutoff + SWAP_DRAIN ? added : 0);
  endfunction

  // The schedule follows all lanes but one, which runs distance cycles behind
  task automatic early_schedule(int distance, output int latest, input int unsigned first_bx = 3480);
    bit [7:0] all_lanes = 8'((1 << N_LANES) - 1);
    int base = $urandom_range(40 - distance, 0);
    lanes.active = 0;
    latency_armed = 0;
    start_lanes(0, first_bx);
    latest = $urandom_range(N_LANES - 1, 0);
    for (int l = 0; l < int'(N_LANES); l++) lanes.delay[l] = base;
    lanes.delay[latest] = base + distance;
    config_write(32'h0010, 32'(all_lanes & ~(8'(1) << latest)));
    reference_lanes = all_lanes & ~(8'(1) << latest);
    wait_crossings(2);
    fast_command(2);
    wait_aligned();
  endtask

  // The resync takes effect at phase 0 of crossing B-4. Every lane but the late
  // one delivers crossing B-5 in the cycle before, so B is the alignment target,
  // and the move request reaches the timing unit three cycles after the late
  // lane's CRC word of B. B is picked so that this falls in the first period on
  // the new bank (or periods_late periods later), which puts the added cycles
  // right behind it.
  task automatic move_round(int distance, int periods_late, int parity, bit reload = 1,
                            int unsigned first_bx = 3480);
    bit [7:0] all_lanes = 8'((1 << N_LANES) - 1);
    int shadow = sae_dpi_info(INFO_ACTIVE_BANK) ^ 1;
    int latest;
    int cutoff;
    int target;
    int request;
    int expected_move;

    if (reload) begin
      make_image(shadow, 0, 0);
      load_image(shadow, shadow);
    end
    write_reg(32'h0018, 32'h1);
    early_schedule(distance, latest, first_bx);
    config_write(32'h000C, 32'($urandom_range(4, 2)));

    latency_armed = 0;
    config_write(32'h0010, 32'(all_lanes));
    reference_lanes = all_lanes;
    cutoff = next_cutoff();
    target = distance + 3 <= 10 ? 0 : 1;
    target = target - periods_late;
    request = cutoff - 10 * target + distance + 3;
    sae_checks::check(cutoff - sae_dpi_info(INFO_CYCLE) > 10 * target + 90, "cutoff too close after the restart");

    $display("cutoff in cycle %0d, late lane %0d by %0d cycles, move request %s, %0d period late", cutoff, latest,
             distance, after_cutoff(request - cutoff), periods_late);
    plan_access(PLAN_COMMAND, cutoff - 10 * target - 54, 32'd0, 32'd1);
    expected_move = cutoff + 11 + 10 * periods_late + distance;
    plan_release_checks(cutoff, stretch_release(cutoff, expected_move - distance, distance), parity);
    run_plan(cutoff, cutoff + 90);
    wait_crossings(12);
    latency_armed = 1;
    wait_crossings(10);

    sae_checks::check(sae_dpi_info(INFO_LAST_CUTOFF) == cutoff,
                      $sformatf("no swap at the cutoff in cycle %0d", cutoff));
    sae_checks::check(sae_dpi_info(INFO_LAST_MOVE) == expected_move,
                      $sformatf("move after the cutoff in cycle %0d: first new period in %s, planned %s", cutoff,
                                after_cutoff(sae_dpi_info(INFO_LAST_MOVE) - cutoff),
                                after_cutoff(expected_move - cutoff)));
    check_release(cutoff, stretch_release(cutoff, expected_move - distance, distance));
    $display("first period on the new schedule in %s, release after %s",
             after_cutoff(sae_dpi_info(INFO_LAST_MOVE) - cutoff), after_cutoff(sae_dpi_info(INFO_RELEASE) - cutoff));
  endtask

  task automatic test_swap_move();
    int kinds[3] = '{1, 2, 4};
    bring_up(20);
    lanes.pattern.occupancy = 100;
    // d = 1 to 8, then nine cycles one period late, then nine cycles in the first period
    for (int round = 0; round < 10; round++) begin
      int distance = round < 8 ? round + 1 : 9;
      lanes.pattern.kind = kinds[$urandom_range(2, 0)];
      move_round(distance, round == 8 ? 1 : 0, round % 2);
    end
    $display("weight STATUS reads by pass cycle after D: %p", release_reads);
    $display("old-bank writes by pass cycle after D: %p", release_writes);
    check_release_writes();
    read_image(0);
    read_image(1);
    read_counters();
  endtask
