// Upset injection scenarios, included once inside tb_top

  import "DPI-C" function int sae_upset_load(input string file, input string scope);
  import "DPI-C" function int sae_upset_total();
  import "DPI-C" function string sae_upset_kind(input int index);
  import "DPI-C" function string sae_upset_name(input int index);
  import "DPI-C" function int sae_upset_width(input int index);
  import "DPI-C" function int sae_upset_bit(input int index, input int bit_index);
  import "DPI-C" function int sae_upset_flip(input int index, input int bit_index);
  import "DPI-C" function int sae_upset_word(input int index, input int word);

  // Target list
  int upset_index[string][$];
  int upset_by_unit[string][string][$];
  string upset_unit_names[13] = '{"u_clock_ctrl", "u_timing", "u_link_rx", "u_calib", "u_deskew", "u_quant",
                                  "u_encoder", "u_weight_store", "u_requant", "u_trigger", "u_bypass",
                                  "u_formatter", "u_axil_decoder"};

  function automatic bit upset_load_targets();
    string file;
    int loaded;
    if (!$value$plusargs("upset_targets=%s", file)) begin
      sae_checks::check(0, "no +upset_targets= list given");
      return 0;
    end
    loaded = sae_upset_load(file, "tb_top");
    sae_checks::check(loaded > 0, $sformatf("upset target list %s: %0d", file, loaded));
    if (loaded <= 0) return 0;
    for (int i = 0; i < loaded; i++) begin
      int u = upset_unit(sae_upset_name(i));
      upset_index[sae_upset_kind(i)].push_back(i);
      upset_by_unit[sae_upset_kind(i)][u < 0 ? "top" : upset_unit_names[u]].push_back(i);
    end
    foreach (upset_index[kind]) $display("upset targets %s: %0d", kind, upset_index[kind].size());
    return 1;
  endfunction

  function automatic int upset_find(string name);
    for (int i = 0; i < sae_upset_total(); i++)
      if (sae_upset_name(i) == name) return i;
    sae_checks::check(0, $sformatf("upset target %s not in the list", name));
    return -1;
  endfunction

  // Flips land after the sampling point and before the next rising edge
  task automatic upset_flip_now(int index, int bit_index, output bit took);
    @(negedge clk);
    #1.1ns;
    took = sae_upset_flip(index, bit_index) != 0;
  endtask

  function automatic bit upset_starts(string name, string prefix);
    return name.len() > prefix.len() && name.substr(0, prefix.len() - 1) == prefix;
  endfunction

  // Whether name begins with site, where a * in site stands for any run of characters
  function automatic bit upset_site_match(string name, string site);
    string part;
    int at = 0;
    int start = 0;
    int last;
    int found;
    for (int i = 0; i <= site.len(); i++) begin
      if (i == site.len() || site[i] == "*") begin
        part = site.substr(start, i - 1);
        last = start == 0 ? 0 : name.len() - part.len();
        found = -1;
        for (int k = at; k <= last && found < 0; k++)
          if (name.substr(k, k + part.len() - 1) == part) found = k;
        if (found < 0) return 0;
        at = found + part.len();
        start = i + 1;
      end
    end
    return at < name.len();
  endfunction

  function automatic int upset_unit(string name);
    foreach (upset_unit_names[u])
      if (upset_starts(name, {"u_dut.", upset_unit_names[u], "."})) return u;
    return -1;
  endfunction

  task automatic upset_read(logic [31:0] addr, output logic [31:0] data);
    sae_axi_op op = post(0, addr);
    op.check = 0;
    wait_op(op);
    data = op.rdata;
  endtask

  // ---------------------------------------------------------------------------
  // Campaign over weights, configuration, control state, reset synchronizers and gates

  string upset_classes[5] = '{"weight", "config", "control", "reset", "gate"};
  int    upset_flips[string];
  int    upset_gate_flips[string];
  int    upset_weight_flips[2];
  int    upset_unit_expected[13];
  int    upset_unit_seen[13];
  int    upset_corr_expected[2];
  bit    upset_rebase;
  int    upset_loading_bank = -1;
  int    upset_checkpoints;
  int    upset_reconcile_failures;
  int    upset_resets_moved;
  bit    upset_done;
  int    upset_swaps;
  bit    upset_modes_seen[3];
  bit    upset_lane_counts_seen[5];
  int    upset_enable_changes;

  function automatic bit upset_word_mapped(string name, output int bank, output int slice, output int word);
    if ($sscanf(name, "u_dut.u_weight_store.g_bank[%d].u_bank.g_slice[%d].u_slice.u_regfile.g_word[%d].word_q", bank, slice,
                word) != 3) begin
      sae_checks::check(0, {"weight target with an unexpected name: ", name});
      return 0;
    end
    return word_mapped(slice, word);
  endfunction

  function automatic string upset_gate_group(string name);
    string unit;
    int u = upset_unit(name);
    unit = u < 0 ? "other" : upset_unit_names[u].substr(2, upset_unit_names[u].len() - 1);
    return unit;
  endfunction

  // Reads the correction, detection and upset counters and compares them with the flips so far
  task automatic upset_checkpoint(string where);
    logic [31:0] value;
    for (int bank = 0; bank < 2; bank++) begin
      upset_read(32'h2008 + 32'(4 * bank), value);
      if (value != 32'(upset_corr_expected[bank])) begin
        sae_checks::check(0, $sformatf("%s: CORR%0d reads %0d, %0d weight flips in bank %0d", where, bank, value,
                                       upset_corr_expected[bank], bank));
        upset_reconcile_failures++;
        upset_corr_expected[bank] = int'(value);
      end
      upset_read(32'h2010 + 32'(4 * bank), value);
      if (value != 0) begin
        sae_checks::check(0, $sformatf("%s: DED%0d reads %0d after single-bit flips only", where, bank, value));
        upset_reconcile_failures++;
      end
    end
    for (int u = 0; u < 13; u++) begin
      upset_read(32'h400 + 32'(4 * u), value);
      upset_unit_seen[u] = int'(value);
    end
    if (upset_rebase) begin
      int moved = 0;
      for (int u = 0; u < 13; u++) begin
        if (upset_unit_seen[u] != upset_unit_expected[u]) moved++;
        upset_unit_expected[u] = upset_unit_seen[u];
      end
      $display("[%0t] reset synchronizer flip moved the upset counters of %0d units", $time, moved);
      if (moved > 0) upset_resets_moved++;
      upset_rebase = 0;
    end else begin
      for (int u = 0; u < 13; u++)
        if (upset_unit_seen[u] != upset_unit_expected[u]) begin
          sae_checks::check(0, $sformatf("%s: upset counter of unit %0d reads %0d, expected %0d", where, u,
                                         upset_unit_seen[u], upset_unit_expected[u]));
          upset_reconcile_failures++;
          upset_unit_expected[u] = upset_unit_seen[u];
        end
    end
    upset_checkpoints++;
  endtask

  // One flip of the given class into a random target of it
  task automatic upset_flip_class(string kind);
    int index;
    int bit_index;
    int bank;
    int slice;
    int word;
    bit took;
    string name;

    if (upset_index[kind].size() == 0) begin
      sae_checks::check(0, {"no upset target of class ", kind});
      return;
    end
    // configuration, control state and gates are drawn unit first, so that small units get flips too
    do begin
      if (kind == "weight" || kind == "reset") begin
        index = upset_index[kind][$urandom_range(upset_index[kind].size() - 1, 0)];
      end else begin
        string units[$];
        string unit;
        foreach (upset_by_unit[kind][u]) units.push_back(u);
        unit = units[$urandom_range(units.size() - 1, 0)];
        index = upset_by_unit[kind][unit][$urandom_range(upset_by_unit[kind][unit].size() - 1, 0)];
      end
      name = sae_upset_name(index);
      if (kind != "weight") break;
    end while (!upset_word_mapped(name, bank, slice, word) || bank == upset_loading_bank);

    bit_index = $urandom_range(sae_upset_width(index) - 1, 0);
    // a synchronizer stage only matters when it drops from 1 to 0
    if (kind == "reset") begin
      @(negedge clk);
      if (sae_upset_bit(index, bit_index) == 0) return;
    end
    upset_flip_now(index, bit_index, took);
    sae_checks::check(took, $sformatf("flip of %s bit %0d did not read back", name, bit_index));
    if (!took) return;
    upset_flips[kind]++;
    if (trace_axi) $display("[%0t] flip %s %s bit %0d", $time, kind, name, bit_index);

    case (kind)
      "weight": begin
        upset_weight_flips[bank]++;
        upset_corr_expected[bank]++;
      end
      "config", "control": begin
        int u = upset_unit(name);
        sae_checks::check(u >= 0, {"triplicated register outside every unit: ", name});
        if (u >= 0) upset_unit_expected[u]++;
      end
      "reset": upset_rebase = 1;
      "gate": upset_gate_flips[upset_gate_group(name)]++;
      default: ;
    endcase
  endtask

  // One flip per interval of crossings, with the counters read at the end of each interval
  task automatic upset_injector(int crossings, int interval, int first_cycle);
    string order[$];
    for (int k = 0; k * interval < crossings; k++) begin
      string kind;
      int slot = first_cycle + 10 * k * interval;
      int offset = $urandom_range(interval / 4, interval / 8);
      // every class once in a shuffled order, then classes at random
      if (order.size() == 0 && k < 5) begin
        foreach (upset_classes[c]) order.push_back(upset_classes[c]);
        order.shuffle();
      end
      kind = order.size() > 0 ? order.pop_front() : upset_classes[$urandom_range(4, 0)];
      wait_cycles(slot + 10 * offset - cycle);
      upset_flip_class(kind);
      wait_cycles(slot + 10 * (interval - 5) - cycle);
      upset_checkpoint($sformatf("after flip %0d", k + 1));
      wait_cycles(slot + 10 * interval - cycle);
    end
    upset_done = 1;
  endtask

  // Run-time changes while the injector runs
  task automatic upset_scenario(int first_cycle);
    int next_load = 1200 + $urandom_range(400, 0);
    while (!upset_done) begin
      int action = $urandom_range(9, 0);
      int crossing = (cycle - first_cycle) / 10;
      lanes.pattern.kind = $urandom_range(4, 0);
      lanes.pattern.occupancy = ($urandom_range(3, 0) == 0) ? 5 : ($urandom_range(1, 0) != 0 ? 100 : 30);
      // Values not yet written come first, so that a short run still takes every one
      if (action < 3) begin
        int mode = $urandom_range(2, 0);
        for (int m = 0; m < 3; m++) if (!upset_modes_seen[m]) mode = m;
        config_write(32'h0008, 32'(mode));
        upset_modes_seen[mode] = 1;
      end else if (action < 6) begin
        int count = $urandom_range(4, 2);
        for (int n = 2; n <= 4; n++) if (!upset_lane_counts_seen[n]) count = n;
        config_write(32'h000C, 32'(count));
        upset_lane_counts_seen[count] = 1;
      end else if (action < 8) begin
        config_write(32'h0010, 32'($urandom_range((1 << N_LANES) - 1, 1)));
        upset_enable_changes++;
      end
      if (crossing >= next_load && sae_dpi_info(INFO_SWAP_PENDING) == 0) begin
        int shadow = sae_dpi_info(INFO_ACTIVE_BANK) ^ 1;
        upset_loading_bank = shadow;
        // the old bank drains for a short time after a swap
        wait_crossings(10);
        make_image(shadow, 0, 0);
        load_image(shadow, shadow);
        upset_loading_bank = -1;
        write_reg(32'h0018, 32'h1);
        next_load = crossing + 3564 + $urandom_range(400, 0);
        $display("[%0t] shadow bank %0d loaded at crossing %0d, swap armed", $time, shadow, crossing);
      end
      wait_crossings($urandom_range(150, 40));
    end
    config_write(32'h0010, 32'((1 << N_LANES) - 1));
  endtask

  task automatic upset_report(string test, int first_cycle);
    string line = "";
    foreach (upset_flips[kind]) line = {line, $sformatf(" %s %0d", kind, upset_flips[kind])};
    $display("upset %s: crossings %0d, flips%s", test, (cycle - first_cycle) / 10, line);
    $display("upset %s: weight flips bank 0 %0d bank 1 %0d, CORR expected %0d %0d, checkpoints %0d, reconciliation %s",
             test, upset_weight_flips[0], upset_weight_flips[1], upset_corr_expected[0], upset_corr_expected[1],
             upset_checkpoints, upset_reconcile_failures == 0 ? "clean" : $sformatf("%0d differences",
                                                                                   upset_reconcile_failures));
    line = "";
    foreach (upset_gate_flips[group]) line = {line, $sformatf(" %s %0d", group, upset_gate_flips[group])};
    $display("upset %s: gate latch flips by unit%s", test, line);
    line = "";
    for (int u = 0; u < 13; u++) line = {line, $sformatf(" %0d", upset_unit_expected[u])};
    $display("upset %s: upset counters by unit%s, reset flips that moved them %0d", test, line,
             upset_resets_moved);
    $display("upset %s: frames %0d, latency checks %0d, mismatching output cycles %0d, lane enable changes %0d",
             test, frames_seen, latency_checks, mismatch_cycles, upset_enable_changes);
  endtask

  task automatic test_upset();
    int crossings;
    int interval;
    int first_cycle;
    int first_latency;
    if (!$value$plusargs("crossings=%d", crossings)) crossings = 4000;
    if (!$value$plusargs("flip_interval=%d", interval)) interval = 500;
    if (!upset_load_targets()) return;
    foreach (upset_classes[c]) begin
      upset_flips[upset_classes[c]] = 0;
      sae_checks::check(upset_index.exists(upset_classes[c]), {"no targets of class ", upset_classes[c]});
    end
    bring_up(30);
    first_cycle = cycle;
    first_latency = latency_checks;
    upset_checkpoint("before the first flip");
    fork
      upset_injector(crossings, interval, first_cycle);
      upset_scenario(first_cycle);
      begin
        int bank = sae_dpi_info(INFO_ACTIVE_BANK);
        while (!upset_done) begin
          wait_crossings(1);
          if (sae_dpi_info(INFO_ACTIVE_BANK) != bank) upset_swaps++;
          bank = sae_dpi_info(INFO_ACTIVE_BANK);
        end
      end
    join
    config_write(32'h0008, 32'h0);
    wait_crossings(20);
    read_image(0);
    read_image(1);
    upset_checkpoint("at the end");
    foreach (upset_classes[c])
      sae_checks::check(upset_flips[upset_classes[c]] > 0, {"no flip of class ", upset_classes[c]});
    sae_checks::check(upset_modes_seen[0] && upset_modes_seen[1] && upset_modes_seen[2] &&
                      upset_lane_counts_seen[2] && upset_lane_counts_seen[3] && upset_lane_counts_seen[4] &&
                      upset_enable_changes > 0 && upset_swaps > 0,
                      "run-time changes missed a mode, a lane count, the lane enables or a swap");
    sae_checks::check(latency_checks - first_latency >= crossings && (cycle - first_cycle) / 10 >= crossings,
                      $sformatf("%0d latency checks over %0d crossings, %0d asked for", latency_checks - first_latency,
                                (cycle - first_cycle) / 10, crossings));
    upset_report("campaign", first_cycle);
    $display("upset campaign: latency checks during the run %0d, swaps under traffic %0d",
             latency_checks - first_latency, upset_swaps);
  endtask

  function automatic bit upset_copies_agree(string copy_name);
    string base = copy_name.substr(0, copy_name.len() - 2);
    int index[3];
    for (int c = 0; c < 3; c++) index[c] = upset_find($sformatf("%s%0d", base, c));
    if (index[0] < 0 || index[1] < 0 || index[2] < 0) return 0;
    for (int b = 0; b < sae_upset_width(index[0]); b++)
      if (sae_upset_bit(index[0], b) != sae_upset_bit(index[1], b) ||
          sae_upset_bit(index[0], b) != sae_upset_bit(index[2], b)) return 0;
    return 1;
  endfunction

  // One copy in several units, the formatter and bypass among them: repair and count
  task automatic test_upset_probe();
    string names[$] = '{"u_dut.u_clock_ctrl.u_mode.copy1", "u_dut.u_formatter.u_frame.copy0",
                        "u_dut.u_formatter.u_booking.copy2", "u_dut.u_formatter.u_records.copy1",
                        "u_dut.u_bypass.u_booking.u_flight.copy1", "u_dut.u_bypass.u_booking.u_emit.copy0",
                        "u_dut.u_weight_store.u_swap.u_regs.copy2", "u_dut.u_timing.u_state.copy0"};
    if (!upset_load_targets()) return;
    bring_up(20);
    for (int round = 0; round < 4; round++)
      foreach (names[n]) begin
        int index = upset_find(names[n]);
        logic [31:0] start_count[13];
        logic [31:0] end_count[13];
        int unit = upset_unit(names[n]);
        int bit_index;
        bit took;
        if (index < 0) continue;
        if (round == 2) config_write(32'h0008, 32'h2);
        for (int u = 0; u < 13; u++) upset_read(32'h400 + 32'(4 * u), start_count[u]);
        bit_index = $urandom_range(sae_upset_width(index) - 1, 0);
        upset_flip_now(index, bit_index, took);
        sae_checks::check(took, $sformatf("flip of %s bit %0d did not read back", names[n], bit_index));
        wait_cycles(2);
        sae_checks::check(upset_copies_agree(names[n]),
                          $sformatf("copies of %s disagree two cycles after the flip", names[n]));
        wait_crossings(5);
        for (int u = 0; u < 13; u++) begin
          upset_read(32'h400 + 32'(4 * u), end_count[u]);
          sae_checks::check(end_count[u] == start_count[u] + 32'(u == unit),
                            $sformatf("flip of %s: upset counter of unit %0d went from %0d to %0d", names[n], u,
                                      start_count[u], end_count[u]));
        end
        upset_flips["control"]++;
      end
    config_write(32'h0008, 32'h0);
    mixed_traffic(100);
    $display("upset probe: %0d flips, each repaired and counted once", upset_flips["control"]);
  endtask

  // ---------------------------------------------------------------------------
  // Datapath flips: only the crossing that holds the flipped flop may differ

  localparam int SPOIL_WINDOW = LATENCY + 74;
  string upset_datapath_units[7] = '{"deskew", "quant", "encoder", "requant", "trigger", "bypass", "formatter"};
  int  upset_datapath_flip_cycle = -1;
  int  upset_spoiled_bx = -1;
  bit  upset_frame_excused;
  int  upset_spoiled_frames[string];
  int  upset_datapath_flips[string];
  int  upset_datapath_skipped[string];
  string upset_datapath_unit;

  // Called at the first difference of a frame or of its trigger word
  function automatic bit upset_excuse(int bx);
    if (upset_datapath_flip_cycle < 0) return 0;
    if (upset_spoiled_bx == bx) return 1;
    if (upset_spoiled_bx < 0 && cycle - upset_datapath_flip_cycle <= SPOIL_WINDOW) begin
      upset_spoiled_bx = bx;
      upset_spoiled_frames[upset_datapath_unit]++;
      return 1;
    end
    return 0;
  endfunction

  function automatic bit upset_in_tree(string name);
    return upset_starts(name, "u_dut.u_bypass.g_level[") || upset_starts(name, "u_dut.u_bypass.u_sort8.");
  endfunction

  // Registers under a stage or write gate whose hold check samples only at that
  // gate's next edge, which in encoder mode comes with the next crossing
  function automatic bit upset_under_stage_gate(string name);
    return upset_starts(name, "u_dut.u_requant.") || upset_starts(name, "u_dut.u_encoder.u_hidden.");
  endfunction

  // Whether the clock gate above a datapath unit's flops opens at the next edge
  function automatic bit upset_root_open(string unit);
    case (unit)
      "deskew": return u_dut.u_deskew.u_unit_gate.en;
      "quant": return u_dut.u_quant.u_unit_gate.en;
      "encoder": return u_dut.u_encoder.u_unit_gate.en;
      "requant": return u_dut.u_requant.u_pipe_gate.en;
      "trigger": return u_dut.u_trigger.u_unit_gate.en;
      "bypass": return u_dut.u_bypass.u_unit_gate.en;
      default: return 1'b1;
    endcase
  endfunction

  // Whether the flop's own clock ticks at the next edge. The bypass tree and
  // zero suppression sit under second-level gates below the root.
  function automatic bit upset_site_open(string unit, string name);
    if (!upset_root_open(unit)) return 1'b0;
    if (upset_in_tree(name)) return u_dut.u_bypass.u_gate_top.en;
    if (upset_starts(name, "u_dut.u_bypass.u_zero_sup.")) return u_dut.u_bypass.u_gate_zero_sup.en;
    return 1'b1;
  endfunction

  // Cycles with assertions off after a tree flip. A diagnostic run can set 2 and
  // +verilator+error+limit+ to watch a_top_ready fire and the frames go on.
  function automatic int upset_tree_window();
    int window;
    if (!$value$plusargs("tree_window=%d", window)) window = SPOIL_WINDOW;
    return window;
  endfunction

  // Groups of a datapath run: the units, or the name prefixes given as
  // +sites=a,b,... so that a run can aim at a few registers of one unit
  // (a * in a prefix stands for a lane index, for example)
  function automatic void upset_datapath_groups(ref string groups[$]);
    string sites;
    int start = 0;
    groups.delete();
    if (!$value$plusargs("sites=%s", sites)) begin
      foreach (upset_datapath_units[d]) groups.push_back(upset_datapath_units[d]);
      return;
    end
    for (int i = 0; i <= sites.len(); i++) begin
      if (i == sites.len() || sites[i] == ",") begin
        if (i > start) groups.push_back(sites.substr(start, i - 1));
        start = i + 1;
      end
    end
  endfunction

  // Unit of a group, whose root gate decides when a flip can land
  function automatic string upset_group_unit(string group);
    int u;
    if (!upset_starts(group, "u_dut.")) return group;
    u = upset_unit(group);
    return u < 0 ? "other" : upset_unit_names[u].substr(2, upset_unit_names[u].len() - 1);
  endfunction

  task automatic test_upset_datapath();
    int flips;
    int first_cycle;
    int by_unit[string][$];
    string groups[$];
    if (!$value$plusargs("flips=%d", flips)) flips = 140;
    if (!upset_load_targets()) return;
    upset_datapath_groups(groups);
    foreach (upset_index["datapath"][i]) begin
      int index = upset_index["datapath"][i];
      string name = sae_upset_name(index);
      foreach (groups[g]) begin
        if (upset_site_match(name, groups[g]) || upset_group_unit(name) == groups[g]) begin
          by_unit[groups[g]].push_back(index);
          break;
        end
      end
    end
    foreach (groups[g]) begin
      sae_checks::check(by_unit.exists(groups[g]), {"no datapath targets in ", groups[g]});
      upset_datapath_flips[groups[g]] = 0;
      upset_spoiled_frames[groups[g]] = 0;
    end
    bring_up(30);
    first_cycle = cycle;
    for (int k = 0; k < flips; k++) begin
      string unit = groups[k % groups.size()];
      int index;
      int bit_index;
      bit took;
      // bypass flops only carry data in a bypass mode, the array only in encoder mode,
      // and the runs aimed at given registers stay in encoder mode
      if (k % 21 == 0 && !$test$plusargs("sites=")) config_write(32'h0008, 32'((k / 21) % 3));
      if (k % 35 == 0) config_write(32'h000C, 32'($urandom_range(4, 2)));
      lanes.pattern.kind = $urandom_range(4, 0);
      lanes.pattern.occupancy = $urandom_range(1, 0) != 0 ? 100 : 30;
      if (!by_unit.exists(unit)) continue;
      index = by_unit[unit][$urandom_range(by_unit[unit].size() - 1, 0)];
      bit_index = $urandom_range(sae_upset_width(index) - 1, 0);
      wait_cycles($urandom_range(9, 0));

      // A flop under a shut gate keeps its flip until the gate opens again, and the
      // hold check of a gated register would then compare it with the value from
      // before the flip, long after the assertion window. So we flip only while
      // the flop's clock runs, and skip the flip if its gate stays shut.
      for (int w = 0; w < 1000 && !upset_site_open(upset_group_unit(unit), sae_upset_name(index)); w++)
        wait_cycles(1);
      if (!upset_site_open(upset_group_unit(unit), sae_upset_name(index))) begin
        upset_datapath_skipped[unit]++;
        continue;
      end
      upset_spoiled_bx = -1;
      upset_datapath_unit = unit;

      // The flip changes a register between two edges, which the hold assertions of
      // gated groups rightly report, so every assertion is off for the next two edges.
      // A scoped $assertoff would be narrower, but the simulator ignores the scope.
      // A flag flip in the top-12 tree also breaks a_top_ready when the crossing
      // reaches the root, so after those flips they stay off for the spoil window.
      $assertoff;
      upset_flip_now(index, bit_index, took);
      upset_datapath_flip_cycle = cycle;
      if (upset_in_tree(sae_upset_name(index))) wait_cycles(upset_tree_window());
      else if (upset_under_stage_gate(sae_upset_name(index))) wait_crossings(2);
      else wait_cycles(2);
      $asserton;
      sae_checks::check(took, $sformatf("flip of %s bit %0d did not read back", sae_upset_name(index), bit_index));
      if (trace_axi) $display("[%0t] flip %s bit %0d", $time, sae_upset_name(index), bit_index);
      upset_datapath_flips[unit]++;
      wait_cycles(SPOIL_WINDOW + 128);
    end
    upset_datapath_flip_cycle = -1;
    wait_crossings(50);
    begin
      string line = "";
      foreach (upset_datapath_flips[unit])
        line = {line, $sformatf(" %s %0d/%0d", unit, upset_datapath_flips[unit], upset_spoiled_frames[unit])};
      foreach (upset_datapath_skipped[unit]) line = {line, $sformatf(", %s skipped %0d", unit, upset_datapath_skipped[unit])};
      $display("upset datapath: crossings %0d, flips/spoiled frames by unit%s", (cycle - first_cycle) / 10, line);
      $display("upset datapath: frames %0d, latency checks %0d, mismatching output cycles %0d", frames_seen,
               latency_checks, mismatch_cycles);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Directed cases: none of these flips may change a frame or a weight

  // Flips every bit of every copy of the named registers once, a few cycles apart
  task automatic upset_sweep(string names[$], int spacing);
    foreach (names[n]) begin
      int index = upset_find(names[n]);
      if (index < 0) continue;
      for (int b = 0; b < sae_upset_width(index); b++) begin
        bit took;
        upset_flip_now(index, b, took);
        sae_checks::check(took, $sformatf("flip of %s bit %0d did not read back", names[n], b));
        upset_flips["control"]++;
        wait_cycles(spacing);
      end
    end
  endtask

  function automatic void upset_copies(string base, ref string names[$]);
    for (int c = 0; c < 3; c++) names.push_back($sformatf("%s.copy%0d", base, c));
  endfunction

  // Read-modify-writes of the shadow bank with the maintenance pipeline flipped under them
  task automatic test_upset_merge();
    string stages[$];
    int shadow;
    if (!upset_load_targets()) return;
    foreach (upset_index["control"][i]) begin
      string name = sae_upset_name(upset_index["control"][i]);
      if (upset_starts(name, "u_dut.u_weight_store.u_maintenance.")) stages.push_back(name);
    end
    sae_checks::check(stages.size() >= 3, $sformatf("%0d maintenance copies found", stages.size()));
    bring_up(20);
    shadow = sae_dpi_info(INFO_ACTIVE_BANK) ^ 1;
    for (int round = 0; round < 300; round++) begin
      int index = upset_find(stages[$urandom_range(stages.size() - 1, 0)]);
      int slice = $urandom_range(39, 0);
      int word = $urandom_range(9, 0);
      bit took;
      if (!word_mapped(slice, word)) continue;
      void'(post(1, bank_addr(shadow, slice, word, $urandom_range(1, 0)), $urandom, 4'($urandom_range(15, 1))));
      wait_cycles($urandom_range(8, 1));
      upset_flip_now(index, $urandom_range(sae_upset_width(index) - 1, 0), took);
      sae_checks::check(took, {"flip did not read back in ", sae_upset_name(index)});
      upset_flips["control"]++;
      drain_axi();
    end
    read_image(shadow);
    read_image(shadow ^ 1);
    mixed_traffic(100);
    $display("upset merge: %0d flips in %0d maintenance copies", upset_flips["control"], stages.size());
  endtask

  // Bank and crossing tags of the array reads and the swap state, bit by bit under traffic
  task automatic test_upset_bank_tag();
    string names[$];
    if (!upset_load_targets()) return;
    upset_copies("u_dut.u_weight_store.u_array_port.u_ctrl.u_read_tag", names);
    upset_copies("u_dut.u_weight_store.u_array_port.u_ctrl.u_result_tag", names);
    upset_copies("u_dut.u_weight_store.u_array_port.u_ctrl.u_written_tag", names);
    upset_copies("u_dut.u_weight_store.u_swap.u_regs", names);
    upset_copies("u_dut.u_encoder.u_seq.u_issue_tag", names);
    bring_up(20);
    lanes.pattern.occupancy = 100;
    upset_sweep(names, 7);
    // again across a swap to the other bank
    make_image(sae_dpi_info(INFO_ACTIVE_BANK) ^ 1, 0, 0);
    load_image(sae_dpi_info(INFO_ACTIVE_BANK) ^ 1, sae_dpi_info(INFO_ACTIVE_BANK) ^ 1);
    write_reg(32'h0018, 32'h1);
    fork
      wait_swap();
      upset_sweep(names, 13);
    join
    upset_sweep(names, 3);
    read_image(0);
    read_image(1);
    $display("upset bank_tag: %0d flips", upset_flips["control"]);
  endtask

  // One stage of one reset synchronizer dropped to 0, each in turn, under traffic
  task automatic test_upset_reset_sync();
    if (!upset_load_targets()) return;
    bring_up(20);
    for (int round = 0; round < 4; round++)
      foreach (upset_index["reset"][i]) begin
        int index = upset_index["reset"][i];
        bit took;
        wait_cycles($urandom_range(9, 0));
        upset_flip_now(index, 0, took);
        sae_checks::check(took, {"flip did not read back in ", sae_upset_name(index)});
        upset_flips["reset"]++;
        if (round % 2 != 0) config_write(32'h0008, 32'($urandom_range(2, 0)));
        mixed_traffic(100);
      end
    config_write(32'h0008, 32'h0);
    read_image(0);
    read_image(1);
    $display("upset reset_sync: %0d flips", upset_flips["reset"]);
  endtask

  // One latch of a weight word's clock gate, in both banks, with the shadow bank being written
  task automatic test_upset_word_gate();
    int gates[$];
    int shadow;
    if (!upset_load_targets()) return;
    foreach (upset_index["gate"][i]) begin
      string name = sae_upset_name(upset_index["gate"][i]);
      if (upset_starts(name, "u_dut.u_weight_store.g_bank[")) gates.push_back(upset_index["gate"][i]);
    end
    sae_checks::check(gates.size() > 0, "no weight word gates found");
    bring_up(20);
    shadow = sae_dpi_info(INFO_ACTIVE_BANK) ^ 1;
    make_image(shadow, 0, 0);
    fork
      load_image(shadow, shadow);
      for (int k = 0; k < 200; k++) begin
        bit took;
        int index = gates[$urandom_range(gates.size() - 1, 0)];
        upset_flip_now(index, 0, took);
        sae_checks::check(took, {"flip did not read back in ", sae_upset_name(index)});
        upset_flips["gate"]++;
        wait_cycles($urandom_range(12, 1));
      end
    join
    for (int k = 0; k < 200; k++) begin
      bit took;
      int index = gates[$urandom_range(gates.size() - 1, 0)];
      upset_flip_now(index, 0, took);
      sae_checks::check(took, {"flip did not read back in ", sae_upset_name(index)});
      upset_flips["gate"]++;
      wait_cycles($urandom_range(40, 5));
    end
    read_image(0);
    read_image(1);
    $display("upset word_gate: %0d flips in %0d gate latches", upset_flips["gate"], gates.size());
  endtask

  // ---------------------------------------------------------------------------
  // Untriplicated flops outside the datapath units

  function automatic bit upset_contains(string name, string part);
    for (int i = 0; i + part.len() <= name.len(); i++)
      if (name.substr(i, i + part.len() - 1) == part) return 1;
    return 0;
  endfunction

  function automatic bit upset_has_class(string kind);
    sae_checks::check(upset_index.exists(kind), {"no upset targets of class ", kind});
    return upset_index.exists(kind);
  endfunction

  // CRC_ERR, LOCK_LOSS and ALIGN_ERR of the given lanes
  task automatic upset_link_counts(int first, int last, ref logic [31:0] counts[24]);
    for (int l = first; l <= last; l++)
      for (int r = 0; r < 3; r++) upset_read(32'h1104 + 32'(32 * l + 4 * r), counts[3 * l + r]);
  endtask

  task automatic upset_bank_counts(output int corr[2], output int ded[2]);
    for (int bank = 0; bank < 2; bank++) begin
      logic [31:0] value;
      upset_read(32'h2008 + 32'(4 * bank), value);
      corr[bank] = int'(value);
      upset_read(32'h2010 + 32'(4 * bank), value);
      ded[bank] = int'(value);
    end
  endtask

  // Calibration stages, link lane words and array port data words, each flip
  // allowed to spoil the one crossing that holds it
  string upset_stream_classes[3] = '{"calib", "link", "port"};

  // Flips land 0.15 ns before the rising edge, so this stays inside the low phase
  localparam realtime UPSET_SETTLE = 0.05ns;

  task automatic test_upset_stream();
    int flips;
    int first_cycle;
    int crc_counted;
    int modes[4] = '{0, 1, 0, 2};
    logic [31:0] link_start[24];
    logic [31:0] link_end[24];
    int crc_expected[8];
    if (!$value$plusargs("flips=%d", flips)) flips = 90;
    if (!upset_load_targets()) return;
    foreach (upset_stream_classes[c]) begin
      if (!upset_has_class(upset_stream_classes[c])) return;
      upset_datapath_flips[upset_stream_classes[c]] = 0;
      upset_spoiled_frames[upset_stream_classes[c]] = 0;
    end
    bring_up(30);
    first_cycle = cycle;
    link_start = '{default: 0};
    upset_link_counts(0, int'(N_LANES) - 1, link_start);
    link_end = link_start;

    for (int k = 0; k < flips; k++) begin
      string kind = upset_stream_classes[k % 3];
      int index = upset_index[kind][$urandom_range(upset_index[kind].size() - 1, 0)];
      int bit_index = $urandom_range(sae_upset_width(index) - 1, 0);
      int lane = -1;
      bit took;

      // array port data reaches a frame in encoder mode only, so half the flips run there
      if (k % 18 == 0) config_write(32'h0008, 32'(modes[(k / 18) % 4]));
      lanes.pattern.kind = $urandom_range(4, 0);
      lanes.pattern.occupancy = $urandom_range(1, 0) != 0 ? 100 : 30;
      if (kind == "link") void'($sscanf(sae_upset_name(index), "u_dut.u_link_rx.g_lane[%d]", lane));
      wait_cycles($urandom_range(9, 0));
      upset_spoiled_bx = -1;
      upset_datapath_unit = kind;

      // Assertions are off for the two edges after a calibration or port flip, because
      // the port data words have hold assertions that report the flip itself.
      // The logic behind a flop written through VPI settles only at the start of the
      // next time step, after the assertions have sampled it. A link flip is therefore
      // followed by one short time step before the clock edge, so the assertions see
      // the flipped word as the lane registers do and can stay on.
      if (kind != "link") $assertoff;
      upset_flip_now(index, bit_index, took);
      if (kind == "link") #(UPSET_SETTLE);
      upset_datapath_flip_cycle = cycle;
      wait_cycles(2);
      $asserton;
      sae_checks::check(took, $sformatf("flip of %s bit %0d did not read back", sae_upset_name(index), bit_index));
      if (trace_axi) $display("[%0t] flip %s bit %0d", $time, sae_upset_name(index), bit_index);
      upset_datapath_flips[kind]++;
      wait_cycles(SPOIL_WINDOW + 60);

      // A link word flip may cost its lane one bad frame, as a wire error would
      if (lane >= 0) begin
        logic [31:0] counts[24] = link_end;
        upset_link_counts(lane, lane, link_end);
        for (int r = 0; r < 3; r++) begin
          longint rise = longint'(link_end[3 * lane + r]) - longint'(counts[3 * lane + r]);
          sae_checks::check(rise == 0 || (rise == 1 && r == 0), $sformatf(
                            "flip of %s bit %0d: link counter %h went from %0d to %0d", sae_upset_name(index),
                            bit_index, 32'h1104 + 32'(32 * lane + 4 * r), counts[3 * lane + r],
                            link_end[3 * lane + r]));
        end
        if (link_end[3 * lane] == counts[3 * lane] + 1) begin
          crc_expected[lane]++;
          crc_counted++;
        end
      end
    end

    // Lanes other than the flipped one must not have counted anything
    upset_link_counts(0, int'(N_LANES) - 1, link_end);
    for (int l = 0; l < int'(N_LANES); l++)
      for (int r = 0; r < 3; r++)
        sae_checks::check(link_end[3 * l + r] == link_start[3 * l + r] + 32'(r == 0 ? crc_expected[l] : 0),
                          $sformatf("link counter %h went from %0d to %0d, %0d CRC errors from flips",
                                    32'h1104 + 32'(32 * l + 4 * r), link_start[3 * l + r], link_end[3 * l + r],
                                    r == 0 ? crc_expected[l] : 0));
    upset_datapath_flip_cycle = -1;
    config_write(32'h0008, 32'h0);
    wait_crossings(50);
    begin
      string line = "";
      foreach (upset_stream_classes[c])
        line = {line, $sformatf(" %s %0d/%0d", upset_stream_classes[c], upset_datapath_flips[upset_stream_classes[c]],
                                upset_spoiled_frames[upset_stream_classes[c]])};
      $display("upset stream: crossings %0d, flips/spoiled frames by class%s, link flips counted as CRC errors %0d",
               (cycle - first_cycle) / 10, line, crc_counted);
      $display("upset stream: frames %0d, latency checks %0d, mismatching output cycles %0d", frames_seen,
               latency_checks, mismatch_cycles);
    end
  endtask

  // A weight flip in the active bank, then a flip of the write-back codeword that
  // the array port loads for it, landing before the word is written back
  task automatic test_upset_writeback();
    int rounds;
    int landed;
    int missed;
    int idle_flips;
    int active;
    int by_slice[int];
    int corr_expected[2];
    int corr[2];
    int ded_start[2];
    int ded[2];
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 24;
    if (!upset_load_targets()) return;
    if (!upset_has_class("writeback") || !upset_has_class("weight")) return;
    foreach (upset_index["writeback"][i]) begin
      int index = upset_index["writeback"][i];
      for (int s = 0; s < 40; s++)
        if (upset_contains(sae_upset_name(index), $sformatf("g_slice[%0d].u_slice.u_code", s))) by_slice[s] = index;
    end
    sae_checks::check(by_slice.size() == 40, $sformatf("write-back words of %0d slices found", by_slice.size()));
    bring_up(20);
    lanes.pattern.occupancy = 100;
    active = sae_dpi_info(INFO_ACTIVE_BANK);
    upset_bank_counts(corr_expected, ded_start);

    for (int k = 0; k < rounds; k++) begin
      int index;
      int bank;
      int slice;
      int word;
      int code;
      int start[3];
      bit moved;
      bit took;
      do index = upset_index["weight"][$urandom_range(upset_index["weight"].size() - 1, 0)];
      while (!upset_word_mapped(sae_upset_name(index), bank, slice, word) || bank != active);
      upset_flip_now(index, $urandom_range(sae_upset_width(index) - 1, 0), took);
      sae_checks::check(took, {"flip did not read back in ", sae_upset_name(index)});
      corr_expected[bank]++;

      // The codeword changes at the edge that loads it and is written at the next one
      code = by_slice[slice];
      for (int w = 0; w < 3; w++) start[w] = sae_upset_word(code, w);
      moved = 0;
      for (int c = 0; c < 200 && !moved; c++) begin
        @(negedge clk);
        #1.1ns;
        for (int w = 0; w < 3; w++) if (sae_upset_word(code, w) != start[w]) moved = 1;
      end
      if (!moved) begin
        missed++;
      end else begin
        $assertoff;
        took = sae_upset_flip(code, $urandom_range(sae_upset_width(code) - 1, 0)) != 0;
        wait_cycles(2);
        $asserton;
        sae_checks::check(took, {"flip did not read back in ", sae_upset_name(code)});
        corr_expected[bank]++;
        landed++;
      end
      wait_crossings($urandom_range(20, 5));
    end

    // Every mapped word is read again within 64 crossings
    wait_crossings(70);
    upset_bank_counts(corr, ded);
    for (int b = 0; b < 2; b++)
      sae_checks::check(corr[b] == corr_expected[b] && ded[b] == ded_start[b], $sformatf(
                        "bank %0d after write-back flips: CORR %0d DED %0d, expected %0d and %0d", b, corr[b],
                        ded[b], corr_expected[b], ded_start[b]));

    // With no error pending nothing is written back, so these flips must stay unseen
    for (int k = 0; k < rounds; k++) begin
      int code = upset_index["writeback"][$urandom_range(upset_index["writeback"].size() - 1, 0)];
      bit took;
      wait_cycles($urandom_range(40, 5));
      $assertoff;
      upset_flip_now(code, $urandom_range(sae_upset_width(code) - 1, 0), took);
      wait_cycles(2);
      $asserton;
      sae_checks::check(took, {"flip did not read back in ", sae_upset_name(code)});
      idle_flips++;
    end
    wait_crossings(70);
    upset_bank_counts(corr, ded);
    for (int b = 0; b < 2; b++)
      sae_checks::check(corr[b] == corr_expected[b] && ded[b] == ded_start[b], $sformatf(
                        "bank %0d after idle write-back flips: CORR %0d DED %0d, expected %0d and %0d", b,
                        corr[b], ded[b], corr_expected[b], ded_start[b]));
    read_image(active);
    $display("upset writeback: %0d weight flips, %0d write-back flips landed before their write, %0d words corrected elsewhere first, %0d idle flips, CORR %0d %0d as expected",
             rounds, landed, missed, idle_flips, corr_expected[0], corr_expected[1]);
    sae_checks::check(landed >= rounds / 2, $sformatf("only %0d of %0d write-back flips landed", landed, rounds));
  endtask

  // Maintenance codewords flipped under shadow-bank reads and read-modify-writes
  task automatic test_upset_maint();
    int codes[$];
    int shadow;
    int flips;
    int corr_start[2];
    int ded_start[2];
    int corr[2];
    int ded[2];
    int rounds;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 200;
    if (!upset_load_targets()) return;
    if (!upset_has_class("maint")) return;
    codes = upset_index["maint"];
    bring_up(20);
    shadow = sae_dpi_info(INFO_ACTIVE_BANK) ^ 1;
    upset_bank_counts(corr_start, ded_start);

    for (int round = 0; round < rounds; round++) begin
      int index = codes[$urandom_range(codes.size() - 1, 0)];
      int slice = $urandom_range(39, 0);
      int word = $urandom_range(9, 0);
      bit took;
      if (!word_mapped(slice, word)) continue;
      if ($urandom_range(1, 0) != 0)
        void'(post(1, bank_addr(shadow, slice, word, $urandom_range(1, 0)), $urandom, 4'($urandom_range(15, 1))));
      else void'(post(0, bank_addr(shadow, slice, word, $urandom_range(1, 0))));
      wait_cycles($urandom_range(8, 1));
      $assertoff;
      upset_flip_now(index, $urandom_range(sae_upset_width(index) - 1, 0), took);
      wait_cycles(2);
      $asserton;
      sae_checks::check(took, {"flip did not read back in ", sae_upset_name(index)});
      flips++;
      drain_axi();
    end

    // A scrub pass of both banks at two cycles per word takes about 150 crossings
    wait_crossings(200);
    upset_bank_counts(corr, ded);
    sae_checks::check(ded[0] == ded_start[0] && ded[1] == ded_start[1],
                      $sformatf("DED went from %0d %0d to %0d %0d after codeword flips", ded_start[0], ded_start[1],
                                ded[0], ded[1]));
    sae_checks::check(corr[0] + corr[1] - corr_start[0] - corr_start[1] <= flips,
                      $sformatf("CORR rose by %0d %0d after %0d codeword flips", corr[0] - corr_start[0],
                                corr[1] - corr_start[1], flips));
    read_image(shadow);
    read_image(shadow ^ 1);
    mixed_traffic(100);
    $display("upset maint: %0d flips in %0d codeword registers, CORR rose by %0d %0d, DED by %0d %0d", flips,
             codes.size(), corr[0] - corr_start[0], corr[1] - corr_start[1], ded[0] - ded_start[0],
             ded[1] - ded_start[1]);
  endtask

  // Slow-control responses: the slaves' hold registers, the weight store's response
  // queues and the decoder's order queues, flipped while idle and while a response waits
  function automatic logic [31:0] upset_hold_address(string name, bit write, int round);
    case (upset_unit(name))
      0, 12: return 32'h0020;
      1: return 32'h080C;
      2: return 32'h1000;
      3: return 32'h1500 + 32'(4 * $urandom_range(int'(CHANNELS) - 1, 0));
      7: return round % 2 == 0 ? 32'h2004 : upset_bank_word(write);
      9: return 32'h1814;
      default: begin
        sae_checks::check(0, {"response register in an unexpected unit: ", name});
        return 32'h0020;
      end
    endcase
  endfunction

  // Reads go to the active bank, writes to the shadow bank
  function automatic logic [31:0] upset_bank_word(bit write);
    int active = sae_dpi_info(INFO_ACTIVE_BANK);
    int slice;
    int word;
    do begin
      slice = $urandom_range(39, 0);
      word = $urandom_range(9, 0);
    end while (!word_mapped(slice, word));
    return bank_addr(write ? active ^ 1 : active, slice, word, $urandom_range(1, 0));
  endfunction

  function automatic bit upset_response_write(string name);
    return upset_contains(name, "wr_") || upset_contains(name, "_wq") || upset_contains(name, "g_wr");
  endfunction

  // Pending flag of an untriplicated slave hold register, -1 where there is none
  function automatic int upset_hold_pending(string name, bit write);
    int index;
    string base;
    if (!upset_contains(name, "_hold") || name.len() < 9) return -1;
    base = name.substr(0, name.len() - 9);
    for (int i = 0; i < sae_upset_total(); i++)
      if (sae_upset_name(i) == {base, write ? ".u_wr_pending.copy0" : ".u_rd_pending.copy0"}) return i;
    return -1;
  endfunction

  function automatic bit upset_value_moved(int index, int start[3]);
    for (int w = 0; w < 3; w++)
      if (sae_upset_word(index, w) != start[w]) return 1;
    return 0;
  endfunction

  // Compares a finished access with the model and says whether it differs
  function automatic bit upset_response_differs(sae_axi_op op);
    if (int'(op.resp) != op.exp_resp) return 1;
    return !op.write && op.resp == 2'b00 && ((op.rdata ^ op.exp_data) & op.exp_mask) != 0;
  endfunction

  task automatic test_upset_hold();
    int targets[$];
    int idle_flips;
    int on_load;
    int elsewhere;
    int changed;
    int untriplicated;
    int unseen[int];
    if (!upset_load_targets()) return;
    if (!upset_has_class("response")) return;
    targets = upset_index["response"];
    foreach (targets[t]) if (!upset_contains(sae_upset_name(targets[t]), ".copy")) untriplicated++;
    bring_up(20);
    write_reg(32'h0020, 32'h5A17_C3E9);

    for (int round = 0; round < 4; round++)
      foreach (targets[t]) begin
        int index = targets[t];
        string name = sae_upset_name(index);
        bit write = upset_response_write(name);
        bit copy = upset_contains(name, ".copy");
        logic [31:0] addr = upset_hold_address(name, write, round);
        int pending = upset_hold_pending(name, write);
        int start[3];
        int bit_index;
        logic [31:0] value;
        sae_axi_op ops[$];
        bit took;
        bit loaded;

        // one round for a register copy, four for an untriplicated register
        if (copy && round > 0) continue;

        // idle: the next access loads the register again
        if (!copy) begin
          drain_axi();
          wait_cycles($urandom_range(9, 1));
          $assertoff;
          upset_flip_now(index, $urandom_range(sae_upset_width(index) - 1, 0), took);
          wait_cycles(2);
          $asserton;
          sae_checks::check(took, {"flip did not read back in ", name});
          idle_flips++;
        end
        read_reg(addr, value);
        if (write && addr < 32'h8000) write_reg(addr, value);

        // waiting: READY is held low and a weight-bank access goes first, so that the
        // response queues behind a slow child in the slave and in the decoder
        drain_axi();
        ready_percent = 0;
        for (int w = 0; w < 3; w++) start[w] = sae_upset_word(index, w);
        ops.push_back(post(write, upset_bank_word(write), $urandom));
        ops.push_back(post(write, addr, addr >= 32'h8000 ? $urandom : value));
        ops.push_back(post(write, addr, addr >= 32'h8000 ? $urandom : value));
        foreach (ops[o]) ops[o].check = 0;
        loaded = 0;
        for (int c = 0; c < 80 && !loaded; c++) begin
          @(negedge clk);
          #1.1ns;
          loaded = pending >= 0 ? sae_upset_bit(pending, 0) != 0 : upset_value_moved(index, start);
        end
        bit_index = $urandom_range(sae_upset_width(index) - 1, 0);
        $assertoff;
        took = sae_upset_flip(index, bit_index) != 0;
        wait_cycles(2);
        $asserton;
        sae_checks::check(took, {"flip did not read back in ", name});
        if (loaded) on_load++;
        else elsewhere++;
        if (!loaded && !copy) unseen[index]++;
        ready_percent = 60;
        foreach (ops[o]) begin
          wait_op(ops[o]);
          if (upset_response_differs(ops[o])) changed++;
          sae_checks::check(!upset_response_differs(ops[o]), $sformatf(
                            "flip of %s bit %0d while a response waited: %s %h answered %0d %h, model %0d %h",
                            name, bit_index, write ? "write" : "read", ops[o].addr, ops[o].resp,
                            write ? 32'h0 : ops[o].rdata, ops[o].exp_resp, write ? 32'h0 : ops[o].exp_data));
        end

        // the register itself must read back as the model has it
        read_reg(addr, value);
      end

    // an untriplicated register whose load was never seen had no waiting response flipped
    foreach (unseen[index])
      sae_checks::check(unseen[index] < 4, {"no flip landed on a loaded response in ", sae_upset_name(index)});
    mixed_traffic(100);
    $display("upset hold: %0d response registers (%0d untriplicated), %0d idle flips, %0d flips on a loaded response, %0d while responses waited elsewhere, %0d responses changed",
             targets.size(), untriplicated, idle_flips, on_load, elsewhere, changed);
  endtask

  // Flips into the top-12 sort and merge tree in top-12 mode, each allowed to spoil
  // the crossing in flight, with assertions off until that crossing has left
  task automatic test_upset_bypass_tree();
    int tree[$];
    int flips;
    int first_cycle;
    if (!$value$plusargs("flips=%d", flips)) flips = 40;
    if (!upset_load_targets()) return;
    foreach (upset_index["datapath"][i])
      if (upset_in_tree(sae_upset_name(upset_index["datapath"][i]))) tree.push_back(upset_index["datapath"][i]);
    sae_checks::check(tree.size() > 0, "no top-12 tree targets found");
    if (tree.size() == 0) return;
    upset_datapath_flips["tree"] = 0;
    upset_spoiled_frames["tree"] = 0;
    bring_up(30);
    config_write(32'h0008, 32'h2);
    wait_crossings(20);
    first_cycle = cycle;

    for (int k = 0; k < flips; k++) begin
      int index = tree[$urandom_range(tree.size() - 1, 0)];
      int bit_index;
      bit took;
      // every other flip goes into a flag, since a list bit only changes one entry
      if (k % 2 == 0)
        for (int j = 0; j < 20 && !upset_contains(sae_upset_name(index), ".last") &&
                        !upset_contains(sae_upset_name(index), ".valid"); j++)
          index = tree[$urandom_range(tree.size() - 1, 0)];
      bit_index = $urandom_range(sae_upset_width(index) - 1, 0);
      lanes.pattern.kind = $urandom_range(4, 0);
      lanes.pattern.occupancy = $urandom_range(1, 0) != 0 ? 100 : 30;
      wait_cycles($urandom_range(9, 0));
      upset_spoiled_bx = -1;
      upset_datapath_unit = "tree";
      $assertoff;
      upset_flip_now(index, bit_index, took);
      upset_datapath_flip_cycle = cycle;
      wait_cycles(upset_tree_window());
      $asserton;
      sae_checks::check(took, $sformatf("flip of %s bit %0d did not read back", sae_upset_name(index), bit_index));
      $display("[%0t] flip %s bit %0d, frames excused so far %0d", $time, sae_upset_name(index), bit_index,
               upset_spoiled_frames["tree"]);
      upset_datapath_flips["tree"]++;
      wait_cycles(SPOIL_WINDOW + 128 - upset_tree_window());
    end
    upset_datapath_flip_cycle = -1;
    wait_crossings(50);
    $display("upset bypass_tree: crossings %0d, flips %0d, spoiled frames %0d, frames %0d, mismatching output cycles %0d",
             (cycle - first_cycle) / 10, upset_datapath_flips["tree"], upset_spoiled_frames["tree"], frames_seen,
             mismatch_cycles);
  endtask

  task automatic upset_run(string name);
    case (name)
      "upset_probe": test_upset_probe();
      "upset": test_upset();
      "upset_datapath": test_upset_datapath();
      "upset_merge": test_upset_merge();
      "upset_bank_tag": test_upset_bank_tag();
      "upset_reset_sync": test_upset_reset_sync();
      "upset_word_gate": test_upset_word_gate();
      "upset_stream": test_upset_stream();
      "upset_writeback": test_upset_writeback();
      "upset_maint": test_upset_maint();
      "upset_hold": test_upset_hold();
      "upset_bypass_tree": test_upset_bypass_tree();
      "upset_idle_config": test_upset_idle_config();
      "upset_scrub_bypass": test_upset_scrub_bypass();
      "upset_mode_return": test_upset_mode_return();
      default: sae_checks::check(0, $sformatf("unknown test %s", name));
    endcase
  endtask
