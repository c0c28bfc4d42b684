// Slow-control access to words with single-bit and uncorrectable errors

  int sc_flip_slice[2] = '{33, 5};
  int sc_flip_word[2] = '{1, 0};

  // One stored bit of one of two shadow-bank words, in the design and in the model
  task automatic sc_flip(int which, int bit_index);
    @(negedge clk);
    #1.1ns;
    if (which == 0)
      u_dut.u_weight_store.g_bank[1].u_bank.g_slice[33].u_slice.u_regfile.g_word[1].word_q[bit_index] =
          ~u_dut.u_weight_store.g_bank[1].u_bank.g_slice[33].u_slice.u_regfile.g_word[1].word_q[bit_index];
    else
      u_dut.u_weight_store.g_bank[1].u_bank.g_slice[5].u_slice.u_regfile.g_word[0].word_q[bit_index] =
          ~u_dut.u_weight_store.g_bank[1].u_bank.g_slice[5].u_slice.u_regfile.g_word[0].word_q[bit_index];
    void'(sae_dpi_bank_flip(1, sc_flip_slice[which], sc_flip_word[which], bit_index));
  endtask

  function automatic logic [31:0] sc_flip_addr(int which, int half);
    return bank_addr(1, sc_flip_slice[which], sc_flip_word[which], half);
  endfunction

  task automatic sc_access(bit write, logic [31:0] addr, logic [31:0] data, logic [3:0] strb, output logic [1:0] resp,
                           output logic [31:0] rdata);
    sae_axi_op op = post(write, addr, data, strb);
    wait_op(op);
    resp = op.resp;
    rdata = op.rdata;
  endtask

  // Counters that the scrubber can move too; the model does not scrub, so only this test checks them
  task automatic sc_store_counter(logic [31:0] addr, output int value);
    sae_axi_op op = post(0, addr);
    op.check = 0;
    wait_op(op);
    value = int'(op.rdata);
  endtask

  // Both halves read back with the given response and data
  task automatic sc_expect_word(int which, logic [1:0] resp, logic [63:0] data, string what);
    for (int half = 0; half < 2; half++) begin
      logic [1:0] seen_resp;
      logic [31:0] seen;
      sc_access(0, sc_flip_addr(which, half), 0, 4'hF, seen_resp, seen);
      sae_checks::check(seen_resp == resp && seen == (half != 0 ? data[63:32] : data[31:0]),
                        $sformatf("%s: half %0d of word %0d read %0d %h, expected %0d %h", what, half, which, seen_resp,
                                  seen, resp, half != 0 ? data[63:32] : data[31:0]));
    end
  endtask

  task automatic sc_expect_write(int which, int half, logic [31:0] data, logic [3:0] strb, logic [1:0] resp, string what);
    logic [1:0] seen_resp;
    logic [31:0] unused;
    sc_access(1, sc_flip_addr(which, half), data, strb, seen_resp, unused);
    sae_checks::check(seen_resp == resp, $sformatf("%s: write of half %0d of word %0d with strobes %h answered %0d, expected %0d",
                                                   what, half, which, strb, seen_resp, resp));
  endtask

  // Two distinct bits of the 72-bit codeword; returns the data bits they change
  task automatic sc_double_flip(int which, output logic [63:0] changed);
    int first = $urandom_range(71, 0);
    int second;
    do second = $urandom_range(71, 0); while (second == first);
    sc_flip(which, first);
    sc_flip(which, second);
    changed = '0;
    if (first < 64) changed[first] = 1'b1;
    if (second < 64) changed[second] = 1'b1;
  endtask

  task automatic sc_uncorrectable_round(int which);
    logic [63:0] value = {$urandom, $urandom};
    logic [63:0] changed;
    logic [31:0] data;
    logic [3:0] strb;
    int half;
    int count_before;
    int count_after;
    logic [31:0] corr_addr = 32'h200C;
    logic [31:0] ded_addr = 32'h2014;

    sc_expect_write(which, 0, value[31:0], 4'hF, 2'b00, "known value");
    sc_expect_write(which, 1, value[63:32], 4'hF, 2'b00, "known value");
    sc_expect_word(which, 2'b00, value, "known value");

    // single-bit error: corrected on the way and counted once
    sc_store_counter(corr_addr, count_before);
    sc_flip(which, $urandom_range(71, 0));
    sc_expect_word(which, 2'b00, value, "single-bit error");
    sc_expect_word(which, 2'b00, value, "single-bit error read again");
    sc_store_counter(corr_addr, count_after);
    sae_checks::check(count_after == count_before + 1, $sformatf("CORR1 went from %0d to %0d for one single-bit error",
                                                                 count_before, count_after));

    // single-bit error under a partial write
    sc_store_counter(corr_addr, count_before);
    sc_flip(which, $urandom_range(71, 0));
    half = $urandom_range(1, 0);
    data = $urandom;
    strb = 4'($urandom_range(14, 1));
    sc_expect_write(which, half, data, strb, 2'b00, "partial write over a single-bit error");
    for (int b = 0; b < 4; b++) if (strb[b]) value[32 * half + 8 * b+:8] = data[8 * b+:8];
    sc_expect_word(which, 2'b00, value, "partial write over a single-bit error");
    sc_store_counter(corr_addr, count_after);
    sae_checks::check(count_after == count_before + 1, $sformatf("CORR1 went from %0d to %0d for a single-bit error under a write",
                                                                 count_before, count_after));

    // uncorrectable: raw halves with SLVERR, one detection per read
    sc_double_flip(which, changed);
    sc_store_counter(ded_addr, count_before);
    sc_expect_word(which, 2'b10, value ^ changed, "uncorrectable");
    sc_store_counter(ded_addr, count_after);
    sae_checks::check(count_after - count_before == 2 || count_after - count_before == 3,
                      $sformatf("DED1 went from %0d to %0d over two reads of an uncorrectable word (one scrub at most)",
                                count_before, count_after));

    // a partial write changes nothing, a full half is staged and the word stays uncorrectable
    half = $urandom_range(1, 0);
    sc_expect_write(which, half, $urandom, 4'($urandom_range(14, 1)), 2'b10, "partial write to an uncorrectable word");
    sc_expect_word(which, 2'b10, value ^ changed, "after a refused partial write");
    data = $urandom;
    sc_expect_write(which, half, data, 4'hF, 2'b00, "full half of an uncorrectable word");
    sc_expect_word(which, 2'b10, value ^ changed, "with one half staged");
    value[32 * half+:32] = data;
    data = $urandom;
    sc_expect_write(which, 1 - half, data, 4'hF, 2'b00, "other half of an uncorrectable word");
    value[32 * (1 - half)+:32] = data;
    sc_expect_word(which, 2'b00, value, "word rebuilt from two staged halves");
  endtask

  task automatic test_sc_uncorrectable();
    logic [63:0] value[2];
    logic [63:0] changed[2];
    logic [1:0] resp;
    logic [31:0] unused;
    logic [31:0] high_half;
    reset_design(3);
    lanes.active = 0;
    wait_cycles(20);
    // a scrub pass would take longer than the test, so at most one scrub read can meet a flipped word
    write_reg(32'h2004, 32'hFFFF);
    for (int round = 0; round < 12; round++) sc_uncorrectable_round(round % 2);

    // a staged half is dropped when a half of another uncorrectable word is staged
    for (int which = 0; which < 2; which++) begin
      value[which] = {$urandom, $urandom};
      sc_expect_write(which, 0, value[which][31:0], 4'hF, 2'b00, "known value");
      sc_expect_write(which, 1, value[which][63:32], 4'hF, 2'b00, "known value");
      sc_double_flip(which, changed[which]);
    end
    sc_expect_write(0, 0, $urandom, 4'hF, 2'b00, "stage of word 0");
    sc_expect_write(1, 0, $urandom, 4'hF, 2'b00, "stage of word 1");
    high_half = $urandom;
    sc_expect_write(0, 1, high_half, 4'hF, 2'b00, "other half of word 0 after its stage was dropped");
    sc_expect_word(0, 2'b10, value[0] ^ changed[0], "word 0 after its stage was dropped");
    value[0][63:32] = high_half;
    value[0][31:0] = $urandom;
    sc_expect_write(0, 0, value[0][31:0], 4'hF, 2'b00, "word 0 completed");
    sc_expect_word(0, 2'b00, value[0], "word 0 completed");
    sc_expect_word(1, 2'b10, value[1] ^ changed[1], "word 1 after its stage was dropped");
    value[1] = {$urandom, $urandom};
    sc_expect_write(1, 1, value[1][63:32], 4'hF, 2'b00, "word 1 staged again");
    sc_expect_write(1, 0, value[1][31:0], 4'hF, 2'b00, "word 1 completed");
    sc_expect_word(1, 2'b00, value[1], "word 1 completed");
    sc_access(0, 32'h0000, 0, 4'hF, resp, unused);
  endtask
