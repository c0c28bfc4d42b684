// Unit test of the bypass formats and the output formatter
module tb_output;
  import sae_pkg::sae_cfg_t;
  import sae_pkg::sae_build;
  import sae_pkg::bx_t;
  import sae_pkg::seq_t;
  import sae_pkg::sae_mode_e;
  import sae_pkg::MODE_ENCODER;
  import sae_pkg::MODE_ZERO_SUP;
  import sae_pkg::MODE_TOP12;
  import sae_pkg::sae_sched_t;
  import sae_pkg::sae_xing_info_t;
  import sae_pkg::sae_enc_result_t;
  import sae_pkg::sae_energy_beat_t;
  import sae_pkg::sae_byp_result_t;
  import tb_output_model::*;

  localparam sae_cfg_t CFG = sae_build(CHANNELS, LATENT);
  localparam int unsigned N_BEATS = CFG.n_channels / 8;
  localparam int unsigned START = 12;
  localparam int unsigned INFO_DELAY = 12;
  localparam int unsigned BEAT_DELAY = 9;
  localparam int unsigned ENC_DELAY = 39;
  localparam int unsigned THR_TAKE = 1;
  localparam logic [15:0] THRESHOLD = 16'd1000;
  localparam int unsigned WATCHDOG = 200000;

  typedef struct {
    logic [OUTPUT_LANES-1:0][15:0] data;
    logic [OUTPUT_LANES-1:0]       valid;
    logic                       sof;
    logic                       eof;
    logic                       trig_valid;
    logic [1:0]                 trig_bits;
    bx_t                        trig_bx;
  } out_t;

  logic                                   clk;
  logic                                   rst_n;

  sae_sched_t                             sched;
  sae_xing_info_t                         xing_info;
  sae_enc_result_t                        enc_result;
  sae_energy_beat_t                       byp_beat;
  sae_byp_result_t                        byp_result;
  logic                                   clk_en;
  logic             [             15:0] zs_threshold;

  logic             [OUTPUT_LANES-1:0][15:0] out_data;
  logic             [OUTPUT_LANES-1:0]       out_valid;
  logic                                   out_sof;
  logic                                   out_eof;
  logic                                   trig_valid;
  logic             [          1:0]       trig_bits;
  bx_t                                    trig_bx;
  logic                                   byp_upset;
  logic                                   fmt_upset;

  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
    forever #1 clk = ~clk;
  end

  sae_bypass #(
      .CFG(CFG)
  ) u_bypass (
      .clk         (clk),
      .rst_n       (rst_n),
      .rst_tmr_n   ({3{rst_n}}),
      .clk_en      (clk_en),
      .byp_beat    (byp_beat),
      .zs_threshold(zs_threshold),
      .byp_result  (byp_result),
      .upset       (byp_upset)
  );

  sae_formatter #(
      .CFG(CFG)
  ) u_formatter (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_tmr_n ({3{rst_n}}),
      .sched     (sched),
      .xing_info (xing_info),
      .enc_result(enc_result),
      .byp_result(byp_result),
      .out_data  (out_data),
      .out_valid (out_valid),
      .out_sof   (out_sof),
      .out_eof   (out_eof),
      .trig_valid(trig_valid),
      .trig_bits (trig_bits),
      .trig_bx   (trig_bx),
      .upset     (fmt_upset)
  );

  // Stimulus and expectations, by cycle
  crossing_t        crossings      [$];
  sae_sched_t       sched_at       [int];
  sae_xing_info_t   info_at        [int];
  sae_enc_result_t  enc_at         [int];
  sae_energy_beat_t beat_at        [int];
  logic [15:0]      threshold_at   [int];
  out_t             expect_at      [int];
  int unsigned      end_cycle;
  int unsigned      errors;
  int unsigned      frames_checked;
  int unsigned      deferred;
  int unsigned      threshold_splits;

  // Coverage of the one case where the bypass holds a result back a cycle
  always @(posedge clk) begin
    if (rst_n && u_bypass.u_booking.emit_q.deferred.valid) deferred <= deferred + 1;
  end

  // Bypass clock gates. A group's gate must be shut once its mode has sent no
  // beat for GATE_WINDOW cycles, which is well past the deepest pipeline.
  localparam int unsigned GATE_WINDOW = 64;

  int unsigned since_top = GATE_WINDOW + 1;
  int unsigned since_zs = GATE_WINDOW + 1;
  int unsigned top_open;
  int unsigned zs_open;
  int unsigned gate_errors;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_bypass.u_gate_top.en) top_open++;
      if (u_bypass.u_gate_zero_sup.en) zs_open++;
      if (u_bypass.u_gate_top.en && since_top > GATE_WINDOW) begin
        if (gate_errors++ < 5) $display("top-12 gate open %0d cycles after a top-12 beat", since_top);
      end
      if (u_bypass.u_gate_zero_sup.en && since_zs > GATE_WINDOW) begin
        if (gate_errors++ < 5)
          $display("zero-suppression gate open %0d cycles after a zero-suppression beat", since_zs);
      end
    end
    since_top <= (byp_beat.valid && byp_beat.mode == MODE_TOP12) ? 0 : since_top + 1;
    since_zs  <= (byp_beat.valid && byp_beat.mode == MODE_ZERO_SUP) ? 0 : since_zs + 1;
  end

  // Energies with exactly `hits` channels above the threshold
  function automatic void fill_hits(ref crossing_t x, input int hits);
    int order[$];
    for (int c = 0; c < CHANNELS; c++) order.push_back(c);
    order.shuffle();
    for (int k = 0; k < CHANNELS; k++) begin
      if (k < hits)
        x.energy[order[k]] = ($urandom_range(
            3
        ) == 0) ? THRESHOLD + 1 : 16'($urandom_range(
            65535, THRESHOLD + 1
        ));
      else
        x.energy[order[k]] = ($urandom_range(3) == 0) ? THRESHOLD : 16'($urandom_range(THRESHOLD));
    end
  endfunction

  typedef enum {
    TOP_RANDOM,
    TOP_TIES,
    TOP_EQUAL,
    TOP_ZERO,
    TOP_FULL
  } top_kind_e;

  function automatic void fill_top(ref crossing_t x, input top_kind_e kind);
    logic [15:0] level = 16'($urandom);
    for (int c = 0; c < CHANNELS; c++) begin
      case (kind)
        TOP_TIES:  x.energy[c] = 16'($urandom_range(5)) * 16'd4000;
        TOP_EQUAL: x.energy[c] = level;
        TOP_ZERO:  x.energy[c] = '0;
        TOP_FULL:  x.energy[c] = ($urandom_range(1) == 0) ? 16'hFFFF : 16'hFFFE;
        default:   x.energy[c] = 16'($urandom);
      endcase
    end
  endfunction

  function automatic crossing_t new_crossing(sae_mode_e mode, int unsigned lanes);
    crossing_t x;
    x.period_len = 10;
    x.mode       = mode;
    x.lanes      = lanes;
    x.lane_err   = ($urandom_range(3) == 0) ? 8'($urandom) : '0;
    x.realign    = $urandom_range(7) == 0;
    x.exponent   = 4'($urandom);
    x.module_sum = 22'($urandom);
    x.saturated  = 1'($urandom_range(1));
    for (int c = 0; c < CHANNELS; c++) x.energy[c] = 16'($urandom);
    for (int k = 0; k < LATENT_SLOTS; k++) x.latent[k] = 8'($urandom);
    x.score       = 20'($urandom);
    x.trig        = 2'($urandom);
    x.ded         = $urandom_range(3) == 0;
    x.enc_delay   = ($urandom_range(2) == 0) ? 9 : $urandom_range(9);
    x.drop_record = 0;
    x.thr_beat    = -1;
    x.thr_next    = THRESHOLD;
    return x;
  endfunction

  function automatic sae_mode_e random_mode();
    case ($urandom_range(
        2
    ))
      0:       return MODE_ENCODER;
      1:       return MODE_ZERO_SUP;
      default: return MODE_TOP12;
    endcase
  endfunction

  // Crossing list
  function automatic void build_crossings();
    crossing_t x;
    int zs_counts[] = '{0, 1, 11, 12, 13, 21, 22, 23, 31, 32, 33, 40, CHANNELS};
    top_kind_e kinds[] = '{TOP_RANDOM, TOP_TIES, TOP_EQUAL, TOP_ZERO, TOP_FULL};

    // Mixed modes, lane count changing from crossing to crossing
    for (int i = 0; i < 60; i++) begin
      x = new_crossing(random_mode(), $urandom_range(4, 2));
      if (x.mode == MODE_TOP12) fill_top(x, kinds[$urandom_range(kinds.size()-1)]);
      if (x.mode == MODE_ZERO_SUP) fill_hits(x, $urandom_range(CHANNELS));
      crossings.push_back(x);
    end

    // Hit counts around the capacity of each lane count
    for (int lanes = 2; lanes <= 4; lanes++) begin
      foreach (zs_counts[i]) begin
        x = new_crossing(MODE_ZERO_SUP, lanes);
        fill_hits(x, zs_counts[i]);
        crossings.push_back(x);
      end
    end

    // Top-12 data patterns in every lane count
    for (int lanes = 2; lanes <= 4; lanes++) begin
      foreach (kinds[i]) begin
        repeat (2) begin
          x = new_crossing(MODE_TOP12, lanes);
          fill_top(x, kinds[i]);
          crossings.push_back(x);
        end
      end
    end

    // Encoder results at the latest allowed time
    for (int lanes = 2; lanes <= 4; lanes++) begin
      repeat (4) begin
        x = new_crossing(MODE_ENCODER, lanes);
        x.enc_delay = 9;
        crossings.push_back(x);
      end
    end

    // Stretched periods, including the gap where a zero-suppression result
    // falls due with the top-12 result of the crossing before it
    for (int s = 1; s <= 9; s++) begin
      x = new_crossing(MODE_TOP12, $urandom_range(4, 2));
      fill_top(x, TOP_RANDOM);
      crossings.push_back(x);
      x = new_crossing(MODE_ZERO_SUP, $urandom_range(4, 2));
      fill_hits(x, $urandom_range(CHANNELS));
      x.period_len = 10 + s;
      crossings.push_back(x);
      x = new_crossing(random_mode(), $urandom_range(4, 2));
      if (x.mode == MODE_TOP12) fill_top(x, TOP_TIES);
      x.period_len = 10 + $urandom_range(9);
      crossings.push_back(x);
    end

    // A missing encoder or bypass record leaves its fields zero
    foreach (kinds[i]) begin
      x = new_crossing(random_mode(), $urandom_range(4, 2));
      if (x.mode == MODE_ZERO_SUP) fill_hits(x, CHANNELS);
      x.drop_record = 1;
      crossings.push_back(x);
    end

    // ZS_THR changing between the beats of one crossing, and in the cycles
    // of its first and last comparisons
    for (int b = 0; b <= int'(N_BEATS); b++) begin
      logic [15:0] values[] = '{16'd0, THRESHOLD - 16'd1, THRESHOLD + 16'd1, 16'hFFFF, 16'($urandom)};
      foreach (values[i]) begin
        x = new_crossing(MODE_ZERO_SUP, $urandom_range(4, 2));
        fill_hits(x, $urandom_range(CHANNELS));
        x.thr_beat = b;
        x.thr_next = values[i];
        crossings.push_back(x);
      end
    end

    // Random tail
    for (int i = 0; i < 80; i++) begin
      x = new_crossing(random_mode(), $urandom_range(4, 2));
      if (x.mode == MODE_TOP12) fill_top(x, kinds[$urandom_range(kinds.size()-1)]);
      if (x.mode == MODE_ZERO_SUP) fill_hits(x, $urandom_range(CHANNELS));
      if ($urandom_range(9) == 0) x.period_len = 10 + $urandom_range(9, 1);
      crossings.push_back(x);
    end
  endfunction

  // ZS_THR value driven in a cycle
  function automatic logic [15:0] threshold_in(int unsigned cycle);
    logic [15:0] value = THRESHOLD;
    foreach (threshold_at[c]) if (c <= int'(cycle)) value = threshold_at[c];
    return value;
  endfunction

  // Cycle-by-cycle stimulus and expected outputs
  function automatic void schedule();
    int unsigned cycle = START;
    bx_t         bx = 12'd100;
    seq_t        seq = '0;

    foreach (crossings[i]) begin
      crossing_t x = crossings[i];
      int unsigned extra = x.period_len - 10;
      int unsigned last;
      int unsigned first_compare;
      logic [15:0] threshold;
      logic [15:0] words[$];

      x.bx  = bx;
      x.seq = seq;

      for (int k = 0; k < int'(x.period_len); k++) begin
        sae_sched_t s = '0;
        s.run   = k >= int'(extra);
        s.phase = s.run ? 4'(k - extra) : '0;
        s.last  = k == int'(x.period_len) - 1;
        s.realign = s.last && x.realign;
        s.bx    = bx;
        s.seq   = seq;
        sched_at[cycle+k] = s;
      end
      last = cycle + x.period_len - 1;
      x.last_cycle = last;

      info_at[last+INFO_DELAY] = '{
          valid: 1'b1,
          tag: '{
              bx: bx,
              seq: seq,
              mode: x.mode,
              n_out: 3'(x.lanes),
              lane_err: x.lane_err,
              realign: x.realign
          },
          exponent: x.exponent,
          module_sum: x.module_sum,
          saturated: x.saturated
      };

      for (int b = 0; b < int'(N_BEATS) && !x.drop_record; b++) begin
        sae_energy_beat_t beat = '0;
        beat.valid = 1'b1;
        beat.mode  = x.mode;
        beat.first = b == 0;
        beat.index = 3'(b);
        beat.seq   = seq;
        for (int k = 0; k < 8; k++) beat.energy[k] = x.energy[8*b+k];
        beat_at[last+BEAT_DELAY+b] = beat;
      end

      // A crossing compares every beat with the value of its first comparison,
      // one cycle after its first beat on the port.
      first_compare = last + BEAT_DELAY + THR_TAKE;
      if (x.thr_beat >= 0) begin
        threshold_at[first_compare+x.thr_beat] = x.thr_next;
        threshold_at[first_compare+x.thr_beat+1+$urandom_range(1)] = THRESHOLD;
      end
      threshold = threshold_in(first_compare);

      if (x.mode == MODE_ZERO_SUP && x.thr_beat > 0 && x.thr_beat < int'(N_BEATS)) begin
        logic [15:0] held[$];
        logic [15:0] split[$];
        frame(x, threshold, held);
        frame(x, x.thr_next, split);
        if (held != split) threshold_splits++;
      end

      if (x.mode == MODE_ENCODER && !x.drop_record) begin
        sae_enc_result_t r = '0;
        r.valid = 1'b1;
        r.seq   = seq;
        for (int k = 0; k < LATENT_SLOTS; k++) r.latent[k] = x.latent[k];
        r.score = x.score;
        r.trig = x.trig;
        r.ded = x.ded;
        enc_at[last+ENC_DELAY+x.enc_delay] = r;
      end

      frame(x, threshold, words);
      for (int f = 0; f < 10; f++) begin
        out_t o;
        int unsigned at = last + LATENCY - 9 + f;
        o.data  = '0;
        o.valid = '0;
        for (int l = 0; l < int'(x.lanes); l++) begin
          o.data[l]  = words[f*x.lanes+l];
          o.valid[l] = 1'b1;
        end
        o.sof        = f == 0;
        o.eof        = f == 9;
        o.trig_valid = f == 0;
        o.trig_bits  = (f == 0 && x.mode == MODE_ENCODER && !x.drop_record) ? x.trig : '0;
        o.trig_bx    = (f == 0) ? bx : '0;
        if (expect_at.exists(at)) $fatal(1, "model frames overlap at cycle %0d", at);
        expect_at[at] = o;
      end

      crossings[i] = x;
      cycle += x.period_len;
      bx  = (bx == bx_t'(ORBIT_LEN - 1)) ? '0 : bx + 1'b1;
      seq = seq + 1'b1;
    end
    end_cycle = cycle + LATENCY + 20;
  endfunction

  // Drive on the falling edge, so cycle k's inputs are sampled at the end of k
  // and registered outputs of cycle k are compared against the model.
  initial begin
    int unsigned seed;
    int unsigned cycle;
    out_t idle;

    seed  = 1;
    cycle = 0;

    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    build_crossings();
    schedule();
    idle       = '{data: '0, valid: '0, sof: 0, eof: 0, trig_valid: 0, trig_bits: '0, trig_bx: '0};

    sched      = '0;
    xing_info  = '0;
    enc_result = '0;
    byp_beat   = '0;
    zs_threshold = THRESHOLD;
    clk_en       = 1'b1;

    while (cycle < end_cycle) begin
      out_t e;
      @(negedge clk);
      if (cycle == 3) rst_n = 1'b1;

      sched      = sched_at.exists(cycle) ? sched_at[cycle] : '0;
      xing_info  = info_at.exists(cycle) ? info_at[cycle] : '0;
      enc_result = enc_at.exists(cycle) ? enc_at[cycle] : '0;
      byp_beat   = beat_at.exists(cycle) ? beat_at[cycle] : '0;
      if (threshold_at.exists(cycle)) zs_threshold = threshold_at[cycle];

      e          = expect_at.exists(cycle) ? expect_at[cycle] : idle;
      if (rst_n && (out_data !== e.data || out_valid !== e.valid || out_sof !== e.sof ||
                    out_eof !== e.eof || trig_valid !== e.trig_valid ||
                    trig_bits !== e.trig_bits || trig_bx !== e.trig_bx)) begin
        errors++;
        if (errors <= 20) begin
          $display("cycle %0d: got data %h valid %b sof %b eof %b trig %b %b %h", cycle, out_data,
                   out_valid, out_sof, out_eof, trig_valid, trig_bits, trig_bx);
          $display("cycle %0d: exp data %h valid %b sof %b eof %b trig %b %b %h", cycle, e.data,
                   e.valid, e.sof, e.eof, e.trig_valid, e.trig_bits, e.trig_bx);
        end
      end
      if (e.eof && out_eof === 1'b1) frames_checked++;
      if (byp_upset || fmt_upset) begin
        errors++;
        $display("cycle %0d: unexpected upset", cycle);
      end
      cycle++;
    end

    $display("zero-suppression results deferred behind top-12: %0d", deferred);
    if (deferred == 0) begin
      errors++;
      $display("no deferred zero-suppression result was exercised");
    end
    $display("crossings whose hits change with a threshold written between their beats: %0d",
             threshold_splits);
    if (threshold_splits == 0) begin
      errors++;
      $display("no threshold change between the beats of a crossing was exercised");
    end
    $display("top-12 gate open %0d cycles, zero-suppression gate open %0d cycles", top_open, zs_open);
    if (top_open == 0 || zs_open == 0 || gate_errors != 0) begin
      errors++;
      $display("bypass clock gates: %0d cycles open outside their mode", gate_errors);
    end
    if (frames_checked != crossings.size()) begin
      errors++;
      $display("frames seen %0d, crossings %0d", frames_checked, crossings.size());
    end
    $display("%0d crossings, %0d cycles, %0d mismatching cycles", crossings.size(), cycle, errors);
    if (errors == 0) begin
      $display("RESULT: PASS");
      $finish;
    end else begin
      $display("RESULT: FAIL");
      $fatal(1, "output unit test failed");
    end
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("RESULT: FAIL");
    $fatal(1, "watchdog expired");
  end

endmodule
