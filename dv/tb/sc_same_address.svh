// Reads and writes of one address outstanding together

  // Writes of numbered values interleaved with reads of the same address. Either order is
  // allowed, so every read must return a value that a write of its window could have left:
  // no older than the last write answered before the read was taken, no newer than the last
  // write taken before the read was answered, and never older than what an earlier read saw.
  task automatic sc_same_address_run(logic [31:0] addr, logic [31:0] tag, int count);
    sae_axi_op writes[$];
    sae_axi_op reads[$];
    int last_index = -1;
    int overlaps = 0;
    int newer = 0;
    logic [31:0] initial_value;
    read_reg(addr, initial_value);
    while (writes.size() < count || reads.size() < count) begin
      sae_axi_op op;
      bit write = reads.size() >= count || (writes.size() < count && $urandom_range(1, 0) != 0);
      if (write) op = post(1, addr, tag | 32'(writes.size()));
      else op = post(0, addr);
      // the model takes the write at its response, which need not match the design's order
      op.check = 0;
      if (write) writes.push_back(op);
      else reads.push_back(op);
      if ($urandom_range(3, 0) == 0) wait_cycles($urandom_range(5, 1));
      while (outstanding.size() > 10) begin
        wait_cycles(1);
        while (outstanding.size() > 0 && outstanding[0].done) void'(outstanding.pop_front());
      end
    end
    foreach (writes[w]) wait_op(writes[w]);
    foreach (reads[r]) wait_op(reads[r]);

    foreach (reads[r]) begin
      int index = -2;
      int oldest = -1;
      int newest = -1;
      if (reads[r].resp != 2'b00) begin
        sae_checks::check(0, $sformatf("read %0d of %h answered %0d", r, addr, reads[r].resp));
        continue;
      end
      if (reads[r].rdata == initial_value) index = -1;
      else if ((reads[r].rdata & 32'hFFFF_0000) == tag && int'(reads[r].rdata[15:0]) < writes.size())
        index = int'(reads[r].rdata[15:0]);
      foreach (writes[w]) begin
        if (writes[w].answered < reads[r].accepted) oldest = w;
        if (writes[w].paired < reads[r].answered) newest = w;
      end
      sae_checks::check(index >= oldest && index <= newest && index >= last_index,
                        $sformatf("read %0d of %h (taken %0d, answered %0d) saw %h: write %0d, allowed %0d to %0d, earlier read saw %0d",
                                  r, addr, reads[r].accepted, reads[r].answered, reads[r].rdata, index, oldest, newest,
                                  last_index));
      if (newest > oldest) overlaps++;
      if (index > oldest) newer++;
      if (index > last_index) last_index = index;
    end
    foreach (writes[w])
      sae_checks::check(writes[w].resp == 2'b00, $sformatf("write %0d of %h answered %0d", w, addr, writes[w].resp));
    $display("sc_same_address %h: %0d reads overlapped a write, %0d of them saw it", addr, overlaps, newer);

    // the model learns the last value, so later checks can use it
    write_reg(addr, tag | 32'hFFFF);
  endtask

  task automatic test_sc_same_address();
    reset_design(3);
    lanes.active = 0;
    wait_cycles(20);
    for (int round = 0; round < 6; round++) begin
      valid_percent = round % 3 == 0 ? 100 : $urandom_range(90, 30);
      ready_percent = round % 3 == 0 ? 100 : $urandom_range(90, 20);
      rush = round % 3 == 0;
      sc_same_address_run(32'h0020, 32'h5C00_0000 + 32'(round << 16), 300);
      sc_same_address_run(bank_addr(1, $urandom_range(39, 32), 0, round % 2), 32'h5B00_0000 + 32'(round << 16), 300);
    end
    rush = 0;
    valid_percent = 60;
    ready_percent = 60;
  endtask
