// Counter clears: any write clears exactly its own counter, aliases clear nothing

  function automatic void sc_counter_addresses(ref logic [31:0] addresses[$]);
    for (int a = 'h80C; a <= 'h814; a += 4) addresses.push_back(32'(a));
    for (int l = 0; l < int'(N_LANES); l++)
      for (int r = 1; r <= 3; r++) addresses.push_back(32'h1100 + 32'(32 * l + 4 * r));
    addresses.push_back(32'h180C);
    addresses.push_back(32'h1810);
    for (int a = 'h2008; a <= 'h2014; a += 4) addresses.push_back(32'(a));
    for (int u = 0; u < 13; u++) addresses.push_back(32'h400 + 32'(4 * u));
  endfunction

  task automatic sc_read_all(logic [31:0] addresses[$], ref logic [31:0] values[logic [31:0]]);
    sae_axi_op ops[$];
    foreach (addresses[i]) ops.push_back(post(0, addresses[i]));
    drain_axi();
    foreach (ops[i]) begin
      sae_checks::check(ops[i].resp == 2'b00, $sformatf("counter %h read answered %0d", ops[i].addr, ops[i].resp));
      values[ops[i].addr] = ops[i].rdata;
    end
  endtask

  // Clears of a counter that counts once per crossing, at random phases. The read returns the
  // crossings counted between the two pass cycles, give or take the cycle of the count itself.
  task automatic sc_clear_counting(logic [31:0] addr, int rounds);
    for (int i = 0; i < rounds; i++) begin
      sae_axi_op clear;
      sae_axi_op read;
      int span;
      int low;
      int high;
      drain_axi();
      wait_cycles($urandom_range(9, 0));
      rush = 1;
      clear = post(1, addr, $urandom, 4'($urandom));
      clear.check = 0;
      wait_op(clear);
      wait_cycles($urandom_range(60, 0));
      read = post(0, addr);
      read.check = 0;
      wait_op(read);
      rush = 0;
      span = (read.accepted + 1) - (clear.paired + 2);
      low = (span - 2) / 10;
      high = (span + 2 + 9) / 10;
      sae_checks::check(clear.resp == 2'b00 && read.resp == 2'b00 && int'(read.rdata) >= low && int'(read.rdata) <= high,
                        $sformatf("%h cleared (pass %0d) and read %0d cycles later: %0d, expected %0d to %0d",
                                  addr, clear.paired + 2, span, read.rdata, low, high));
    end
  endtask

  task automatic test_sc_counters();
    logic [31:0] counters[$];
    logic [31:0] start_values[logic [31:0]];
    logic [31:0] end_values[logic [31:0]];
    bit cleared[logic [31:0]];
    int nonzero = 0;
    logic [3:0] strobes[4] = '{4'h0, 4'h1, 4'h8, 4'hF};
    sc_counter_addresses(counters);

    // lane errors, an orbit-zero away from BX 0 and lanes that stop give every kind of count
    bring_up(20);
    lanes.error_lanes = 8'((1 << N_LANES) - 1);
    lanes.crc_error_percent = 4;
    lanes.lost_percent = 2;
    mixed_traffic(200);
    lanes.crc_error_percent = 0;
    lanes.lost_percent = 0;
    latency_armed = 0;
    fast_command(0);
    wait_crossings(60);
    config_write(32'h0008, 32'h1);
    wait_crossings(IDLE_DRAIN);
    lanes.active = 0;
    wait_crossings(30);

    sc_read_all(counters, start_values);
    foreach (start_values[a]) if (start_values[a] != 0) nonzero++;
    for (int l = 0; l < int'(N_LANES); l++)
      sae_checks::check(start_values[32'h1108 + 32'(32 * l)] != 0, $sformatf("lane %0d never lost its lock", l));
    sae_checks::check(start_values[32'h080C] != 0, "OZ_MISS did not count the orbit-zero");
    $display("sc_counters: %0d of %0d counters nonzero before the clears", nonzero, counters.size());

    // one counter at a time, in random order, with assorted data and strobes
    counters.shuffle();
    foreach (counters[i]) begin
      logic [31:0] addr = counters[i];
      sae_axi_op op;
      op = post(1, addr + 32'($urandom_range(3, 1)), 32'hFFFF_FFFF);
      wait_op(op);
      sae_checks::check(op.resp == 2'b11, $sformatf("write %h answered %0d", op.addr, op.resp));
      op = post(1, addr | 32'h0001_0000, 32'hFFFF_FFFF);
      wait_op(op);
      sae_checks::check(op.resp == 2'b11, $sformatf("write %h answered %0d", op.addr, op.resp));
      op = post(1, addr, $urandom, strobes[i % 4]);
      wait_op(op);
      sae_checks::check(op.resp == 2'b00, $sformatf("clear of %h with strobes %h answered %0d", addr, op.strb, op.resp));
      cleared[addr] = 1;
      sc_read_all(counters, end_values);
      foreach (counters[j]) begin
        logic [31:0] other = counters[j];
        logic [31:0] expected = cleared.exists(other) ? 32'h0 : start_values[other];
        sae_checks::check(end_values[other] == expected, $sformatf("after the clear of %h (strobes %h), %h reads %h, expected %h",
                                                             addr, op.strb, other, end_values[other], expected));
      end
    end

    // clears while CNT_HI and CNT_LO count every encoder crossing
    write_reg(32'h1800, 32'h0);
    write_reg(32'h1804, 32'h0);
    write_reg(32'h1808, 32'h1);
    restart_lanes();
    config_write(32'h0008, 32'h0);
    wait_crossings(5);
    sc_clear_counting(32'h180C, 30);
    sc_clear_counting(32'h1810, 30);

    // both counters stand still again before the model compares them
    config_write(32'h0008, 32'h1);
    wait_crossings(IDLE_DRAIN);
    write_reg(32'h180C, 32'h0);
    write_reg(32'h1810, 32'h0);
    read_counters();
  endtask
