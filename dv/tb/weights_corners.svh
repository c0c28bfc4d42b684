  // Weight-store corner cases at the top level, included once in tb_top

  sae_axi_op corner_reads[$];

  function automatic int reads_accepted_in(int first, int last);
    int count = 0;
    foreach (corner_reads[i])
      if (corner_reads[i].accepted >= first && corner_reads[i].accepted <= last) count++;
    corner_reads.delete();
    return count;
  endfunction

  // Active-bank reads, one per cycle, with every channel driven at once
  task automatic active_reads(int count);
    rush = 1;
    for (int i = 0; i < count; i++) begin
      int bank = sae_dpi_info(INFO_ACTIVE_BANK);
      int slice;
      int word;
      do begin
        slice = $urandom_range(39, 0);
        word = $urandom_range(9, 0);
      end while (!word_mapped(slice, word));
      corner_reads.push_back(post(0, bank_addr(bank, slice, word, $urandom_range(1, 0))));
      wait_cycles(1);
    end
    rush = 0;
  endtask

  // Cycle in which the model reaches the swap cutoff, phase 9 of BX 3563
  function automatic int cutoff_cycle();
    return cycle + 10 * ((3563 - sae_dpi_info(INFO_BX) + ORBIT_LEN) % ORBIT_LEN) +
           (9 - sae_dpi_info(INFO_PHASE));
  endfunction

  // Reads of the active bank aimed at the last cycles before a swap. With
  // +natural_wrap the swap waits for the orbit wrap with the lanes running,
  // otherwise the lanes restart near the wrap as in swap_race, which moves
  // the schedule.
  task automatic test_weights_read_swap();
    bit natural_wrap = $test$plusargs("natural_wrap");
    int before_cutoff = 0;
    bring_up(20);
    for (int round = 0; round < 4; round++) begin
      int shadow = sae_dpi_info(INFO_ACTIVE_BANK) ^ 1;
      int target;
      make_image(shadow, 0, 0);
      if (natural_wrap) begin
        load_image(shadow, shadow);
        write_reg(32'h0018, 32'h1);
      end else begin
        lanes.active = 0;
        latency_armed = 0;
        load_image(shadow, shadow);
        write_reg(32'h0018, 32'h1);
        restart_lanes();
      end
      target = cutoff_cycle();
      wait_cycles(target - cycle - 20 + 3 * round);
      corner_reads.delete();
      active_reads(24);
      drain_axi();
      before_cutoff += reads_accepted_in(target - 10, target);
      wait_swap();
      sae_checks::check(sae_dpi_info(INFO_ACTIVE_BANK) == shadow, "swap did not take place");
      wait_crossings(20);
    end
    $display("active-bank reads accepted in the ten cycles before a cutoff: %0d", before_cutoff);
    sae_checks::check(before_cutoff > 0, "no active-bank read accepted just before a cutoff");
    read_image(0);
    read_image(1);
    read_counters();
  endtask

  // Reads of the active bank across a change from encoder to a bypass mode.
  // MODE is written in the cycle after a read-out, as config_write does, while
  // reads keep coming until well after the last encoder crossing has left.
  task automatic test_weights_read_bypass();
    int after_write = 0;
    bring_up(20);
    for (int round = 0; round < 6; round++) begin
      sae_axi_op op;
      drain_axi();
      while (sae_dpi_info(INFO_LAST_READOUT) != cycle - 1) wait_cycles(1);
      active_reads(9 - round);
      while (sae_dpi_info(INFO_LAST_READOUT) != cycle - 1) wait_cycles(1);
      rush = 1;
      op = post(1, 32'h0008, 32'(1 + round % 2));
      active_reads(70);
      wait_op(op);
      drain_axi();
      after_write += reads_accepted_in(op.posted, op.posted + 50);
      wait_crossings(12);
      active_reads(10);
      drain_axi();
      corner_reads.delete();
      config_write(32'h0008, 32'h0);
      wait_crossings(10 + round);
    end
    $display("active-bank reads accepted in the 50 cycles after a MODE write: %0d", after_write);
    sae_checks::check(after_write > 0, "no active-bank read accepted while the last encoder crossings ran");
    mixed_traffic(100);
    read_counters();
  endtask

  // Scrub correction and slow-control write of one shadow-bank word. The
  // flipped word is bank 0, slice 5, word 2, mapped in every build.
  localparam int FLIP_SLICE = 5;
  localparam int FLIP_WORD = 2;

  int scrub_hit_tick;
  int write_hit_tick;
  int scrub_wanted_slice = -1;
  int scrub_wanted_word;
  bit scrub_wanted_seen;
  logic [71:0] flip_value;

  always @(posedge clk) begin
    if (u_dut.u_weight_store.scrub_grant && u_dut.u_weight_store.scrub_addr.bank == 1'b0) begin
      if (int'(u_dut.u_weight_store.scrub_addr.slice) == FLIP_SLICE &&
          int'(u_dut.u_weight_store.scrub_addr.word) == FLIP_WORD)
        scrub_hit_tick = tick;
      if (int'(u_dut.u_weight_store.scrub_addr.slice) == scrub_wanted_slice &&
          int'(u_dut.u_weight_store.scrub_addr.word) == scrub_wanted_word)
        scrub_wanted_seen = 1;
    end
    if (u_dut.u_weight_store.maint_write_grant &&
        u_dut.u_weight_store.maint_write_req.addr.bank == 1'b0 &&
        int'(u_dut.u_weight_store.maint_write_req.addr.slice) == FLIP_SLICE &&
        int'(u_dut.u_weight_store.maint_write_req.addr.word) == FLIP_WORD)
      write_hit_tick = tick;
  end

  // Returns at the falling edge after the scrubber's grant of a bank-0 word
  task automatic wait_scrub(int slice, int word);
    int limit = cycle + 4000;
    scrub_wanted_slice = slice;
    scrub_wanted_word = word;
    scrub_wanted_seen = 0;
    while (!scrub_wanted_seen && cycle < limit) wait_cycles(1);
    sae_checks::check(scrub_wanted_seen, $sformatf("scrubber never reached slice %0d word %0d", slice, word));
    scrub_wanted_slice = -1;
  endtask

  // One bit of the stored codeword, flipped in the design and in the model.
  // The word flop is clocked only when written, so it keeps the forced value
  // after the release.
  task automatic flip_stored_bit(int bit_index);
    flip_value = u_dut.u_weight_store.g_bank[0].u_bank.g_slice[FLIP_SLICE].u_slice.u_regfile.g_word[FLIP_WORD].word_q;
    flip_value[bit_index] = !flip_value[bit_index];
    force u_dut.u_weight_store.g_bank[0].u_bank.g_slice[FLIP_SLICE].u_slice.u_regfile.g_word[FLIP_WORD].word_q = flip_value;
    #0.1ns;
    release u_dut.u_weight_store.g_bank[0].u_bank.g_slice[FLIP_SLICE].u_slice.u_regfile.g_word[FLIP_WORD].word_q;
    void'(sae_dpi_bank_flip(0, FLIP_SLICE, FLIP_WORD, bit_index));
  endtask

  task automatic test_weights_scrub_write();
    int write_first = 0;
    int scrub_first = 0;
    int close = 0;
    bring_up(20);
    make_image(0, 0, 0);
    load_image(0, 0);
    for (int round = 0; round < 24; round++) begin
      int bit_index = (round % 3 == 2) ? 64 + round % 8 : (7 * round + 3) % 64;
      int half = round % 2;
      logic [3:0] strb = (round % 4 < 2) ? 4'hF : 4'($urandom_range(14, 1));
      int gap;

      // Flip while the scrubber is far away, then aim the write at its visit
      wait_scrub(20, 0);
      flip_stored_bit(bit_index);
      scrub_hit_tick = -1;
      write_hit_tick = -1;
      wait_scrub(FLIP_SLICE - 1, 5);
      wait_cycles(round);
      rush = 1;
      void'(post(1, bank_addr(0, FLIP_SLICE, FLIP_WORD, half), $urandom, strb));
      wait_cycles(2);
      rush = 0;
      drain_axi();
      wait_cycles(10);

      gap = write_hit_tick - scrub_hit_tick;
      if (write_hit_tick < 0 || scrub_hit_tick < 0) sae_checks::check(0, "write or scrub of the flipped word not seen");
      else if (gap < 0) write_first++;
      else scrub_first++;
      if (gap >= -2 && gap <= 2) close++;

      void'(post(0, bank_addr(0, FLIP_SLICE, FLIP_WORD, 0)));
      void'(post(0, bank_addr(0, FLIP_SLICE, FLIP_WORD, 1)));
      void'(post(0, 32'h2008));
      void'(post(0, 32'h2010));
      drain_axi();
    end
    $display("scrub and write of one word: write first %0d, scrub first %0d, within two cycles %0d",
             write_first, scrub_first, close);
    sae_checks::check(write_first > 0 && scrub_first > 0 && close > 0,
                      "scrub and write never met in both orders");
    read_image(0);
    read_counters();
  endtask

  // Layer-two weights with one hidden value that is zero in some crossings and
  // all others constant. Hidden value 3 is the low half of row 3 in the first
  // layer-two cycle, and its high half, hidden value 11, stays at 57. In the
  // sparse variant every other row is zero in both halves or in none.
  int split_cycles;

  always @(posedge clk) begin
    if (running && u_dut.u_encoder.u_seq.l2_go &&
        $countones(u_dut.u_encoder.u_seq.operands_d.low_nonzero ^
                   u_dut.u_encoder.u_seq.operands_d.high_nonzero) == 1)
      split_cycles++;
  end

  function automatic void make_hidden_image(bit sparse);
    logic signed [7:0] w1[32][64];
    logic signed [7:0] w2[16][32];
    logic [63:0] bias1[32];
    logic [63:0] bias2[16];
    bit row_on[2][8];

    for (int c = 0; c < 2; c++)
      for (int r = 0; r < 8; r++) row_on[c][r] = !sparse || $urandom_range(2, 0) == 0;
    row_on[0][3] = 1;

    // Layer one: hidden 3 follows channel 9, the rest are constants
    for (int j = 0; j < 32; j++) begin
      int c = j / 16;
      int r = j % 8;
      for (int i = 0; i < 64; i++) w1[j][i] = 0;
      if (row_on[c][r]) bias1[j] = bias_word(($urandom_range(1, 0) != 0 ? 1 : -1) * $urandom_range(60, 5), 1, 0, 0);
      else bias1[j] = bias_word($urandom_range(2000, 0) - 1000, 0, 0, 0);
    end
    w1[3][9] = 1;
    bias1[3] = bias_word(0, 1, 0, 1);
    bias1[11] = bias_word(57, 1, 0, 0);

    // Layer two: every weight nonzero, large on hidden 11
    for (int k = 0; k < 16; k++) begin
      for (int h = 0; h < 32; h++) begin
        w2[k][h] = 8'($urandom_range(127, 1));
        if ($urandom_range(1, 0) != 0) w2[k][h] = -w2[k][h];
      end
      w2[k][11] = (k % 2 != 0) ? 8'sd100 : -8'sd100;
      bias2[k] = bias_word($urandom_range(2000, 0) - 1000, 1, 9, 1'($urandom_range(1, 0)));
    end

    for (int slice = 0; slice < 40; slice++)
      for (int word = 0; word < 16; word++) begin
        logic [63:0] value = '0;
        if (word_mapped(slice, word)) begin
          if (slice < 32) begin
            int r = slice / 4;
            int g = slice % 4;
            for (int k = 0; k < 8; k++) begin
              if (word < 8) value[8*k+:8] = w1[8*g+k][8*word+r];
              else if (g < 2) value[8*k+:8] = w2[8*g+k][16*(word-8)+r];
              else value[8*k+:8] = w2[8*(g-2)+k][16*(word-8)+8+r];
            end
          end else begin
            int l = slice - 32;
            value = word < 4 ? bias1[8*word+l] : bias2[8*(word-4)+l];
          end
        end
        image[1][slice][word] = value;
      end
  endfunction

  task automatic hidden_session(bit sparse);
    reset_design(4);
    lanes.active = 0;
    configure_random();
    make_hidden_image(sparse);
    load_image(1, 1);
    write_reg(32'h0018, 32'h1);
    start_lanes(20);
    wait_aligned();
    wait_swap();
    config_write(32'h0008, 32'h0);
    mixed_traffic(600);
  endtask

  task automatic test_weights_hidden();
    split_cycles = 0;
    hidden_session(0);
    hidden_session(1);
    $display("layer-two cycles with exactly one zero half-row: %0d", split_cycles);
    sae_checks::check(split_cycles >= 20, "too few crossings with exactly one zero half-row");
    read_counters();
  endtask

  task automatic run_weights_corners(string name);
    case (name)
      "weights_read_swap": test_weights_read_swap();
      "weights_read_bypass": test_weights_read_bypass();
      "weights_scrub_write": test_weights_scrub_write();
      "weights_hidden": test_weights_hidden();
      default: sae_checks::check(0, $sformatf("unknown test %s", name));
    endcase
  endtask
