// Order queues of four under held B and R channels, and reads and writes past each other

  task automatic sc_count_taken(sae_axi_op ops[$], bit write, output int taken, output int partial);
    taken = 0;
    partial = 0;
    foreach (ops[i]) begin
      if (write ? ops[i].paired >= 0 : ops[i].accepted >= 0) taken++;
      else if (write && (ops[i].aw_done || ops[i].w_done)) partial++;
    end
  endtask

  // Waits for an operation, at most the given number of cycles
  task automatic sc_wait_bounded(sae_axi_op op, int limit, string what);
    int waited = 0;
    while (!op.done && waited < limit) begin
      wait_cycles(1);
      waited++;
    end
    sae_checks::check(op.done, $sformatf("%s: %s %h not answered within %0d cycles", what,
                                         op.write ? "write" : "read", op.addr, limit));
  endtask

  task automatic sc_queue_round(int round);
    int shadow = 1;
    int slice = $urandom_range(31, 0);
    sae_axi_op writes[$];
    sae_axi_op reads[$];
    sae_axi_op others[$];
    int write_resp[8] = '{0, 0, 3, 2, 0, 0, 3, 2};
    logic [31:0] word_low = $urandom;
    logic [31:0] word_high = $urandom;
    logic [31:0] scratch = $urandom;
    int taken;
    int partial;
    int low_ready;

    // writes held behind a low BREADY: two bank halves, SCRATCH, a hole, a read-only register, the active bank
    hold_b = 1;
    writes.push_back(post(1, bank_addr(shadow, slice, 0, 0), word_low));
    writes.push_back(post(1, 32'h0020, $urandom));
    writes.push_back(post(1, 32'hC000 + 32'(4 * $urandom_range(1023, 0)), $urandom));
    writes.push_back(post(1, 32'h0000, $urandom));
    writes.push_back(post(1, bank_addr(shadow, slice, 0, 1), word_high));
    writes.push_back(post(1, 32'h0020, scratch));
    writes.push_back(post(1, 32'h0024, $urandom));
    writes.push_back(post(1, bank_addr(shadow ^ 1, slice, 0, 0), $urandom));
    wait_cycles(40);
    sc_count_taken(writes, 1, taken, partial);
    sae_checks::check(taken == 4 && partial == 0,
                      $sformatf("round %0d, BREADY low: %0d writes taken and %0d half taken, queue of four", round,
                                taken, partial));
    low_ready = 0;
    for (int i = 0; i < 20; i++) begin
      wait_cycles(1);
      if (s_axi_awready || s_axi_wready) low_ready++;
    end
    sae_checks::check(low_ready == 0, $sformatf("round %0d: AWREADY or WREADY high in %0d cycles with four writes out",
                                                round, low_ready));

    // reads are not held up by the writes
    others.push_back(post(0, 32'h0000));
    others.push_back(post(0, bank_addr(shadow, slice ^ 1, 1, 0)));
    others.push_back(post(0, 32'h1500));
    others.push_back(post(0, 32'h0C00));
    others.push_back(post(0, 32'h1000));
    foreach (others[i]) sc_wait_bounded(others[i], 60, "reads with BREADY low");
    sae_checks::check(others[0].resp == 2'b00 && others[0].rdata == 32'h5341_4531 && others[3].resp == 2'b11 &&
                      others[3].rdata == 32'h0, $sformatf("reads past held writes: ID %0d %h, hole %0d %h",
                                                          others[0].resp, others[0].rdata, others[3].resp,
                                                          others[3].rdata));
    hold_b = 0;
    foreach (writes[i]) wait_op(writes[i]);
    foreach (writes[i])
      sae_checks::check(int'(writes[i].resp) == write_resp[i],
                        $sformatf("round %0d: write %0d to %h answered %0d, expected %0d", round, i, writes[i].addr,
                                  writes[i].resp, write_resp[i]));
    others.delete();

    // reads held behind a low RREADY, in the same mix
    hold_r = 1;
    reads.push_back(post(0, bank_addr(shadow, slice, 0, 0)));
    reads.push_back(post(0, 32'h0020));
    reads.push_back(post(0, 32'hC000 + 32'(4 * $urandom_range(1023, 0))));
    reads.push_back(post(0, 32'h0000));
    reads.push_back(post(0, bank_addr(shadow, slice, 0, 1)));
    reads.push_back(post(0, 32'h0024));
    reads.push_back(post(0, 32'h1500));
    reads.push_back(post(0, 32'h8000_0000));
    wait_cycles(40);
    sc_count_taken(reads, 0, taken, partial);
    sae_checks::check(taken == 4, $sformatf("round %0d, RREADY low: %0d reads taken, queue of four", round, taken));
    low_ready = 0;
    for (int i = 0; i < 20; i++) begin
      wait_cycles(1);
      if (s_axi_arready) low_ready++;
    end
    sae_checks::check(low_ready == 0, $sformatf("round %0d: ARREADY high in %0d cycles with four reads out", round,
                                                low_ready));

    // writes are not held up by the reads
    others.push_back(post(1, bank_addr(shadow, slice ^ 2, 2, 0), $urandom));
    others.push_back(post(1, 32'h1400, $urandom));
    others.push_back(post(1, 32'h4000, $urandom));
    others.push_back(post(1, 32'h0004, $urandom));
    foreach (others[i]) sc_wait_bounded(others[i], 60, "writes with RREADY low");
    sae_checks::check(others[0].resp == 2'b00 && others[1].resp == 2'b00 && others[2].resp == 2'b11 &&
                      others[3].resp == 2'b10, $sformatf("writes past held reads answered %0d %0d %0d %0d",
                                                         others[0].resp, others[1].resp, others[2].resp,
                                                         others[3].resp));
    hold_r = 0;
    foreach (reads[i]) wait_op(reads[i]);
    sae_checks::check(reads[0].resp == 2'b00 && reads[0].rdata == word_low && reads[1].resp == 2'b00 &&
                      reads[1].rdata == scratch && reads[2].resp == 2'b11 && reads[2].rdata == 32'h0 &&
                      reads[3].resp == 2'b00 && reads[3].rdata == 32'h5341_4531 && reads[4].resp == 2'b00 &&
                      reads[4].rdata == word_high && reads[5].resp == 2'b11 && reads[5].rdata == 32'h0 &&
                      reads[6].resp == 2'b00 && reads[7].resp == 2'b11 && reads[7].rdata == 32'h0,
                      $sformatf("round %0d: held reads answered %0d %h, %0d %h, %0d %h, %0d %h, %0d %h, %0d %h, %0d, %0d %h",
                                round, reads[0].resp, reads[0].rdata, reads[1].resp, reads[1].rdata, reads[2].resp,
                                reads[2].rdata, reads[3].resp, reads[3].rdata, reads[4].resp, reads[4].rdata,
                                reads[5].resp, reads[5].rdata, reads[6].resp, reads[7].resp, reads[7].rdata));
    drain_axi();
  endtask

  // With BREADY low, the global file passes a second write once the first response has moved to
  // the B output register, and holds the third until BREADY rises. A MODE read goes past them.
  task automatic sc_global_held(int round);
    sae_axi_op writes[3];
    sae_axi_op read;
    int modes[3] = '{1, 2, 0};
    int rise;
    drain_axi();
    hold_b = 1;
    foreach (writes[i]) writes[i] = post(1, 32'h0008, 32'(modes[i]));
    wait_cycles(30);
    read = post(0, 32'h0008);
    sc_wait_bounded(read, 30, "MODE read with BREADY low");
    sae_checks::check(read.rdata == 32'(modes[1]), $sformatf("round %0d: MODE reads %0d with BREADY low, expected %0d",
                                                             round, read.rdata, modes[1]));
    wait_cycles($urandom_range(20, 0));
    rise = cycle;
    hold_b = 0;
    foreach (writes[i]) wait_op(writes[i]);
    sae_checks::check(writes[2].pass >= rise, $sformatf("round %0d: third MODE write passed in %0d, BREADY rose in %0d",
                                                        round, writes[2].pass, rise));
    wait_crossings(IDLE_DRAIN);
  endtask

  task automatic test_sc_queues();
    reset_design(3);
    lanes.active = 0;
    wait_cycles(20);
    valid_percent = 100;
    for (int round = 0; round < 12; round++) begin
      ready_percent = round < 6 ? 100 : 40;
      sc_queue_round(round);
    end
    for (int round = 0; round < 4; round++) sc_global_held(round);
    valid_percent = 60;
    ready_percent = 60;
  endtask
