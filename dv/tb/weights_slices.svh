// Every word of both banks through slow control, read back slice against slice

  // Contents that the test has written, by bank, slice and word
  logic [63:0] slices_word[2][40][16];
  logic [31:0] slices_scratch;

  // Accesses of the current phase with the answers the specification gives
  sae_axi_op   slices_reads[$];
  logic [1:0]  slices_read_resp[$];
  logic [31:0] slices_read_data[$];
  sae_axi_op   slices_writes[$];
  logic [1:0]  slices_write_resp[$];

  // Shadow-bank words whose writes are posted and whose reads are not
  int          slices_pending_slice[$];
  int          slices_pending_word[$];
  sae_axi_op   slices_pending_low[$];
  sae_axi_op   slices_pending_high[$];

  int          slices_sweeps;
  int          slices_checked;
  int          slices_full_cycles;
  int          slices_back_to_back;
  int          slices_overlapped;
  int          slices_captures;
  int          slices_capture_bank = -1;
  int          slices_capture_full;

  function automatic bit slices_is_bank(logic [31:0] addr);
    return addr >= 32'h8000 && addr < 32'hC000;
  endfunction

  function automatic int slices_bank_of(logic [31:0] addr);
    return addr >= 32'hA000 ? 1 : 0;
  endfunction

  function automatic int slices_slice_of(logic [31:0] addr);
    return int'(addr - (addr >= 32'hA000 ? 32'hA000 : 32'h8000)) / 'h80;
  endfunction

  function automatic int slices_word_of(logic [31:0] addr);
    return (int'(addr - (addr >= 32'hA000 ? 32'hA000 : 32'h8000)) % 'h80) / 8;
  endfunction

  // Bytes 3 and 2 name the bank, slice, word, half and sweep, so that no two halves
  // hold the same value once these bytes are written
  function automatic logic [31:0] slices_data(int bank, int slice, int word, int half);
    return {2'(bank), 6'(slice), 4'(word), 1'(half), 3'(slices_sweeps), 16'($urandom)};
  endfunction

  // A bank's first sweep writes bytes 3 and 2 of every half, later sweeps any strobes
  function automatic logic [3:0] slices_strobe(bit first);
    if (first) return 4'hC | 4'($urandom_range(3, 0));
    return 4'($urandom_range(15, 0));
  endfunction

  function automatic void slices_read(logic [31:0] addr, logic [1:0] resp, logic [31:0] data);
    slices_reads.push_back(post(0, addr));
    slices_read_resp.push_back(resp);
    slices_read_data.push_back(data);
  endfunction

  function automatic void slices_read_word(int bank, int slice, int word, int half);
    slices_read(bank_addr(bank, slice, word, half), 2'b00, slices_word[bank][slice][word][32*half+:32]);
  endfunction

  function automatic sae_axi_op slices_write(int bank, int slice, int word, int half, logic [31:0] data,
                                             logic [3:0] strb);
    sae_axi_op op = post(1, bank_addr(bank, slice, word, half), data, strb);
    bit shadow = bank != sae_dpi_info(INFO_ACTIVE_BANK);
    slices_writes.push_back(op);
    slices_write_resp.push_back(shadow ? 2'b00 : 2'b10);
    if (shadow)
      for (int b = 0; b < 4; b++)
        if (strb[b]) slices_word[bank][slice][word][32*half+8*b+:8] = data[8*b+:8];
    return op;
  endfunction

  function automatic void slices_random_word(bit mapped, output int slice, output int word);
    do begin
      slice = $urandom_range(39, 0);
      word = $urandom_range(15, 0);
    end while (word_mapped(slice, word) != mapped);
  endfunction

  task automatic slices_throttle(int limit);
    while (outstanding.size() > limit) begin
      wait_cycles(1);
      if (r_queue.size() >= 4) slices_full_cycles++;
      if (slices_capture_bank >= 0) begin
        int captures = 0;
        foreach (r_queue[i])
          if (slices_is_bank(r_queue[i].addr) && slices_bank_of(r_queue[i].addr) == slices_capture_bank) captures++;
        if (captures >= 4) slices_capture_full++;
      end
      while (outstanding.size() > 0 && outstanding[0].done) void'(outstanding.pop_front());
    end
  endtask

  // Reads of the written words whose writes have been answered, or of all of them
  task automatic slices_read_back(bit all);
    while (slices_pending_slice.size() > 0) begin
      int first_half = $urandom_range(1, 0);
      if (!slices_pending_low[0].done || !slices_pending_high[0].done) begin
        if (!all) return;
        wait_cycles(1);
        continue;
      end
      for (int k = 0; k < 2; k++)
        slices_read_word(sae_dpi_info(INFO_ACTIVE_BANK) ^ 1, slices_pending_slice[0], slices_pending_word[0],
                         k ^ first_half);
      void'(slices_pending_slice.pop_front());
      void'(slices_pending_word.pop_front());
      void'(slices_pending_low.pop_front());
      void'(slices_pending_high.pop_front());
    end
  endtask

  // Every half of a word index differs from slice to slice and from bank to bank, so a
  // read from the wrong slice or bank cannot return the expected value
  function automatic void slices_distinct();
    for (int w = 0; w < 16; w++)
      for (int h = 0; h < 2; h++) begin
        int seen[logic [31:0]];
        for (int b = 0; b < 2; b++)
          for (int s = 0; s < 40; s++)
            if (word_mapped(s, w)) begin
              logic [31:0] value = slices_word[b][s][w][32*h+:32];
              sae_checks::check(!seen.exists(value), $sformatf("word %0d half %0d holds %h in bank %0d slice %0d and in one before",
                                                              w, h, value, b, s));
              seen[value] = 1;
            end
      end
  endfunction

  // Both halves of every mapped word of the shadow bank, word index by word index with
  // the slices shuffled. A word is read back as soon as its writes are answered, while
  // the writes of the slices after it are still in flight. Reads of the same word of the
  // active bank and refused writes to it come in between.
  task automatic slices_sweep(bit first);
    int shadow = sae_dpi_info(INFO_ACTIVE_BANK) ^ 1;
    int words[$];
    for (int w = 0; w < 16; w++) words.push_back(w);
    words.shuffle();
    foreach (words[i]) begin
      int order[$];
      for (int s = 0; s < 40; s++) if (word_mapped(s, words[i])) order.push_back(s);
      order.shuffle();
      foreach (order[j]) begin
        int slice = order[j];
        int word = words[i];
        int first_half = $urandom_range(1, 0);
        sae_axi_op ops[2];
        for (int k = 0; k < 2; k++) begin
          int half = k ^ first_half;
          ops[half] = slices_write(shadow, slice, word, half, slices_data(shadow, slice, word, half),
                                   slices_strobe(first));
        end
        slices_pending_slice.push_back(slice);
        slices_pending_word.push_back(word);
        slices_pending_low.push_back(ops[0]);
        slices_pending_high.push_back(ops[1]);
        if ($urandom_range(2, 0) == 0) slices_read_word(shadow ^ 1, slice, word, $urandom_range(1, 0));
        if ($urandom_range(9, 0) == 0)
          void'(slices_write(shadow ^ 1, slice, word, $urandom_range(1, 0), $urandom, 4'($urandom_range(15, 1))));
        slices_read_back(0);
        slices_throttle(12);
      end
    end
    slices_read_back(1);
    slices_sweeps++;
    slices_distinct();
  endtask

  // Back-to-back reads of the given banks, slice after slice within each word index
  task automatic slices_burst(int banks[$]);
    int words[$];
    for (int w = 0; w < 16; w++) words.push_back(w);
    words.shuffle();
    valid_percent = 100;
    foreach (words[i]) begin
      int order[$];
      for (int s = 0; s < 40; s++) if (word_mapped(s, words[i])) order.push_back(s);
      order.shuffle();
      ready_percent = i % 3 == 0 ? 100 : $urandom_range(80, 20);
      foreach (order[j])
        for (int half = 0; half < 2; half++)
          foreach (banks[b]) begin
            slices_read_word(banks[b], order[j], words[i], half);
            slices_throttle(16);
          end
    end
  endtask

  // Lone reads of the active bank with READY high, to see how long a capture takes
  task automatic slices_capture_latency(int count, output int shortest, output int longest);
    shortest = 1 << 30;
    longest = 0;
    ready_percent = 100;
    for (int i = 0; i < count; i++) begin
      int slice;
      int word;
      int half = $urandom_range(1, 0);
      sae_axi_op op;
      drain_axi();
      wait_cycles($urandom_range(9, 0));
      slices_random_word(1, slice, word);
      slices_read_word(sae_dpi_info(INFO_ACTIVE_BANK), slice, word, half);
      op = slices_reads[$];
      wait_op(op);
      if (op.answered - op.accepted < shortest) shortest = op.answered - op.accepted;
      if (op.answered - op.accepted > longest) longest = op.answered - op.accepted;
    end
    ready_percent = 60;
  endtask

  // Every mapped half of the active bank in encoder mode, so from the array's own read,
  // with four reads in flight and other children's answers between them
  task automatic slices_capture(int occupancy);
    int active = sae_dpi_info(INFO_ACTIVE_BANK);
    int words[$];
    int posted = 0;
    lanes.pattern.occupancy = occupancy;
    wait_crossings(3);
    slices_capture_bank = active;
    for (int w = 0; w < 16; w++) words.push_back(w);
    words.shuffle();
    valid_percent = 100;
    foreach (words[i]) begin
      int order[$];
      for (int s = 0; s < 40; s++) if (word_mapped(s, words[i])) order.push_back(s);
      order.shuffle();
      foreach (order[j]) begin
        int halves[$] = '{0, 1};
        halves.shuffle();
        foreach (halves[k]) begin
          int slice;
          int word;
          if (posted % 48 == 0) ready_percent = posted % 96 == 0 ? 100 : $urandom_range(40, 10);
          slices_read_word(active, order[j], words[i], halves[k]);
          slices_captures++;
          posted++;
          case ($urandom_range(9, 0))
            0: begin
              slices_random_word(1, slice, word);
              slices_read_word(active ^ 1, slice, word, $urandom_range(1, 0));
            end
            1: slices_read(32'h0020, 2'b00, slices_scratch);
            2: begin
              slices_random_word(0, slice, word);
              slices_read(bank_addr($urandom_range(1, 0), slice, word, $urandom_range(1, 0)), 2'b11, 32'h0);
            end
            3: begin
              slices_random_word(1, slice, word);
              void'(slices_write(active, slice, word, $urandom_range(1, 0), $urandom, 4'($urandom_range(15, 0))));
            end
            default: ;
          endcase
          slices_throttle(16);
        end
      end
    end
    slices_capture_bank = -1;
  endtask

  // Every answer of the phase against the specification, and how the accesses met
  task automatic slices_settle(string phase);
    int reads = slices_reads.size();

    // reads and writes finish in their own orders, so every one is waited for
    foreach (slices_reads[i]) wait_op(slices_reads[i]);
    foreach (slices_writes[i]) wait_op(slices_writes[i]);
    drain_axi();
    valid_percent = 60;
    ready_percent = 60;
    foreach (slices_reads[i]) begin
      sae_axi_op op = slices_reads[i];
      sae_checks::check(op.resp == slices_read_resp[i] && op.rdata == slices_read_data[i],
                        $sformatf("%s: read %h answered %0d %h, expected %0d %h (taken %0d, answered %0d)", phase,
                                  op.addr, op.resp, op.rdata, slices_read_resp[i], slices_read_data[i], op.accepted,
                                  op.answered));
      slices_checked++;
      if (i > 0 && slices_is_bank(op.addr) && slices_is_bank(slices_reads[i-1].addr) &&
          op.accepted == slices_reads[i-1].accepted + 1 && op.addr[15:7] != slices_reads[i-1].addr[15:7])
        slices_back_to_back++;

      // a write to another slice of the same word index and bank in flight at the AR handshake
      if (slices_is_bank(op.addr))
        foreach (slices_writes[j]) begin
          sae_axi_op wr = slices_writes[j];
          if (slices_bank_of(wr.addr) == slices_bank_of(op.addr) && slices_word_of(wr.addr) == slices_word_of(op.addr) &&
              slices_slice_of(wr.addr) != slices_slice_of(op.addr) && wr.paired <= op.accepted &&
              op.accepted <= wr.answered) begin
            slices_overlapped++;
            break;
          end
        end
    end
    foreach (slices_writes[i]) begin
      sae_checks::check(slices_writes[i].resp == slices_write_resp[i],
                        $sformatf("%s: write %h data %h strb %h answered %0d, expected %0d", phase,
                                  slices_writes[i].addr, slices_writes[i].data, slices_writes[i].strb,
                                  slices_writes[i].resp, slices_write_resp[i]));
      slices_checked++;
    end
    $display("weights_slices %s: %0d reads and %0d writes checked", phase, reads, slices_writes.size());
    slices_reads.delete();
    slices_read_resp.delete();
    slices_read_data.delete();
    slices_writes.delete();
    slices_write_resp.delete();
  endtask

  // Swap at the next orbit wrap, with the lanes restarted just before it
  task automatic slices_swap();
    int shadow = sae_dpi_info(INFO_ACTIVE_BANK) ^ 1;
    logic [31:0] status;
    drain_axi();
    write_reg(32'h0018, 32'h1);
    restart_lanes();
    wait_swap();
    read_reg(32'h2000, status);
    sae_checks::check(status == (32'h8 | 32'(shadow)),
                      $sformatf("weight store STATUS %h after the swap to bank %0d", status, shadow));
  endtask

  task automatic test_weights_slices();
    int shortest;
    int longest;
    int banks[$];
    logic [31:0] value;

    // bank 0 as the init left it, bank 1 as the bring-up loaded it
    bring_up(20);
    for (int s = 0; s < 40; s++)
      for (int w = 0; w < 16; w++) begin
        slices_word[0][s][w] = '0;
        slices_word[1][s][w] = image[1][s][w];
      end
    slices_scratch = $urandom;
    write_reg(32'h0020, slices_scratch);

    // encoder mode, shadow bank 0 on the maintenance path
    slices_sweep(1);
    slices_settle("encoder mode, first sweep of bank 0");
    slices_sweep(0);
    slices_settle("encoder mode, second sweep of bank 0");
    banks = '{0};
    slices_burst(banks);
    slices_settle("encoder mode, back-to-back reads of bank 0");

    // bank 0 active, read from the array
    slices_swap();
    slices_capture_latency(24, shortest, longest);
    slices_settle("lone captures");
    $display("weights_slices: lone captures answered %0d to %0d cycles after their AR handshake", shortest,
             longest);
    slices_capture(5);
    slices_settle("captures at 5% occupancy");
    slices_capture(100);
    slices_settle("captures at 100% occupancy");

    // bypass modes, both banks on the maintenance path
    config_write(32'h0008, 32'h1);
    wait_crossings(IDLE_DRAIN);
    slices_sweep(1);
    slices_settle("zero suppression, first sweep of bank 1");
    slices_swap();
    config_write(32'h0008, 32'h2);
    wait_crossings(3);
    slices_sweep(0);
    slices_settle("top-12, third sweep of bank 0");
    banks = '{0, 1};
    slices_burst(banks);
    slices_settle("top-12, back-to-back reads of both banks");

    // bank 1 active with the values written before the second swap
    config_write(32'h0008, 32'h0);
    lanes.pattern.occupancy = 30;
    wait_crossings(3);
    slices_capture(30);
    slices_settle("captures at 30% occupancy");

    // nothing was corrected or detected
    for (int a = 'h2008; a <= 'h2014; a += 4) begin
      read_reg(32'(a), value);
      sae_checks::check(value == 32'h0, $sformatf("weight store counter %h reads %0d without any upset", a, value));
    end

    $display("weights_slices: %0d answers checked, %0d sweeps, %0d captures, %0d cycles with four reads in flight",
             slices_checked, slices_sweeps, slices_captures, slices_full_cycles);
    $display("weights_slices: %0d cycles with four captures in flight", slices_capture_full);
    $display("weights_slices: %0d bank reads taken in the cycle after one of another slice, %0d taken while a write of another slice of their word index was in flight",
             slices_back_to_back, slices_overlapped);
    sae_checks::check(slices_full_cycles > 0, "never four reads in flight");
    sae_checks::check(slices_capture_full > 0, "never four captures in flight");
    sae_checks::check(slices_back_to_back > 0, "no back-to-back bank reads of different slices");
    sae_checks::check(slices_overlapped > 0, "no read met a write of another slice of its word index");
    read_counters();
  endtask
