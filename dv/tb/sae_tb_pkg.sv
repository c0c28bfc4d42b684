// Top-level testbench classes and the reference model imports
package sae_tb_pkg;

  import "DPI-C" function void sae_dpi_init(input int channels, input int latent);
  import "DPI-C" function void sae_dpi_reset();
  import "DPI-C" function void sae_dpi_cycle(
    input  int lane_data[8],
    input  int lane_valid,
    input  int fc_valid,
    input  int fc_cmd,
    output int out_data[4],
    output int out_valid,
    output int out_sof,
    output int out_eof,
    output int trig_valid,
    output int trig_bits,
    output int trig_bx
  );
  import "DPI-C" function int sae_dpi_write(input int addr, input int data, input int strb);
  import "DPI-C" function int sae_dpi_write_forced(input int addr, input int data, input int strb);
  import "DPI-C" function int sae_dpi_read(input int addr, output int data, output int mask);
  import "DPI-C" function int sae_dpi_info(input int key);
  import "DPI-C" function int sae_dpi_bank_flip(input int bank, input int slice, input int word,
                                                input int bit_index);
  import "DPI-C" function int sae_dpi_crc16_word(input int crc, input int word);

  localparam int INFO_CYCLE = 0;
  localparam int INFO_ALIGNED = 1;
  localparam int INFO_LAST_CUTOFF = 2;
  localparam int INFO_ACTIVE_BANK = 3;
  localparam int INFO_SWAP_PENDING = 4;
  localparam int INFO_LAST_MOVE = 5;
  localparam int INFO_PHASE = 6;
  localparam int INFO_BX = 7;
  localparam int INFO_LOCKED = 8;
  localparam int INFO_FRAMES = 9;
  localparam int INFO_ALIGN_BUSY = 10;
  localparam int INFO_LAST_READOUT = 11;
  localparam int INFO_RELEASE = 12;

  localparam int ORBIT_LEN = 3564;

  // Lane CRC, kept apart from the design package so that a wrong CRC there cannot agree with itself
  function automatic logic [15:0] crc16_word(logic [15:0] crc, logic [15:0] word);
    for (int i = 15; i >= 0; i--) begin
      logic feedback = crc[15] ^ word[i];
      crc = {crc[14:0], 1'b0};
      if (feedback) crc = crc ^ 16'h1021;
    end
    return crc;
  endfunction

  // Check counters shared by every part of the testbench
  class sae_checks;
    static int passed;
    static int failed;
    static int reported;

    static function void check(bit ok, string what);
      if (ok) begin
        passed++;
      end else begin
        failed++;
        if (reported < 40) $display("[%0t] FAIL %s", $time, what);
        reported++;
      end
    endfunction
  endclass

  // Shower, noise and pile-up energies of one crossing
  class sae_pattern;
    int unsigned occupancy;  // percent of channels hit
    int unsigned kind;       // 0 noise, 1 shower, 2 pile-up, 3 saturating, 4 mixed
    int unsigned scale;

    function new();
      occupancy = 30;
      kind = 4;
      scale = 4000;
    endfunction

    function void fill(output logic [15:0] energy[64]);
      int unsigned pick;
      int unsigned center;
      pick = (kind == 4) ? $urandom_range(2, 0) : kind;
      for (int ch = 0; ch < 64; ch++) energy[ch] = 16'(($urandom_range(99, 0) < occupancy) ? $urandom_range(60, 0) : 0);
      case (pick)
        1: begin
          // shower: a peak with falling neighbours
          center = $urandom_range(63, 0);
          for (int ch = 0; ch < 64; ch++) begin
            int unsigned distance;
            distance = (ch > int'(center)) ? ch - center : center - ch;
            if (distance < 8 && $urandom_range(99, 0) < occupancy + 40)
              energy[ch] = 16'((scale * 4) >> (distance * 2)) + 16'($urandom_range(200, 0));
          end
        end
        2: begin
          // pile-up: several small deposits
          for (int ch = 0; ch < 64; ch++)
            if ($urandom_range(99, 0) < occupancy) energy[ch] = energy[ch] + 16'($urandom_range(scale, 0));
        end
        3: begin
          for (int ch = 0; ch < 64; ch++) energy[ch] = 16'hFFFF;
        end
        default: ;
      endcase
    endfunction
  endclass

  // One crossing as the senders transmit it
  class sae_crossing;
    int unsigned bx;
    logic [15:0] energy[64];
    bit crc_error[8];
    bit lost[8];
    int lost_word[8];
  endclass

  // Input lanes: one sender clock, a delay per lane, slips and errors
  class sae_lanes;
    int lanes;
    int start_cycle;
    int unsigned first_bx;
    int delay[8];
    bit active;
    int crc_error_percent;
    int lost_percent;
    bit [7:0] error_lanes;
    bit idle_garbage;
    sae_pattern pattern;
    sae_crossing sent[int];

    function new(int lanes);
      this.lanes = lanes;
      pattern = new();
      active = 0;
      first_bx = 3400;
      for (int l = 0; l < 8; l++) delay[l] = 0;
    endfunction

    function sae_crossing crossing(int index);
      sae_crossing x;
      if (sent.exists(index)) return sent[index];
      x = new();
      x.bx = (first_bx + index) % ORBIT_LEN;
      pattern.fill(x.energy);
      for (int l = 0; l < 8; l++) begin
        x.crc_error[l] = error_lanes[l] && $urandom_range(999, 0) < crc_error_percent * 10;
        x.lost[l] = error_lanes[l] && $urandom_range(999, 0) < lost_percent * 10;
        x.lost_word[l] = $urandom_range(8, 1);
      end
      sent[index] = x;
      if (sent.exists(index - 40)) sent.delete(index - 40);
      return x;
    endfunction

    // Word of lane l in the given cycle, with its valid bit and word index
    function void word(int l, int cycle, output logic [15:0] data, output bit valid, output int index,
                       output int unsigned bx);
      int sent;
      int k;
      sae_crossing x;
      logic [15:0] crc;
      sent = cycle - delay[l] - start_cycle;
      data = 16'h0;
      valid = 1'b0;
      index = -1;
      bx = 0;
      if (!active || sent < 0) begin
        if (idle_garbage) begin
          data = 16'($urandom);
          valid = 1'b1;
        end
        return;
      end
      k = sent / 10;
      index = sent % 10;
      x = crossing(k);
      bx = x.bx;
      valid = 1'b1;
      if (index == 0) data = {4'hA, 12'(x.bx)};
      else if (index <= 8) data = x.energy[8 * l + index - 1];
      else begin
        crc = 16'hFFFF;
        crc = crc16_word(crc, {4'hA, 12'(x.bx)});
        for (int i = 0; i < 8; i++) crc = crc16_word(crc, x.energy[8 * l + i]);
        data = x.crc_error[l] ? crc ^ 16'h0100 : crc;
      end
      if (x.lost[l] && index == x.lost_word[l]) valid = 1'b0;
    endfunction
  endclass

  // AXI4-Lite operation and its outcome
  class sae_axi_op;
    bit          write;
    logic [31:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
    logic [1:0]  resp;
    logic [31:0] rdata;
    bit          done;
    bit          aw_done;
    bit          w_done;
    bit          seen;
    int          posted;
    int          accepted = -1;
    int          paired = -1;    // later of the AW and W handshakes
    int          answered = -1;  // B or R handshake
    int          pass = -1;      // pass cycle, as the model's tracker gives it
    bit          check;     // compare against the model
    bit          lenient;   // either OKAY or SLVERR, model follows the design
    int          exp_resp;
    int          exp_data;
    int          exp_mask;

    function new(bit write, logic [31:0] addr, logic [31:0] data, logic [3:0] strb);
      this.write = write;
      this.addr = addr;
      this.data = data;
      this.strb = strb;
      check = 1;
    endfunction
  endclass

endpackage
