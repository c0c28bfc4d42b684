// AW and W holding registers, and what a reset leaves of a half-captured write

  // A write that the test hands to the AW and W channels itself
  function automatic sae_axi_op sc_split_write(logic [31:0] addr, logic [31:0] data);
    sae_axi_op op = new(1, addr, data, 4'hF);
    op.posted = cycle;
    outstanding.push_back(op);
    return op;
  endfunction

  task automatic sc_expect_value(logic [31:0] addr, logic [31:0] expected, string what);
    logic [31:0] value;
    read_reg(addr, value);
    sae_checks::check(value == expected, $sformatf("%s: %h reads %h, expected %h", what, addr, value, expected));
  endtask

  // Only the first request of the channel that runs ahead may be taken
  task automatic sc_one_ahead(bit address_first);
    sae_axi_op first = sc_split_write(32'h0020, $urandom);
    sae_axi_op second = sc_split_write(32'h1404, 32'($urandom_range(16'hFFFF, 1)));
    int ready_cycles = 0;
    if (address_first) begin
      aw_queue.push_back(first);
      aw_queue.push_back(second);
    end else begin
      w_queue.push_back(first);
      w_queue.push_back(second);
    end
    for (int i = 0; i < 40; i++) begin
      wait_cycles(1);
      if ((address_first ? first.aw_done : first.w_done) && (address_first ? s_axi_awready : s_axi_wready))
        ready_cycles++;
    end
    sae_checks::check(address_first ? first.aw_done && !second.aw_done : first.w_done && !second.w_done,
                      $sformatf("%s ahead: first taken %0b, second taken %0b with its pair missing",
                                address_first ? "AW" : "W", address_first ? first.aw_done : first.w_done,
                                address_first ? second.aw_done : second.w_done));
    sae_checks::check(ready_cycles == 0, $sformatf("%s ahead: READY high in %0d cycles with the holding register full",
                                                   address_first ? "AW" : "W", ready_cycles));
    sae_checks::check(!first.done && !second.done, "write answered before its pair arrived");

    // the pairs complete in order once the other channel catches up
    if (address_first) w_queue.push_back(first);
    else aw_queue.push_back(first);
    wait_op(first);
    wait_cycles($urandom_range(6, 0));
    if (address_first) w_queue.push_back(second);
    else aw_queue.push_back(second);
    wait_op(second);
    sae_checks::check(first.resp == 2'b00 && second.resp == 2'b00,
                      $sformatf("paired writes answered %0d and %0d", first.resp, second.resp));
    sc_expect_value(32'h0020, first.data, "first of two split writes");
    sc_expect_value(32'h1404, second.data, "second of two split writes");
  endtask

  // One channel's half of a write is taken, then a reset
  task automatic sc_reset_half(bit address_half);
    sae_axi_op stale = sc_split_write(32'h0020, 32'hDEAD_0000 | 32'($urandom_range(16'hFFFF, 0)));
    sae_axi_op fresh;
    if (address_half) aw_queue.push_back(stale);
    else w_queue.push_back(stale);
    while (!(address_half ? stale.aw_done : stale.w_done)) wait_cycles(1);
    wait_cycles($urandom_range(4, 0));
    reset_design($urandom_range(4, 1));
    wait_cycles(12);

    // the other half of a new write must wait for its own pair
    fresh = sc_split_write(address_half ? 32'h1408 : 32'h0020, 32'($urandom_range(16'hFFFF, 1)));
    if (address_half) w_queue.push_back(fresh);
    else aw_queue.push_back(fresh);
    wait_cycles(40);
    sae_checks::check(!fresh.done, $sformatf("after a reset the %s of a new write paired with a stale half",
                                             address_half ? "W" : "AW"));
    if (address_half) aw_queue.push_back(fresh);
    else w_queue.push_back(fresh);
    wait_op(fresh);
    sae_checks::check(fresh.resp == 2'b00, $sformatf("write after a reset answered %0d", fresh.resp));
    sc_expect_value(32'h0020, address_half ? 32'h0 : fresh.data, "SCRATCH after a reset with a half write");
    if (address_half) sc_expect_value(32'h1408, fresh.data, "PED 2 after a reset with a half write");
  endtask

  // Full queues in both directions, then a reset: nothing of them may be answered after it
  task automatic sc_reset_full();
    hold_b = 1;
    hold_r = 1;
    for (int i = 0; i < 6; i++) begin
      void'(post(1, 32'h0020, $urandom));
      void'(post(0, 32'h0000));
    end
    wait_cycles(30);
    reset_design(2);
    wait_cycles(40);
    sae_checks::check(!s_axi_bvalid && !s_axi_rvalid, "a response from before the reset is still offered");
    sc_expect_value(32'h0020, 32'h0, "SCRATCH after a reset with writes queued");
  endtask

  task automatic test_sc_holding();
    reset_design(3);
    lanes.active = 0;
    wait_cycles(20);
    rush = 1;
    for (int round = 0; round < 4; round++) begin
      sc_one_ahead(1);
      sc_one_ahead(0);
    end
    for (int round = 0; round < 4; round++) begin
      sc_reset_half(1);
      sc_reset_half(0);
    end
    sc_reset_full();
    rush = 0;
    for (int i = 0; i < 50; i++) begin
      bit write = 1'($urandom);
      void'(post(write, write ? 32'h0020 : 32'h0000, $urandom));
    end
    wait_cycles(400);
  endtask
