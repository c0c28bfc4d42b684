// Upsets around the unit clock gates: idle configuration, bypass scrubbing, return to the encoder


  task automatic upset_unit_counts(output logic [31:0] counts[13]);
    for (int u = 0; u < 13; u++) upset_read(32'h400 + 32'(4 * u), counts[u]);
  endtask

  // One copy of an idle unit's register flipped, then repair and count checked
  task automatic upset_idle_flip(string base, int copy_index, int bit_index, int idle_crossings,
                                 ref logic [31:0] start_counts[13]);
    string name = $sformatf("%s.copy%0d", base, copy_index);
    int index = upset_find(name);
    int unit = upset_unit(name);
    logic [31:0] end_counts[13];
    bit took;
    if (index < 0) return;
    drain_axi();
    upset_flip_now(index, bit_index, took);
    sae_checks::check(took, $sformatf("flip of %s bit %0d did not read back", name, bit_index));
    wait_cycles(2);
    sae_checks::check(upset_copies_agree(name), $sformatf("copies of %s disagree two cycles after the flip", base));

    // no access in between, so an idle unit gets no clock from slow control
    wait_crossings(idle_crossings);
    sae_checks::check(upset_copies_agree(name), $sformatf("copies of %s disagree after %0d idle crossings", base,
                                                          idle_crossings));
    upset_unit_counts(end_counts);
    for (int u = 0; u < 13; u++)
      sae_checks::check(end_counts[u] == start_counts[u] + 32'(u == unit), $sformatf(
                        "flip of %s bit %0d: upset counter of unit %0d went from %0d to %0d", name, bit_index, u,
                        start_counts[u], end_counts[u]));
    start_counts = end_counts;
    upset_flips["config"]++;
  endtask

  // Two flips of one bit in two different copies, with the unit idle in between
  task automatic upset_idle_pair(string base, int idle_crossings);
    int index = upset_find({base, ".copy0"});
    int first = $urandom_range(2, 0);
    int second = (first + $urandom_range(2, 1)) % 3;
    int bit_index;
    logic [31:0] counts[13];
    if (index < 0) return;
    bit_index = $urandom_range(sae_upset_width(index) - 1, 0);
    upset_unit_counts(counts);
    upset_idle_flip(base, first, bit_index, idle_crossings, counts);
    upset_idle_flip(base, second, bit_index, idle_crossings, counts);
  endtask

  task automatic test_upset_idle_config();
    string registers[$];
    int channels[2];
    logic [31:0] value;
    if (!upset_load_targets()) return;
    upset_flips["config"] = 0;
    bring_up(20);

    // Bypass threshold in encoder mode, bypass clock off
    lanes.pattern.kind = 4;
    lanes.pattern.occupancy = 100;
    wait_crossings(IDLE_DRAIN);
    config_write(32'h0014, 32'h0F);
    upset_idle_pair("u_dut.u_trigger.u_zs_thr", 8);
    config_write(32'h0014, 32'h1F);
    config_write(32'h0008, 32'h1);
    wait_crossings(20);
    read_reg(32'h1814, value);

    // Trigger thresholds and prescaler in top-12 mode, encoder and trigger clocks off
    config_write(32'h0008, 32'h2);
    wait_crossings(IDLE_DRAIN);
    config_write(32'h0014, 32'h13);
    upset_idle_pair("u_dut.u_trigger.u_thr_hi", 8);
    upset_idle_pair("u_dut.u_trigger.u_thr_lo", 8);
    upset_idle_pair("u_dut.u_trigger.u_prescale", 8);
    config_write(32'h0014, 32'h1F);
    config_write(32'h0008, 32'h0);
    wait_crossings(25);
    for (int a = 'h1800; a <= 'h1808; a += 4) read_reg(32'(a), value);

    // Calibration, link and global registers during a long stretch of empty crossings
    lanes.pattern.kind = 0;
    lanes.pattern.occupancy = 0;
    wait_crossings(20);
    foreach (channels[c]) begin
      channels[c] = $urandom_range(int'(CHANNELS) - 1, 0);
      registers.push_back($sformatf("u_dut.u_calib.g_channel[%0d].u_ped", channels[c]));
      registers.push_back($sformatf("u_dut.u_calib.g_channel[%0d].u_gain", channels[c]));
    end
    registers.push_back("u_dut.u_calib.u_q_offset");
    registers.push_back("u_dut.u_link_rx.u_regs.u_lock_good");
    registers.push_back("u_dut.u_link_rx.u_regs.u_lock_bad");
    registers.push_back("u_dut.u_clock_ctrl.u_scratch");
    foreach (registers[r]) upset_idle_pair(registers[r], 12);
    lanes.pattern.kind = 4;
    lanes.pattern.occupancy = 100;
    wait_crossings(25);
    foreach (channels[c]) begin
      read_reg(32'h1400 + 32'(4 * channels[c]), value);
      read_reg(32'h1500 + 32'(4 * channels[c]), value);
    end
    read_reg(32'h1600, value);
    read_reg(32'h1000, value);
    read_reg(32'h1004, value);
    read_reg(32'h0020, value);
    $display("upset idle_config: %0d flips, two per register in two copies of one bit", upset_flips["config"]);
  endtask

  // ---------------------------------------------------------------------------
  // Weight flips that only the scrubber can find

  // Both halves of one weight word, compared with the model
  task automatic upset_read_back(int index);
    int bank;
    int slice;
    int word;
    logic [31:0] value;
    if (!upset_word_mapped(sae_upset_name(index), bank, slice, word)) return;
    for (int half = 0; half < 2; half++) read_reg(bank_addr(bank, slice, word, half), value);
  endtask

  // Bank, slice and word of a weight target, or 0 for an unmapped word
  function automatic bit upset_weight_word(int index, output int bank, output int slice, output int word);
    return upset_word_mapped(sae_upset_name(index), bank, slice, word);
  endfunction

  task automatic test_upset_scrub_bypass();
    int flips;
    int spacing;
    int settle;
    int first_cycle;
    int flip_crossing[2][$];
    int corr_start[2];
    int ded_start[2];
    int corr[2];
    int ded[2];
    bit used[int];
    logic [31:0] scrub;
    if (!$value$plusargs("flips=%d", flips)) flips = 32;
    if (!$value$plusargs("spacing=%d", spacing)) spacing = 8;
    // a pass over both banks must fit in this many crossings
    if (!$value$plusargs("settle=%d", settle)) settle = 250;
    if (!upset_load_targets()) return;
    if (!upset_has_class("weight")) return;
    bring_up(20);
    upset_read(32'h2004, scrub);
    lanes.pattern.kind = 4;
    lanes.pattern.occupancy = 30;
    config_write(32'h0008, 32'h1);
    wait_crossings(IDLE_DRAIN);
    first_cycle = cycle;
    upset_bank_counts(corr_start, ded_start);

    for (int k = 0; k < flips; k++) begin
      int index;
      int bank;
      int slice;
      int word;
      bit took;
      int now;
      if (k % 8 == 0) config_write(32'h0008, 32'(1 + (k / 8) % 2));

      // each word once, so that every flip stays a single-bit error
      do index = upset_index["weight"][$urandom_range(upset_index["weight"].size() - 1, 0)];
      while (used.exists(index) || !upset_weight_word(index, bank, slice, word) || bank != k % 2);
      used[index] = 1;
      wait_cycles($urandom_range(9, 0));
      upset_flip_now(index, $urandom_range(sae_upset_width(index) - 1, 0), took);
      sae_checks::check(took, {"flip did not read back in ", sae_upset_name(index)});
      upset_flips["weight"]++;
      now = (cycle - first_cycle) / 10;
      flip_crossing[bank].push_back(now);

      // counted at most once, and within a pass of both banks
      upset_bank_counts(corr, ded);
      for (int b = 0; b < 2; b++) begin
        int due = 0;
        foreach (flip_crossing[b][i]) if (now - flip_crossing[b][i] >= settle) due++;
        sae_checks::check(corr[b] - corr_start[b] <= flip_crossing[b].size() && corr[b] - corr_start[b] >= due,
                          $sformatf("crossing %0d: CORR%0d rose by %0d after %0d flips, %0d of them older than %0d crossings",
                                    now, b, corr[b] - corr_start[b], flip_crossing[b].size(), due, settle));
      end
      wait_crossings(spacing);
    end

    wait_crossings(settle);
    upset_bank_counts(corr, ded);
    for (int b = 0; b < 2; b++)
      sae_checks::check(corr[b] - corr_start[b] == flip_crossing[b].size() && ded[b] == ded_start[b], $sformatf(
                        "bank %0d after %0d bypass crossings: CORR rose by %0d and DED by %0d, %0d flips", b,
                        (cycle - first_cycle) / 10, corr[b] - corr_start[b], ded[b] - ded_start[b],
                        flip_crossing[b].size()));
    $display("upset scrub_bypass: %0d flips (bank 0 %0d, bank 1 %0d) over %0d bypass crossings, SCRUB %0d, CORR rose by %0d %0d",
             flips, flip_crossing[0].size(), flip_crossing[1].size(), (cycle - first_cycle) / 10, scrub,
             corr[0] - corr_start[0], corr[1] - corr_start[1]);

    // the encoder must find nothing left to correct
    config_write(32'h0008, 32'h0);
    wait_crossings(70);
    upset_bank_counts(corr, ded);
    for (int b = 0; b < 2; b++)
      sae_checks::check(corr[b] - corr_start[b] == flip_crossing[b].size() && ded[b] == ded_start[b], $sformatf(
                        "bank %0d after 70 encoder crossings: CORR rose by %0d and DED by %0d, %0d flips", b,
                        corr[b] - corr_start[b], ded[b] - ded_start[b], flip_crossing[b].size()));
    foreach (used[index]) upset_read_back(index);
  endtask

  // ---------------------------------------------------------------------------
  // Return to the encoder while the scrubber works on flipped active-bank words

  function automatic string upset_code_key(int index);
    return $sformatf("%08h%08h%08h", sae_upset_word(index, 2), sae_upset_word(index, 1), sae_upset_word(index, 0));
  endfunction

  task automatic test_upset_mode_return();
    int rounds;
    int raw;
    int writeback[$];
    int collisions;
    int first_hits;
    int total_flips;
    int corr_start[2];
    int ded_start[2];
    int corr[2];
    int ded[2];
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 4;
    if (!upset_load_targets()) return;
    if (!upset_has_class("weight") || !upset_has_class("writeback") || !upset_has_class("maint")) return;
    raw = upset_find("u_dut.u_weight_store.u_maintenance.u_raw_code.q");
    writeback = upset_index["writeback"];
    if (raw < 0) return;
    bring_up(20);
    write_reg(32'h2004, 32'h1);
    lanes.pattern.kind = 2;
    lanes.pattern.occupancy = 100;

    for (int round = 0; round < rounds; round++) begin
      int active = sae_dpi_info(INFO_ACTIVE_BANK);
      int flipped[string];
      int clean[string];
      bit scrubbed[int];
      bit corrected[int];
      int words;
      int round_collisions;
      int mode_cycle;
      bit written;
      bit on_word;
      string last_wb[$];
      int both[$];

      config_write(32'h0008, 32'(1 + round % 2));
      wait_crossings(IDLE_DRAIN);
      upset_bank_counts(corr_start, ded_start);

      // Every mapped word of the active bank gets one flipped bit, all in one cycle
      @(negedge clk);
      #1.1ns;
      foreach (upset_index["weight"][i]) begin
        int index = upset_index["weight"][i];
        int bank;
        int slice;
        int word;
        if (!upset_weight_word(index, bank, slice, word) || bank != active) continue;
        clean[upset_code_key(index)] = index;
        sae_checks::check(sae_upset_flip(index, $urandom_range(71, 0)) != 0, {"flip did not read back in ",
                                                                              sae_upset_name(index)});
        flipped[upset_code_key(index)] = index;
        words++;
      end
      total_flips += words;
      foreach (writeback[w]) last_wb.push_back(upset_code_key(writeback[w]));

      // Mode write as soon as the scrubber holds a flipped active-bank word, while the
      // poller records which words the scrubber and the array each found flipped
      written = 0;
      mode_cycle = -1;
      fork
        begin
          int limit = cycle + 2000;
          on_word = 0;
          while (!on_word && cycle < limit) begin
            @(negedge clk);
            #1.2ns;
            on_word = flipped.exists(upset_code_key(raw));
          end
          wait_cycles($urandom_range(6, 0));
          config_write(32'h0008, 32'h0);
          mode_cycle = cycle;
          written = 1;
        end
        begin
          int stop = -1;
          while (stop < 0 || cycle < stop) begin
            string key;
            @(negedge clk);
            #1.2ns;
            if (written && stop < 0) stop = cycle + 150;
            key = upset_code_key(raw);
            if (flipped.exists(key)) scrubbed[flipped[key]] = 1;
            foreach (writeback[w]) begin
              key = upset_code_key(writeback[w]);
              if (key != last_wb[w] && clean.exists(key)) corrected[clean[key]] = 1;
              last_wb[w] = key;
            end
          end
        end
      join
      sae_checks::check(on_word, "the scrubber never held a flipped active-bank word");
      foreach (corrected[index])
        if (scrubbed.exists(index)) begin
          round_collisions++;
          both.push_back(index);
          if (trace_axi) $display("[%0t] scrubber and array both read flipped %s", $time, sae_upset_name(index));
        end
      collisions += round_collisions;
      if (round_collisions > 0) first_hits++;

      // every flipped word is read again within 64 crossings, and counted exactly once
      wait_crossings(70);
      upset_bank_counts(corr, ded);
      sae_checks::check(corr[active] - corr_start[active] == words && corr[active ^ 1] == corr_start[active ^ 1] &&
                        ded[0] == ded_start[0] && ded[1] == ded_start[1], $sformatf(
                        "round %0d: %0d words of bank %0d flipped, CORR rose by %0d %0d, DED by %0d %0d, %0d words read flipped by both the scrubber and the array",
                        round, words, active, corr[0] - corr_start[0], corr[1] - corr_start[1], ded[0] - ded_start[0],
                        ded[1] - ded_start[1], round_collisions));
      $display("upset mode_return: round %0d, bank %0d, %0d words flipped, %0d read flipped by the scrubber, %0d written back by the array, %0d both",
               round, active, words, scrubbed.size(), corrected.size(), round_collisions);

      // the words both read, and a few others, must hold the model's data again
      foreach (flipped[key]) if ($urandom_range(23, 0) == 0) both.push_back(flipped[key]);
      foreach (both[i]) upset_read_back(both[i]);
    end
    sae_checks::check(collisions > 0, "no round had the scrubber and the array read the same flipped word");
    $display("upset mode_return: %0d rounds, %0d flips, %0d words read flipped by both, in %0d rounds", rounds,
             total_flips, collisions, first_hits);
  endtask
