// Reference models of the timing unit, the trigger and the global registers
package tb_control_models;
  import sae_pkg::sae_cfg_t;
  import sae_pkg::csr_addr_t;
  import sae_pkg::sae_resp_e;
  import sae_pkg::RESP_OKAY;
  import sae_pkg::RESP_SLVERR;
  import sae_pkg::RESP_DECERR;

  // Schedule and latency
  localparam int unsigned PERIOD    = 10;
  localparam int unsigned ORBIT_LEN = 3564;
  localparam int unsigned LATENCY   = 62;

  // Register map
  localparam int unsigned UPSET_UNITS = 13;
  localparam int unsigned ACCUMULATOR_WIDTH = 24;  // BUILD field, from the requirements

  // Fast command codes
  localparam logic [1:0] CMD_ORBIT_ZERO = 2'd0;
  localparam logic [1:0] CMD_RESYNC     = 2'd1;
  localparam logic [1:0] CMD_LINK_RESET = 2'd2;
  localparam logic [1:0] CMD_BANK_SWAP  = 2'd3;

  // MODE values
  localparam logic [1:0] ENCODER_MODE          = 2'd0;
  localparam logic [1:0] ZERO_SUPPRESSION_MODE = 2'd1;
  localparam logic [1:0] TOP12_MODE            = 2'd2;

  localparam longint unsigned COUNT_MAX = 64'hFFFF_FFFF;

  function automatic longint unsigned saturate_add(longint unsigned count, longint unsigned step);
    return (count + step > COUNT_MAX) ? COUNT_MAX : count + step;
  endfunction

  function automatic logic [31:0] merge_strobes(logic [31:0] current, logic [31:0] data,
                                                logic [3:0] strb);
    logic [31:0] merged;
    for (int b = 0; b < 4; b++) merged[8*b+:8] = strb[b] ? data[8*b+:8] : current[8*b+:8];
    return merged;
  endfunction

  // ---------------------------------------------------------------------------
  // Schedule, fast commands, moves and swaps
  // ---------------------------------------------------------------------------

  // The requested schedule is kept as an anchor: the cycle in which it is at
  // phase 0 of anchor_bx. Its position at any later cycle follows by division.
  class timing_model;
    int unsigned orbit_len;

    // Period state
    bit          run;
    int          phase;
    int          bx;
    int          seq;
    longint unsigned orbit;
    bit          counted;
    bit          realign;
    bit          short_period;

    // Requests waiting for the next period start
    bit          oz_cmd;
    bit          resync_cmd;
    bit          link_reset_cmd;
    bit          bank_swap_cmd;
    bit          request;
    longint      anchor;
    int          anchor_bx;

    bit          armed;
    bit          committed;
    bit          resync_out;
    bit          link_reset_out;

    // Counters with their pending steps, visible one step later
    longint unsigned oz_miss;
    longint unsigned aligns;
    longint unsigned skips;
    int          oz_miss_step;
    int          aligns_step;
    int          skips_step;

    // Swap decisions of the current cycle
    bit          cutoff;
    bit          go;

    function new(int unsigned orbit_len);
      this.orbit_len = orbit_len;
      reset();
    endfunction

    function void reset();
      run = 1; phase = 0; bx = 0; seq = 0; orbit = 0; counted = 1; realign = 0;
      short_period = 0;
      oz_cmd = 0; resync_cmd = 0; link_reset_cmd = 0; bank_swap_cmd = 0; request = 0;
      anchor = 0; anchor_bx = 0;
      armed = 0; committed = 0; resync_out = 0; link_reset_out = 0;
      oz_miss = 0; aligns = 0; skips = 0;
      oz_miss_step = 0; aligns_step = 0; skips_step = 0;
      cutoff = 0; go = 0;
    endfunction

    function int requested_phase(longint cycle);
      return int'((cycle - anchor) % PERIOD);
    endfunction

    function int requested_bx(longint cycle);
      return int'((longint'(anchor_bx) + (cycle - anchor) / PERIOD) % orbit_len);
    endfunction

    function bit last();
      return run && phase == PERIOD - 1 && !short_period;
    endfunction

    // Outputs that depend on this cycle's inputs
    function void decide(longint now, bit fc_valid, logic [1:0] fc_cmd, bit align_req,
                         int align_bx, int align_phase);
      bit move_due;
      bit clear_cmd;
      if (align_req) begin
        request   = 1;
        anchor    = now - align_phase;
        anchor_bx = align_bx;
      end
      if (fc_valid) begin
        case (fc_cmd)
          CMD_ORBIT_ZERO: oz_cmd = 1;
          CMD_RESYNC:     resync_cmd = 1;
          CMD_LINK_RESET: link_reset_cmd = 1;
          default: bank_swap_cmd = 1;
        endcase
      end
      move_due = request && !(last() && requested_phase(now) == PERIOD - 1 &&
                              requested_bx(now) == bx);
      // An orbit-zero in the cutoff's period finds the counter at 0 and blocks
      // nothing, and a bank-swap command up to the cutoff joins its swap
      clear_cmd = resync_cmd || link_reset_cmd;
      cutoff = last() && bx == int'(orbit_len) - 1 && counted && (armed || bank_swap_cmd) &&
               !clear_cmd && !move_due;
      go = last() && committed;
    endfunction

    function void counter_clear(int index);
      case (index)
        0: begin oz_miss = 0; oz_miss_step = 0; end
        1: begin aligns = 0; aligns_step = 0; end
        default: begin skips = 0; skips_step = 0; end
      endcase
    endfunction

    function void apply_counter_steps();
      oz_miss = saturate_add(oz_miss, longint'(oz_miss_step));
      aligns  = saturate_add(aligns, longint'(aligns_step));
      skips   = saturate_add(skips, longint'(skips_step));
      oz_miss_step = 0; aligns_step = 0; skips_step = 0;
    endfunction

    // Advance to the next cycle, after decide()
    function void advance(longint now, bit swap_req);
      bit start;
      bit moved;
      int base;
      int next_counted;
      int distance;
      start = 0;
      moved = 0;
      resync_out = 0;
      link_reset_out = 0;

      if (run && phase < PERIOD - 1) begin
        phase++;
      end else if (request && !(last() && requested_phase(now) == PERIOD - 1 &&
                               requested_bx(now) == bx)) begin
        // Two-cycle short periods while the requested schedule is 0 to 4 crossings ahead
        distance = (requested_bx(now + 1) - (bx + 1) + 2 * int'(orbit_len)) % orbit_len;
        if (run && distance <= 4 && !(distance == 0 && requested_phase(now + 1) == 0)) begin
          bx = (bx + 1) % orbit_len;
          if (bx == 0) orbit = (orbit + 1) & COUNT_MAX;
          phase = PERIOD - 2;
          short_period = 1;
          counted = 0;
          realign = 0;
        end else if (requested_phase(now + 1) == 0) begin
          start = 1;
          moved = 1;
        end else begin
          run = 0;
        end
      end else begin
        start = 1;
      end

      if (go) committed = 0;
      if (cutoff) begin
        armed = 0;
        committed = 1;
      end
      if (swap_req) armed = 1;

      if (start) begin
        next_counted = (bx + 1) % orbit_len;
        base = moved ? requested_bx(now + 1) : next_counted;
        if (moved) begin
          aligns_step = 1;
          distance = (base - bx + int'(orbit_len)) % orbit_len;
          skips_step = (distance >= 2) ? distance - 1 : 0;
        end
        if (oz_cmd && base != 0) oz_miss_step = 1;
        realign = (moved && base != next_counted) || (oz_cmd && base != 0);
        counted = !moved && !oz_cmd;
        bx = oz_cmd ? 0 : base;
        if (resync_cmd || link_reset_cmd) orbit = 0;
        else if (bx == 0) orbit = (orbit + 1) & COUNT_MAX;
        resync_out = resync_cmd || link_reset_cmd;
        link_reset_out = link_reset_cmd;
        if (bank_swap_cmd && !cutoff) armed = 1;
        seq = (seq + 1) % 8;
        phase = 0;
        run = 1;
        short_period = 0;
        oz_cmd = 0; resync_cmd = 0; link_reset_cmd = 0; bank_swap_cmd = 0;
        request = 0;
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Trigger
  // ---------------------------------------------------------------------------

  typedef struct {
    longint      due;
    int          seq;
    logic [15:0][7:0] latent;
    int          score;
    bit          hi;
    bit          lo_pass;
    bit          lo;
    bit          ded;
  } result_t;

  class trigger_model;
    int unsigned n_latent;
    int          thr_hi;
    int          thr_lo;
    int          prescale;
    int          zs_thr;
    int          select_count;
    longint unsigned cnt_hi;
    longint unsigned cnt_lo;
    result_t     pending[$];

    function new(int unsigned n_latent);
      this.n_latent = n_latent;
      thr_hi = 'hFFFFF; thr_lo = 'hFFFFF; prescale = 1; zs_thr = 0;
      select_count = 0; cnt_hi = 0; cnt_lo = 0;
    endfunction

    // One layer-two beat carries the whole latent vector
    function void beat(longint now, int seq, logic [15:0][7:0] values, bit ded);
      result_t r;
      r.due = now + 3;
      r.seq = seq;
      r.score = 0;
      for (int k = 0; k < 16; k++) begin
        logic [7:0] v;
        v = (k < int'(n_latent)) ? values[k] : '0;
        r.latent[k] = v;
        r.score += int'($signed(v)) * int'($signed(v));
      end
      r.hi = r.score >= thr_hi;
      r.lo_pass = r.score >= thr_lo;
      r.lo = r.lo_pass && select_count == 0;
      select_count = (select_count + 1 >= prescale) ? 0 : select_count + 1;
      r.ded = ded;
      pending.push_back(r);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Global registers, upset counters and clock enables
  // ---------------------------------------------------------------------------

  class global_model;
    sae_cfg_t    cfg;
    int          mode;
    int          out_lanes;
    int          lane_en;
    int          clk_en;
    logic [31:0] scratch;
    longint unsigned upset_count[UPSET_UNITS];
    bit          swap_req_next;
    bit          swap_req;
    // Cycles since the mode left encoder and since it left bypass, -1 while in it
    longint      encoder_idle;
    longint      bypass_idle;

    function new(sae_cfg_t cfg);
      this.cfg = cfg;
      mode = 0; out_lanes = 2; lane_en = (1 << (cfg.n_channels / 8)) - 1; clk_en = 'h1F;
      scratch = 0;
      foreach (upset_count[u]) upset_count[u] = 0;
      swap_req_next = 0; swap_req = 0;
      encoder_idle = -1;
      bypass_idle = longint'(LATENCY) + 40;
    endfunction

    function int drain();
      return int'(LATENCY) + 40;
    endfunction

    // Expected enables of the current cycle, as {calib, deskew, encoder, trigger, bypass}
    function logic [4:0] enables();
      bit encoder_on;
      bit bypass_on;
      encoder_on = mode == 0 || encoder_idle < drain();
      bypass_on  = mode == 1 || mode == 2 || bypass_idle < drain();
      return {clk_en[0] == 1'b1, clk_en[1] == 1'b1, clk_en[2] && encoder_on,
              clk_en[3] && encoder_on, clk_en[4] && bypass_on};
    endfunction

    // Idle counts for the next cycle, with the mode of that cycle already set
    function void advance_idle();
      encoder_idle = (mode == 0) ? -1 : encoder_idle + 1;
      bypass_idle  = (mode == 1 || mode == 2) ? -1 : bypass_idle + 1;
    endfunction

    function void read(csr_addr_t addr, logic [3:0] status, output logic [31:0] data,
                       output sae_resp_e resp);
      data = '0;
      resp = RESP_OKAY;
      if (addr >= 16'h0400 && addr < 16'h0400 + 4 * UPSET_UNITS && addr[1:0] == 0) begin
        data = upset_count[(addr - 16'h0400) / 4][31:0];
        return;
      end
      case (addr)
        16'h000: data = 32'h5341_4531;
        16'h004: data = {8'd1, 8'(ACCUMULATOR_WIDTH), 8'(cfg.n_latent), 8'(cfg.n_channels)};
        16'h008: data = 32'(mode);
        16'h00C: data = 32'(out_lanes);
        16'h010: data = 32'(lane_en);
        16'h014: data = 32'(clk_en);
        16'h018: data = 0;
        16'h01C: data = 32'(status);
        16'h020: data = scratch;
        default: resp = RESP_DECERR;
      endcase
    endfunction

    function sae_resp_e write(csr_addr_t addr, logic [31:0] data, logic [3:0] strb);
      logic [31:0] merged;
      if (addr >= 16'h0400 && addr < 16'h0400 + 4 * UPSET_UNITS && addr[1:0] == 0) begin
        upset_count[(addr - 16'h0400) / 4] = 0;
        return RESP_OKAY;
      end
      case (addr)
        16'h000, 16'h004, 16'h01C: return RESP_SLVERR;
        16'h008: begin
          merged = merge_strobes(32'(mode), data, strb);
          if (merged[1:0] == 2'd3) return RESP_SLVERR;
          mode = int'(merged[1:0]);
        end
        16'h00C: begin
          merged = merge_strobes(32'(out_lanes), data, strb);
          if (merged[2:0] < 2 || merged[2:0] > 4) return RESP_SLVERR;
          out_lanes = int'(merged[2:0]);
        end
        16'h010: begin
          merged = merge_strobes(32'(lane_en), data, strb);
          lane_en = int'(merged[7:0]) & ((1 << (cfg.n_channels / 8)) - 1);
        end
        16'h014: clk_en = int'(merge_strobes(32'(clk_en), data, strb) & 32'h1F);
        16'h018: swap_req_next = strb[0] && data[0];
        16'h020: scratch = merge_strobes(scratch, data, strb);
        default: return RESP_DECERR;
      endcase
      return RESP_OKAY;
    endfunction
  endclass

endpackage
