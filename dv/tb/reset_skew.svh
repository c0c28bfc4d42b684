// Reset synchronizers that release one edge apart

  int skew_copy = -1;
  bit skew_early;
  bit skew_seen;

  // rst_n rising close to an edge lets one copy's first stage resolve unlike the
  // other two. A late copy holds 0 across the first edge after the rise. An early
  // copy reads 1 from the rise on, as if it had caught rst_n at the edge before,
  // which gives every stage the values at each edge that a rise just after that
  // edge would give.
  for (genvar copy = 0; copy < 3; copy++) begin : g_reset_skew
    always @(posedge rst_n) begin
      if (skew_copy == copy) begin
        logic [2:0] first_stages;
        if (skew_early) begin
          force u_dut.g_reset[copy].u_reset_sync.stage1 = 1'b1;
          #0.1ns;
          release u_dut.g_reset[copy].u_reset_sync.stage1;
          first_stages = {u_dut.g_reset[2].u_reset_sync.stage1, u_dut.g_reset[1].u_reset_sync.stage1,
                          u_dut.g_reset[0].u_reset_sync.stage1};
          skew_seen = first_stages == 3'(1 << copy);
        end else begin
          force u_dut.g_reset[copy].u_reset_sync.stage1 = 1'b0;
          @(posedge clk);
          @(negedge clk);
          first_stages = {u_dut.g_reset[2].u_reset_sync.stage1, u_dut.g_reset[1].u_reset_sync.stage1,
                          u_dut.g_reset[0].u_reset_sync.stage1};
          release u_dut.g_reset[copy].u_reset_sync.stage1;
          skew_seen = first_stages == ~3'(1 << copy);
        end
      end
    end
  end

  // Every upset counter read against the model, which counts no upset
  task automatic check_upsets_zero(string when);
    int moved = 0;
    for (int u = 0; u < 13; u++) begin
      logic [31:0] count;
      read_reg(32'h400 + 32'(4 * u), count);
      sae_checks::check(count == 0, $sformatf("%s: UPSET of unit %0d (%s) reads %0d", when, u, upset_unit_names[u],
                                              count));
      if (count != 0) moved++;
    end
    $display("%s: %0d of 13 upset counters nonzero", when, moved);
  endtask

  // One round per copy. The skewed reset leaves the configuration at its reset
  // values, so the round loads a random one and swaps weights in before traffic.
  task automatic test_reset_sync_skew();
    skew_early = $test$plusargs("early");
    for (int copy = 0; copy < 3; copy++) begin
      string side = skew_early ? "before" : "after";
      string when = $sformatf("copy %0d released one edge %s the others", copy, side);
      skew_copy = copy;
      skew_seen = 0;
      lanes.active = 0;
      reset_design(4);
      skew_copy = -1;
      sae_checks::check(skew_seen, $sformatf("%s: first stages not skewed", when));
      check_upsets_zero({when, ", after the release"});

      configure_random();
      make_image(1, 0, 0);
      load_image(1, 1);
      write_reg(32'h0018, 32'h1);
      start_lanes(20);
      wait_aligned();
      wait_swap();
      config_write(32'h0008, 32'h0);
      mixed_traffic(100);
      check_upsets_zero({when, ", after traffic"});
    end
    read_counters();
  endtask
