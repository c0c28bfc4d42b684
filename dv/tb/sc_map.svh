// Register map, reset values and DECERR across the whole address space

  // Mapped words of a bank, from the weight store section
  function automatic bit sc_bank_word_mapped(int slice, int word);
    int first;
    if (slice < 32) begin
      first = 8 * ((slice % 4) % 2);
      if (word < int'(CHANNELS) / 8) return 1;
      return (word == 8 || word == 9) && first < int'(LATENT);
    end
    if (slice < 40) begin
      if (word < 4) return 1;
      return (word == 4 || word == 5) && 8 * (word - 4) + slice - 32 < int'(LATENT);
    end
    return 0;
  endfunction

  // Response and read data of every address in the reset state with idle lanes. Bits outside
  // mask are not predicted: the accumulator width of BUILD, BX, ORBIT and the timing phase.
  function automatic void sc_reset_value(logic [31:0] addr, output int resp, output logic [31:0] data,
                                         output logic [31:0] mask);
    logic [15:0] offset = addr[15:0];
    logic [9:0] inner = addr[9:0];
    resp = 0;
    data = '0;
    mask = '1;
    if (addr[31:16] != '0 || addr[1:0] != 2'b00) begin
      resp = 3;
      return;
    end

    // weight banks
    if (offset >= 16'h8000 && offset < 16'hC000) begin
      int bank_offset = int'(offset) - (offset >= 16'hA000 ? 'hA000 : 'h8000);
      if (!sc_bank_word_mapped(bank_offset / 'h80, (bank_offset % 'h80) / 8)) resp = 3;
      return;
    end

    case (offset & 16'hFC00)
      16'h0000: begin
        case (inner)
          10'h000: data = 32'h5341_4531;
          10'h004: begin
            data = {8'd1, 8'd0, 8'(LATENT), 8'(CHANNELS)};
            mask = 32'hFF00_FFFF;
          end
          10'h008, 10'h018, 10'h020: ;
          10'h00C: data = 2;
          10'h010: data = 32'((1 << N_LANES) - 1);
          10'h014: data = 32'h1F;
          10'h01C: data = 32'h1;
          default: resp = 3;
        endcase
      end
      16'h0400: if (inner >= 10'(4 * 13)) resp = 3;
      16'h0800: begin
        case (inner)
          10'h000, 10'h004: mask = '0;
          10'h008: mask = 32'hFFFF_FFF0;
          10'h00C, 10'h010, 10'h014: ;
          default: resp = 3;
        endcase
      end
      16'h1000: begin
        if (inner == 10'h000 || inner == 10'h004) data = 4;
        else if (inner == 10'h008) data = 0;
        else if (inner < 10'h100 || (int'(inner) - 'h100) / 'h20 >= int'(N_LANES) ||
                 (int'(inner) - 'h100) % 'h20 > 'h10)
          resp = 3;
      end
      16'h1400: begin
        if (inner < 10'h100) begin
          if (int'(inner) / 4 >= int'(CHANNELS)) resp = 3;
        end else if (inner < 10'h200) begin
          if ((int'(inner) - 'h100) / 4 >= int'(CHANNELS)) resp = 3;
          else data = 256;
        end else if (inner != 10'h200) begin
          resp = 3;
        end
      end
      16'h1800: begin
        case (inner)
          10'h000, 10'h004: data = 32'hF_FFFF;
          10'h008: data = 1;
          10'h00C, 10'h010, 10'h014: ;
          default: resp = 3;
        endcase
      end
      16'h2000: begin
        case (inner)
          10'h000: data = 32'h8;
          10'h004: data = 2;
          10'h008, 10'h00C, 10'h010, 10'h014: ;
          default: resp = 3;
        endcase
      end
      default: resp = 3;
    endcase
  endfunction

  function automatic bit sc_read_only(logic [31:0] addr);
    logic [9:0] inner = addr[9:0];
    case (addr[15:10])
      6'h00: return inner inside {10'h000, 10'h004, 10'h01C};
      6'h02: return inner inside {10'h000, 10'h004, 10'h008};
      6'h04: return inner == 10'h008 || (inner >= 10'h100 && (inner[4:0] == 5'h00 || inner[4:0] == 5'h10));
      6'h08: return inner == 10'h000;
      default: return 0;
    endcase
  endfunction

  int sc_checked;

  // Reads a list of addresses and checks each answer against the reset table
  task automatic sc_read_reset(logic [31:0] addresses[$], string what);
    sae_axi_op ops[$];
    foreach (addresses[i]) begin
      while (outstanding.size() > 16) begin
        wait_cycles(1);
        while (outstanding.size() > 0 && outstanding[0].done) void'(outstanding.pop_front());
      end
      ops.push_back(post(0, addresses[i]));
    end
    drain_axi();
    foreach (ops[i]) begin
      int resp;
      logic [31:0] data;
      logic [31:0] mask;
      sc_reset_value(ops[i].addr, resp, data, mask);
      sae_checks::check(int'(ops[i].resp) == resp && ((ops[i].rdata ^ data) & mask) == '0,
                        $sformatf("%s: read %h gave resp %0d data %h, spec resp %0d data %h mask %h", what,
                                  ops[i].addr, ops[i].resp, ops[i].rdata, resp, data, mask));
      sc_checked++;
    end
  endtask

  task automatic sc_write_expect(logic [31:0] addresses[$], string what);
    sae_axi_op ops[$];
    foreach (addresses[i]) begin
      while (outstanding.size() > 16) begin
        wait_cycles(1);
        while (outstanding.size() > 0 && outstanding[0].done) void'(outstanding.pop_front());
      end
      ops.push_back(post(1, addresses[i], $urandom_range(1, 0) != 0 ? 32'hFFFF_FFFF : $urandom,
                         4'($urandom_range(15, 1))));
    end
    drain_axi();
    foreach (ops[i]) begin
      int resp;
      logic [31:0] data;
      logic [31:0] mask;
      sc_reset_value(ops[i].addr, resp, data, mask);
      if (resp == 0) resp = sc_read_only(ops[i].addr) ? 2 : 0;
      sae_checks::check(int'(ops[i].resp) == resp, $sformatf("%s: write %h data %h strb %h gave resp %0d, spec %0d",
                                                         what, ops[i].addr, ops[i].data, ops[i].strb,
                                                         ops[i].resp, resp));
      sc_checked++;
    end
  endtask

  // Byte strobes on RW registers, against a merge kept here
  task automatic sc_strobes();
    logic [31:0] field_mask[logic [31:0]];
    logic [31:0] shadow[logic [31:0]];
    field_mask[32'h0020] = '1;
    field_mask[32'h1000] = 32'hF;
    field_mask[32'h1004] = 32'hF;
    field_mask[32'h1400 + 32'(4 * $urandom_range(CHANNELS - 1, 0))] = 32'hFFFF;
    field_mask[32'h1500 + 32'(4 * $urandom_range(CHANNELS - 1, 0))] = 32'hFFF;
    field_mask[32'h1600] = 32'hF;
    field_mask[32'h1814] = 32'hFFFF;
    field_mask[32'h2004] = 32'hFFFF;
    foreach (field_mask[addr]) begin
      int resp;
      logic [31:0] mask;
      sc_reset_value(addr, resp, shadow[addr], mask);
    end
    for (int round = 0; round < 48; round++)
      foreach (field_mask[addr]) begin
        logic [31:0] data = $urandom;
        logic [3:0] strb = 4'(round % 16);
        logic [31:0] bytes = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
        logic [31:0] value;
        write_reg(addr, data, strb);
        shadow[addr] = ((shadow[addr] & ~bytes) | (data & bytes)) & field_mask[addr];
        read_reg(addr, value);
        sae_checks::check(value == shadow[addr], $sformatf("strobes %b: %h reads %h after writing %h, spec %h",
                                                           strb, addr, value, data, shadow[addr]));
        sc_checked++;
      end

    // LANE_EN bits at or above the lane count read 0
    begin
      logic [31:0] value;
      write_reg(32'h0010, 32'hFFFF_FFFF);
      read_reg(32'h0010, value);
      sae_checks::check(value == 32'((1 << N_LANES) - 1), $sformatf("LANE_EN reads %h after writing all ones", value));
      write_reg(32'h0010, 32'h0, 4'h1);
      read_reg(32'h0010, value);
      sae_checks::check(value == 32'h0, $sformatf("LANE_EN reads %h after clearing byte 0", value));
      write_reg(32'h0010, 32'hFF);
      sc_checked += 2;
    end

    // MODE and OUT_LANES refuse values outside their range only where the strobes write them
    begin
      sae_axi_op op;
      logic [31:0] value;
      int cases[6][3] = '{'{'h008, 3, 'hF}, '{'h008, 3, 'hE}, '{'h00C, 1, 'hF}, '{'h00C, 7, 'h1},
                          '{'h00C, 5, 'hE}, '{'h00C, 0, 'hF}};
      foreach (cases[i]) begin
        op = post(1, 32'(cases[i][0]), 32'(cases[i][1]), 4'(cases[i][2]));
        wait_op(op);
        sae_checks::check(op.resp == (cases[i][2] == 'hE ? 2'b00 : 2'b10),
                          $sformatf("write %h data %0d strb %h: resp %0d", op.addr, op.data, op.strb, op.resp));
        read_reg(32'(cases[i][0]), value);
        sae_checks::check(value == (cases[i][0] == 'h008 ? 0 : 2),
                          $sformatf("%h reads %h after a refused write", cases[i][0], value));
        sc_checked += 2;
      end
    end
  endtask

  task automatic test_sc_map();
    logic [31:0] every[$];
    logic [31:0] registers[$];
    logic [31:0] aliases[$];
    logic [31:0] holes[$];
    reset_design(3);
    lanes.active = 0;
    random_prot = 1;
    lanes.idle_garbage = 0;
    valid_percent = 70;
    ready_percent = 50;
    wait_cycles(20);

    // every word address of the low 64 KB
    for (int a = 0; a < 'h10000; a += 4) begin
      int resp;
      logic [31:0] data;
      logic [31:0] mask;
      every.push_back(32'(a));
      sc_reset_value(32'(a), resp, data, mask);
      if (resp == 3) holes.push_back(32'(a));
      else if (a < 'h8000 || $urandom_range(15, 0) == 0) registers.push_back(32'(a));
    end
    sc_read_reset(every, "reset sweep");

    // byte addresses and upper address bits
    foreach (registers[i]) begin
      for (int low = 1; low < 4; low++) aliases.push_back(registers[i] + 32'(low));
      aliases.push_back(registers[i] | (32'h1 << $urandom_range(31, 16)));
      aliases.push_back(registers[i] | ($urandom & 32'hFFFF_0000) | 32'h0001_0000);
    end
    sc_read_reset(aliases, "aliases");

    // no write outside the map, and none to a read-only register, changes anything
    sc_write_expect(aliases, "aliases");
    sc_write_expect(holes, "holes");
    begin
      logic [31:0] read_only[$];
      foreach (registers[i]) if (sc_read_only(registers[i])) read_only.push_back(registers[i]);
      sc_write_expect(read_only, "read-only");
    end
    wait_cycles(20);
    sc_read_reset(every, "sweep after the refused writes");

    sc_strobes();
    $display("sc_map: %0d answers checked against the register map, %0d holes, %0d aliases", sc_checked,
             holes.size(), aliases.size());
  endtask
