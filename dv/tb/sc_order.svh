// Responses in acceptance order across children of different speed

  typedef struct {
    bit          write;
    logic [31:0] addr;
    logic [31:0] data;
    int          resp;
    logic [31:0] rdata;
  } sc_access_t;

  // Reads see values written before the stream starts, and writes go to other words, so
  // every expected answer is fixed whatever the pass cycles
  task automatic test_sc_order();
    logic [31:0] known[logic [31:0]];
    logic [31:0] readable[$];
    logic [31:0] spare_words[$];
    logic [31:0] spare_channels[$];
    sc_access_t plan[$];
    sae_axi_op ops[$];
    int accesses;
    int mismatches = 0;
    if (!$value$plusargs("accesses=%d", accesses)) accesses = 3000;
    reset_design(3);
    lanes.active = 0;
    random_prot = 1;
    wait_cycles(20);

    // distinct values in half the shadow bank and half the pedestals
    for (int slice = 0; slice < 40; slice++)
      for (int word = 0; word < 16; word++)
        for (int half = 0; half < 2; half++) begin
          logic [31:0] addr = bank_addr(1, slice, word, half);
          if (!sc_bank_word_mapped(slice, word)) continue;
          if ((slice + word) % 2 == 0) begin
            known[addr] = {8'(slice), 4'(word), 4'(half), 16'($urandom)};
            void'(post(1, addr, known[addr]));
            readable.push_back(addr);
          end else begin
            spare_words.push_back(addr);
          end
          if (outstanding.size() > 16) drain_axi();
        end
    for (int ch = 0; ch < int'(CHANNELS); ch++) begin
      logic [31:0] addr = 32'h1400 + 32'(4 * ch);
      if (ch % 2 == 0) begin
        known[addr] = 32'h8000 | 32'(ch << 8) | 32'($urandom_range(255, 0));
        void'(post(1, addr, known[addr]));
        readable.push_back(addr);
      end else begin
        spare_channels.push_back(addr);
      end
    end
    drain_axi();
    known[32'h0000] = 32'h5341_4531;
    readable.push_back(32'h0000);
    for (int i = 0; i < 8; i++) begin
      known[bank_addr(0, 32 + i, 0, i % 2)] = 32'h0;
      readable.push_back(bank_addr(0, 32 + i, 0, i % 2));
    end

    // the stream: slow bank accesses, fast register accesses and DECERR in random order
    for (int i = 0; i < accesses; i++) begin
      sc_access_t access;
      access.write = 1'($urandom_range(1, 0));
      access.data = $urandom;
      access.rdata = '0;
      case ($urandom_range(5, 0))
        0, 1: access.addr = access.write ? spare_words[$urandom_range(spare_words.size() - 1, 0)] :
                                           readable[$urandom_range(readable.size() - 1, 0)];
        2: access.addr = access.write ? spare_channels[$urandom_range(spare_channels.size() - 1, 0)] :
                                        readable[$urandom_range(readable.size() - 1, 0)];
        3: access.addr = bank_addr($urandom_range(1, 0), $urandom_range(39, 0), $urandom_range(15, 10), 0);
        4: access.addr = 32'h2400 + 32'(4 * $urandom_range('h16FF, 0)) + 32'($urandom_range(1, 0));
        default: access.addr = access.write ? bank_addr(0, $urandom_range(31, 0), 0, $urandom_range(1, 0)) :
                                              32'h0000;
      endcase
      if (access.write) begin
        int resp;
        logic [31:0] mask;
        sc_reset_value(access.addr, resp, access.rdata, mask);
        access.resp = resp == 3 ? 3 : (access.addr >= 32'h8000 && access.addr < 32'hA000 ? 2 : 0);
      end else if (known.exists(access.addr)) begin
        access.resp = 0;
        access.rdata = known[access.addr];
      end else begin
        access.resp = 3;
      end
      plan.push_back(access);
    end

    foreach (plan[i]) begin
      if ($urandom_range(199, 0) == 0) begin
        valid_percent = $urandom_range(100, 30);
        ready_percent = $urandom_range(100, 10);
      end
      while (outstanding.size() > 12) begin
        wait_cycles(1);
        while (outstanding.size() > 0 && outstanding[0].done) void'(outstanding.pop_front());
      end
      ops.push_back(post(plan[i].write, plan[i].addr, plan[i].data, plan[i].write ? 4'($urandom) : 4'hF));
    end
    foreach (ops[i]) wait_op(ops[i]);
    foreach (ops[i]) begin
      bit ok = int'(ops[i].resp) == plan[i].resp && (plan[i].write || ops[i].rdata == plan[i].rdata);
      if (!ok) mismatches++;
      sae_checks::check(ok, $sformatf("%s %0d of the stream, %h: resp %0d data %h, expected %0d %h",
                                      plan[i].write ? "write" : "read", i, plan[i].addr, ops[i].resp, ops[i].rdata,
                                      plan[i].resp, plan[i].rdata));
    end
    $display("sc_order: %0d accesses, %0d answered out of place", accesses, mismatches);
    valid_percent = 60;
    ready_percent = 60;
  endtask
