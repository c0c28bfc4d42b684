// Accesses that arrive while the weight banks are being cleared after a reset

  // Bank 1 slice 34: word 2 holds data before the reset, word 3 is written during the init
  task automatic sc_init_round(int round);
    sae_axi_op reads[$];
    sae_axi_op status[$];
    sae_axi_op write_op;
    sae_axi_op scratch_op;
    logic [31:0] data = $urandom | 32'h1;
    int half = round % 2;
    logic [31:0] value;
    int init_done = -1;

    // the old contents of the shadow bank and of SCRATCH must not survive the reset
    write_reg(bank_addr(1, 34, 2, 0), 32'hFFFF_FFFF);
    write_reg(bank_addr(1, 34, 2, 1), 32'hFFFF_FFFF);
    write_reg(bank_addr(1, 34, 3, 1 - half), 32'hFFFF_FFFF);
    write_reg(32'h0020, 32'hFFFF_FFFF);

    @(negedge clk);
    rst_n = 1'b0;
    running = 0;
    aw_queue.delete();
    w_queue.delete();
    ar_queue.delete();
    b_queue.delete();
    r_queue.delete();
    b_seq.delete();
    r_seq.delete();
    outstanding.delete();
    timed_ops.delete();
    b_was_waiting = 0;
    r_was_waiting = 0;
    in_expected_frame = 0;
    have_last_sof = 0;
    wait_cycles(3);
    #0.2ns;
    rst_n = 1'b1;
    edges_since_release = 0;
    releasing = 1;
    rush = 1;
    scratch_op = post(0, 32'h0020);
    reads.push_back(post(0, bank_addr(1, 34, 2, round % 2)));
    reads.push_back(post(0, bank_addr(0, $urandom_range(39, 32), $urandom_range(3, 0), $urandom_range(1, 0))));
    write_op = post(1, bank_addr(1, 34, 3, half), data);
    for (int i = 0; i < 8; i++) status.push_back(post(0, 32'h2000));
    wait (running);
    foreach (reads[i]) wait_op(reads[i]);
    foreach (status[i]) wait_op(status[i]);
    wait_op(write_op);
    wait_op(scratch_op);
    rush = 0;

    // SCRATCH is served from the first cycle, the bank accesses are taken at once and answered
    // once the init has run for ten cycles
    sae_checks::check(scratch_op.accepted == 0 && scratch_op.answered < 10 && scratch_op.resp == 2'b00 &&
                      scratch_op.rdata == 32'h0,
                      $sformatf("round %0d: SCRATCH read taken in %0d, answered in %0d with %0d %h", round,
                                scratch_op.accepted, scratch_op.answered, scratch_op.resp, scratch_op.rdata));
    foreach (reads[i])
      sae_checks::check(reads[i].accepted <= 8 && reads[i].answered >= 10 && reads[i].resp == 2'b00 &&
                        reads[i].rdata == 32'h0,
                        $sformatf("round %0d: bank read %h taken in %0d, answered in %0d with %0d %h", round,
                                  reads[i].addr, reads[i].accepted, reads[i].answered, reads[i].resp, reads[i].rdata));
    sae_checks::check(write_op.accepted <= 8 && write_op.answered >= 10 && write_op.resp == 2'b00,
                      $sformatf("round %0d: bank write taken in %0d, answered in %0d with %0d", round,
                                write_op.accepted, write_op.answered, write_op.resp));

    // init done shows in STATUS once and stays
    foreach (status[i]) begin
      bit done = status[i].rdata[3];
      if (done && init_done < 0) init_done = i;
      sae_checks::check(status[i].resp == 2'b00 && (done || init_done < 0) && status[i].rdata[2:0] == 3'b000,
                        $sformatf("round %0d: weight store STATUS %0d passed in %0d reads %h", round, i,
                                  status[i].pass, status[i].rdata));
    end
    sae_checks::check(init_done >= 0, $sformatf("round %0d: init done not seen by cycle %0d", round,
                                                 status[$].answered));

    // the write made during the init is kept, and the rest of the word is cleared
    read_reg(bank_addr(1, 34, 3, half), value);
    sae_checks::check(value == data, $sformatf("round %0d: half %0d written during the init reads %h, expected %h", round,
                                               half, value, data));
    read_reg(bank_addr(1, 34, 3, 1 - half), value);
    sae_checks::check(value == 32'h0, $sformatf("round %0d: other half reads %h after the init", round, value));
    read_reg(32'h001C, value);
    sae_checks::check(value[0] == 1'b1, $sformatf("round %0d: global STATUS %h after the init", round, value));
  endtask

  task automatic test_sc_init();
    reset_design(3);
    lanes.active = 0;
    wait_cycles(20);
    for (int round = 0; round < 6; round++) begin
      sc_init_round(round);
      wait_cycles($urandom_range(40, 0));
    end
  endtask
