// Configuration and control copies of every unit flipped while the unit is idle

  // Where each unit is idle: 0 encoder mode with the bypass clock off, 1 top-12 with the
  // encoder and trigger clocks off, 2 top-12 with the lanes disabled and only the bypass clocked
  function automatic int idle_context(string unit);
    case (unit)
      "u_trigger", "u_encoder", "u_requant", "u_weight_store": return 1;
      "u_calib", "u_deskew", "u_quant": return 2;
      default: return 0;
    endcase
  endfunction

  function automatic string idle_leaf(string path, int level);
    int ends = path.len();
    int dot = ends - 1;
    for (int l = 0; l <= level; l++) begin
      if (l > 0) begin
        ends = dot;
        dot--;
      end
      while (dot >= 0 && path[dot] != ".") dot--;
    end
    return path.substr(dot + 1, ends - 1);
  endfunction

  // Register of the map that a triplicated register holds, or -1
  function automatic int idle_address(string base);
    string leaf = idle_leaf(base, 0);
    string parent = idle_leaf(base, 1);
    int index;
    case (leaf)
      "u_mode": return 'h008;
      "u_out_lanes": return 'h00C;
      "u_lane_en": return 'h010;
      "u_clk_en": return 'h014;
      "u_scratch": return 'h020;
      "u_lock_good": return 'h1000;
      "u_lock_bad": return 'h1004;
      "u_q_offset": return 'h1600;
      "u_thr_hi": return 'h1800;
      "u_thr_lo": return 'h1804;
      "u_prescale": return 'h1808;
      "u_zs_thr": return 'h1814;
      "u_scrub": return 'h2004;
      "u_ped", "u_gain":
        if ($sscanf(parent, "g_channel[%d]", index) == 1) return (leaf == "u_ped" ? 'h1400 : 'h1500) + 4 * index;
      "u_count":
        case (parent)
          "u_oz_miss": return 'h80C;
          "u_aligns": return 'h810;
          "u_skips": return 'h814;
          "u_cnt_hi": return 'h180C;
          "u_cnt_lo": return 'h1810;
          default: ;
        endcase
      "u_corr", "u_ded":
        if ($sscanf(parent, "g_bank[%d]", index) == 1) return (leaf == "u_corr" ? 'h2008 : 'h2010) + 4 * index;
      default: ;
    endcase
    return -1;
  endfunction

  // A value to write before the flips, one that leaves the frames defined in the register's
  // own idle context
  function automatic logic [31:0] idle_value(int address);
    case (address)
      'h008: return 32'(idle_mode);
      'h00C: return 32'($urandom_range(4, 2));
      'h010: return 32'((1 << N_LANES) - 1);
      'h1000, 'h1004: return 32'($urandom_range(15, 1));
      'h1600: return 32'($urandom_range(4, 0));
      'h1800: return 32'($urandom_range(20000, 200));
      'h1804: return 32'($urandom_range(5000, 50));
      'h1808: return 32'($urandom_range(5, 0));
      'h1814: return 32'($urandom_range(400, 0));
      // long enough between scrubs that the weight store stays shut
      'h2004: return 32'($urandom_range(16'hFFFF, 16'h4000));
      default:
        if (address >= 'h1400 && address < 'h1500) return 32'($urandom_range(80, 0));
        else if (address >= 'h1500 && address < 'h1600) return 32'($urandom_range(400, 180));
        else return $urandom;
    endcase
  endfunction

  int    idle_mode;
  string idle_config[3][$];
  string idle_control[3][$];
  int    idle_unit_flips[string];
  int    idle_readbacks;
  int    idle_expected[13];

  // Registers of each unit, from the generated target list
  task automatic idle_pick(int control_per_unit);
    foreach (upset_unit_names[u]) begin
      string unit = upset_unit_names[u];
      string bases[$];
      string channels[$];
      bit seen[string];
      int context_index = idle_context(unit);

      if (upset_by_unit.exists("config") && upset_by_unit["config"].exists(unit))
        foreach (upset_by_unit["config"][unit][i]) begin
          string name = sae_upset_name(upset_by_unit["config"][unit][i]);
          string base = name.substr(0, name.len() - 7);
          if (seen.exists(base)) continue;
          seen[base] = 1;
          if (idle_leaf(base, 1).len() > 10 && idle_leaf(base, 1).substr(0, 9) == "g_channel[") channels.push_back(base);
          else idle_config[context_index].push_back(base);
        end
      // two calibration channels, pedestal and gain of each
      for (int k = 0; k < 2 && channels.size() > 0; k++) begin
        int pick = $urandom_range(channels.size() - 1, 0);
        string parent = idle_leaf(channels[pick], 1);
        foreach (channels[i])
          if (idle_leaf(channels[i], 1) == parent) idle_config[context_index].push_back(channels[i]);
        for (int i = channels.size() - 1; i >= 0; i--)
          if (idle_leaf(channels[i], 1) == parent) channels.delete(i);
      end

      if (upset_by_unit.exists("control") && upset_by_unit["control"].exists(unit))
        foreach (upset_by_unit["control"][unit][i]) begin
          string name = sae_upset_name(upset_by_unit["control"][unit][i]);
          string base = name.substr(0, name.len() - 7);
          // the upset counters themselves are what the run reads
          if (seen.exists(base) || upset_starts(base, "u_dut.u_clock_ctrl.g_upset[")) continue;
          seen[base] = 1;
          bases.push_back(base);
        end
      bases.shuffle();
      for (int i = 0; i < bases.size() && (control_per_unit == 0 || i < control_per_unit); i++)
        idle_control[context_index].push_back(bases[i]);
    end
  endtask

  task automatic idle_write_values(int context_index);
    foreach (idle_config[context_index][r]) begin
      int address = idle_address(idle_config[context_index][r]);
      sae_checks::check(address >= 0, {"configuration register without an address in the map: ",
                                       idle_config[context_index][r]});
      if (address < 0 || address == 'h014) continue;
      if (address == 'h008 || address == 'h00C || address == 'h010) config_write(32'(address), idle_value(address));
      else write_reg(32'(address), idle_value(address));
    end
  endtask

  // One copy flipped with no access to its unit until the unit's counter is read
  task automatic idle_flip(string base, int copy_index, int bit_index, int idle_crossings);
    string name = $sformatf("%s.copy%0d", base, copy_index);
    int index = upset_find(name);
    int unit = upset_unit(name);
    logic [31:0] count;
    bit took;
    if (index < 0) return;
    drain_axi();
    upset_flip_now(index, bit_index, took);
    sae_checks::check(took, $sformatf("flip of %s bit %0d did not read back", name, bit_index));
    wait_cycles(2);
    sae_checks::check(upset_copies_agree(name), $sformatf("copies of %s disagree two cycles after the flip", base));
    wait_crossings(idle_crossings);
    sae_checks::check(upset_copies_agree(name), $sformatf("copies of %s disagree after %0d idle crossings", base,
                                                          idle_crossings));
    idle_expected[unit]++;
    upset_read(32'h400 + 32'(4 * unit), count);
    sae_checks::check(count == 32'(idle_expected[unit]), $sformatf(
                      "flip of %s bit %0d in cycle %0d: upset counter of unit %0d reads %0d, expected %0d", name,
                      bit_index, cycle, unit, count, idle_expected[unit]));
    idle_expected[unit] = int'(count);
    idle_unit_flips[upset_unit_names[unit]]++;
  endtask

  // Every unit's counter against the flips so far
  task automatic idle_reconcile(string where);
    logic [31:0] counts[13];
    upset_unit_counts(counts);
    for (int u = 0; u < 13; u++) begin
      sae_checks::check(counts[u] == 32'(idle_expected[u]), $sformatf(
                        "%s: upset counter of unit %0d reads %0d, expected %0d", where, u, counts[u],
                        idle_expected[u]));
      idle_expected[u] = int'(counts[u]);
    end
  endtask

  task automatic idle_flip_context(int context_index, int idle_crossings);
    foreach (idle_config[context_index][r]) begin
      string base = idle_config[context_index][r];
      int index = upset_find({base, ".copy0"});
      int address = idle_address(base);
      int first = $urandom_range(2, 0);
      int bit_index;
      logic [31:0] value;
      if (index < 0) continue;
      bit_index = $urandom_range(sae_upset_width(index) - 1, 0);
      idle_flip(base, first, bit_index, idle_crossings);
      idle_flip(base, (first + $urandom_range(2, 1)) % 3, bit_index, idle_crossings);
      if (address >= 0) begin
        read_reg(32'(address), value);
        idle_readbacks++;
      end
    end
    foreach (idle_control[context_index][r]) begin
      string base = idle_control[context_index][r];
      int index = upset_find({base, ".copy0"});
      int address = idle_address(base);
      logic [31:0] value;
      if (index < 0) continue;
      idle_flip(base, $urandom_range(2, 0), $urandom_range(sae_upset_width(index) - 1, 0), idle_crossings);
      if (address >= 0) begin
        read_reg(32'(address), value);
        idle_readbacks++;
      end
    end
    idle_reconcile($sformatf("after the flips of setting %0d", context_index));
  endtask

  task automatic test_upset_idle_units();
    int control_per_unit;
    int idle_crossings;
    string required[$] = '{"u_clock_ctrl", "u_timing", "u_link_rx", "u_calib", "u_trigger", "u_bypass",
                           "u_formatter", "u_weight_store"};
    logic [31:0] value;
    if (!$value$plusargs("control_per_unit=%d", control_per_unit)) control_per_unit = 2;
    if (!$value$plusargs("idle_crossings=%d", idle_crossings)) idle_crossings = 1;
    if (!upset_load_targets()) return;
    upset_flips["config"] = 0;
    idle_pick(control_per_unit);

    // Aligned traffic on the reset configuration and weights, which is all an idle unit needs
    reset_design(4);
    start_lanes(20);
    wait_aligned();
    lanes.pattern.kind = 4;
    lanes.pattern.occupancy = 100;
    idle_reconcile("before the first flip");

    // Encoder mode with the bypass clock off, which needs no drain because the bypass
    // unit has held no crossing since reset
    idle_mode = 0;
    idle_write_values(0);
    config_write(32'h0014, 32'h0F);
    idle_flip_context(0, idle_crossings);
    config_write(32'h0014, 32'h1F);

    // top-12, encoder and trigger clocks off
    idle_mode = 2;
    config_write(32'h0008, 32'h2);
    wait_crossings(IDLE_DRAIN);
    idle_write_values(1);
    config_write(32'h0014, 32'h13);
    idle_flip_context(1, idle_crossings);

    // lanes disabled, calibration and deskew clocks off as well
    config_write(32'h0010, 32'h0);
    wait_crossings(2);
    idle_write_values(2);
    config_write(32'h0014, 32'h10);
    idle_flip_context(2, idle_crossings);
    config_write(32'h0014, 32'h1F);
    wait_crossings(10);
    config_write(32'h0010, 32'((1 << N_LANES) - 1));

    // everything awake again: frames against the model, and every register once more
    write_reg(32'h2004, 32'h2);
    config_write(32'h0008, 32'h0);
    wait_crossings(10);
    for (int c = 0; c < 3; c++)
      foreach (idle_config[c][r]) begin
        int address = idle_address(idle_config[c][r]);
        if (address >= 0) read_reg(32'(address), value);
      end
    foreach (required[u])
      sae_checks::check(idle_unit_flips.exists(required[u]) && idle_unit_flips[required[u]] > 0,
                        {"no idle flip into ", required[u]});
    begin
      string line = "";
      foreach (idle_unit_flips[unit]) line = {line, $sformatf(" %s %0d", unit.substr(2, unit.len() - 1),
                                                              idle_unit_flips[unit])};
      $display("upset idle_units: flips by unit%s, %0d read-backs, %0d frames", line, idle_readbacks, frames_seen);
    end
  endtask
