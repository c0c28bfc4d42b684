// Unit testbench of the encoder array and requantization
module tb_encoder #(
    parameter int CHANNELS = 64,
    parameter int LATENT   = 16
);

  import sae_pkg::sae_cfg_t;
  import sae_pkg::sae_build;
  import sae_pkg::DATA_W;
  import sae_pkg::seq_t;
  import sae_pkg::sae_act_beat_t;
  import sae_pkg::sae_q_beat_t;
  import sae_pkg::sae_wt_rd_t;
  import sae_pkg::sae_bias_rd_t;
  import sae_pkg::sae_acc_beat_t;
  import tb_encoder_model_pkg::*;

  localparam sae_cfg_t CFG = sae_build(CHANNELS, LATENT);
  localparam int N = CHANNELS / 8;

  // Schedule, in cycles from the first act beat of a period. Layer two of a
  // crossing runs in the period after its own, which may be an empty beat.
  localparam int L1_ACC = N + 4;
  localparam int L1_BIAS = 2;
  localparam int L2_READ = 8;
  localparam int L2_ACC = 14;
  localparam int RQ_LAT = 4;
  localparam int RD_LAT = 2;
  localparam int LANES = 16;

  localparam int WATCHDOG = 50000;
  localparam int MAX_ERRORS = 20;

  typedef enum int {
    PROFILE_RANDOM,
    PROFILE_ONE_ZERO,
    PROFILE_SPARSE,
    PROFILE_SATURATE,
    PROFILE_ROUND
  } profile_e;

  typedef enum int {
    ACT_DENSE,
    ACT_SPARSE,
    ACT_ZERO,
    ACT_HALF,
    ACT_BYPASS
  } density_e;

  typedef struct {
    bit [WEIGHT_SLICES-1:0] en;
    int                     word;
    bit                     first;
    bit                     layer2;
    int                     seq;
    int                     xid;
  } read_t;

  typedef struct {
    bit     layer2;
    int     index;
    int     seq;
    int     xid;
    longint acc[LANES];
    int     value[LANES];
  } beat_t;

  typedef struct {
    bit [BIAS_SLICES-1:0] en;
    int                   word;
    bit                   first;
    bit                   layer2;
    int                   seq;
    int                   beat;    // key of the q beat that uses the word
  } bias_read_t;

  class tb_xing;
    int     xid;
    int     seq;
    bit     encode;
    bit     empty;
    int     first_cycle;
    int     act         [MAX_IN];
    longint acc1        [HIDDEN];
    int     h           [HIDDEN];
    longint acc2        [ MAX_Z];
    int     z           [ MAX_Z];
  endclass

  // Clock and reset
  logic       clk = 1'b0;
  logic       rst_n;
  logic [2:0] rst_tmr_n;
  logic       clk_en;

  always #1 clk = ~clk;

  // Devices under test
  sae_act_beat_t                                 act_beat;
  sae_act_beat_t                                 act_next;
  sae_q_beat_t                                   q_beat;
  sae_wt_rd_t                                    wt_rd;
  logic          [WEIGHT_SLICES-1:0][DATA_W-1:0] wt_data;
  logic                                          wt_ded;
  sae_acc_beat_t                                 acc_beat;
  sae_bias_rd_t                                  bias_rd;
  logic          [  BIAS_SLICES-1:0][DATA_W-1:0] bias_data;
  logic                                          bias_ded;
  logic                                          encoder_upset;
  logic                                          requant_upset;

  sae_encoder #(
      .CFG(CFG)
  ) u_encoder (
      .clk        (clk),
      .rst_n      (rst_n),
      .rst_tmr_n  (rst_tmr_n),
      .clk_en     (clk_en),
      .act_beat   (act_beat),
      .act_next   (act_next),
      .hidden_beat(q_beat),
      .wt_rd      (wt_rd),
      .wt_data    (wt_data),
      .wt_ded     (wt_ded),
      .bias_rd    (bias_rd),
      .acc_beat   (acc_beat),
      .upset      (encoder_upset)
  );

  sae_requant #(
      .CFG(CFG)
  ) u_requant (
      .clk      (clk),
      .rst_n    (rst_n),
      .rst_tmr_n(rst_tmr_n),
      .clk_en   (clk_en),
      .acc_beat (acc_beat),
      .bias_rd  (bias_rd),
      .bias_data(bias_data),
      .bias_ded (bias_ded),
      .q_beat   (q_beat),
      .upset    (requant_upset)
  );

  // Test state
  tb_encoder_model model;

  bit [63:0] wt_mem[WEIGHT_SLICES][WEIGHT_WORDS];
  bit [63:0] bias_mem[BIAS_SLICES][BIAS_WORDS];

  sae_act_beat_t act_plan[int];
  read_t read_plan[int];
  bias_read_t bias_read_plan[int];
  beat_t acc_plan[int];
  beat_t q_plan[int];
  logic [WEIGHT_SLICES-1:0][DATA_W-1:0] wt_plan[int];
  bit wt_ded_plan[int];
  logic [BIAS_SLICES-1:0][DATA_W-1:0] bias_plan[int];
  bit bias_ded_plan[int];
  bit acc_ded_at[int];
  bit bias_ded_beat[int];
  bit ded1[int];
  bit ded2[int];
  bit hidden_ded[int];

  int cyc;
  int errors;
  bit verdict_given = 1'b0;
  int next_xid;
  int next_seq;
  bit clk_en_value;

  // Coverage counts
  int n_reads;
  int n_skipped;
  int n_split_rows;
  int n_one_zero;
  int n_wt_ded;
  int n_bias_ded;
  int n_l2_beats;
  int n_hidden_zero;
  int n_stretched;
  int n_empty;
  int n_empty_l2;
  int n_sat_q;

  function automatic void fail(string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cyc, msg);
    if (errors >= MAX_ERRORS) begin
      $display("RESULT: FAIL");
      $fatal(1, "too many errors");
    end
    if (verdict_given) begin
      $display("RESULT: FAIL");
      $fatal(1, "error after the verdict");
    end
  endfunction

  function automatic int rand_int(int lo, int hi);
    return lo + int'($urandom_range(0, hi - lo));
  endfunction

  function automatic bit [63:0] junk();
    return {$urandom, $urandom};
  endfunction

  // Bias words of a session
  function automatic tb_bias_t random_bias(int shift);
    tb_bias_t b;
    b.shift = shift;
    b.mult  = rand_int(0, 65535);
    b.relu  = 1'($urandom_range(0, 1));
    case ($urandom_range(
        0, 7
    ))
      0:       b.bias = 8388607 - rand_int(0, 1000);
      1:       b.bias = -8388608 + rand_int(0, 1000);
      default: b.bias = rand_int(-(1 << 20), 1 << 20);
    endcase
    return b;
  endfunction

  // Hidden value between 1 and 16 whatever the accumulator
  function automatic tb_bias_t nonzero_bias();
    tb_bias_t b;
    b.bias  = (1 << 21) + rand_int(0, 1 << 20);
    b.mult  = rand_int(1, 4);
    b.shift = 20;
    b.relu  = 1'($urandom_range(0, 1));
    return b;
  endfunction

  function automatic tb_bias_t zero_bias();
    tb_bias_t b;
    b = random_bias(rand_int(0, 31));
    if ($urandom_range(0, 1) == 0) begin
      b.mult = 0;
    end else begin
      b.bias = -8388608;
      b.relu = 1'b1;
    end
    return b;
  endfunction

  function automatic int latent_shift();
    return ($urandom_range(0, 3) == 0) ? rand_int(0, 31) : rand_int(18, 31);
  endfunction

  // Small sums and shifts, so that many quotients end in exactly one half
  function automatic tb_bias_t round_bias();
    tb_bias_t b;
    b.bias  = rand_int(-100, 100);
    b.mult  = rand_int(1, 3);
    b.shift = rand_int(1, 4);
    b.relu  = 1'($urandom_range(0, 1));
    return b;
  endfunction

  function automatic void load_model(profile_e profile);
    int zero_out;
    int w_max;
    model = new(CHANNELS, LATENT);
    w_max = (profile == PROFILE_ROUND) ? 1 : 127;
    for (int j = 0; j < HIDDEN; j++) begin
      for (int i = 0; i < MAX_IN; i++) model.w1[j][i] = rand_int(-w_max - 1, w_max);
    end
    for (int k = 0; k < MAX_Z; k++) begin
      for (int i = 0; i < HIDDEN; i++) model.w2[k][i] = rand_int(-w_max - 1, w_max);
    end
    zero_out = rand_int(0, HIDDEN - 1);
    for (int j = 0; j < HIDDEN; j++) begin
      case (profile)
        PROFILE_RANDOM: model.bias1[j] = random_bias(j);
        PROFILE_ONE_ZERO: model.bias1[j] = (j == zero_out) ? zero_bias() : nonzero_bias();
        PROFILE_SPARSE: begin
          if ($urandom_range(0, 9) < 6) model.bias1[j] = zero_bias();
          else if ($urandom_range(0, 1) == 0) model.bias1[j] = nonzero_bias();
          else model.bias1[j] = random_bias(rand_int(18, 31));
        end
        PROFILE_ROUND: model.bias1[j] = round_bias();
        default: begin
          model.bias1[j]      = random_bias(rand_int(0, 31));
          model.bias1[j].bias = ($urandom_range(0, 1) != 0) ? 8388607 : -8388608;
        end
      endcase
    end
    for (int k = 0; k < MAX_Z; k++) begin
      model.bias2[k] = (profile == PROFILE_ROUND) ? round_bias() : random_bias(latent_shift());
      if (profile == PROFILE_SATURATE)
        model.bias2[k].bias = ($urandom_range(0, 1) != 0) ? 8388607 : -8388608;
    end

    for (int s = 0; s < WEIGHT_SLICES; s++) begin
      for (int w = 0; w < WEIGHT_WORDS; w++) wt_mem[s][w] = model.weight_word(s, w, junk());
    end
    for (int l = 0; l < BIAS_SLICES; l++) begin
      for (int w = 0; w < BIAS_WORDS; w++) bias_mem[l][w] = model.bias_word(l, w, junk());
    end
  endfunction

  function automatic void fill_acts(tb_xing x, density_e density);
    for (int i = 0; i < MAX_IN; i++) x.act[i] = 0;
    x.encode = density != ACT_BYPASS;
    for (int i = 0; i < CHANNELS; i++) begin
      case (density)
        ACT_DENSE:  x.act[i] = rand_int(1, 127);
        ACT_SPARSE: x.act[i] = ($urandom_range(0, 99) < 8) ? rand_int(1, 127) : 0;
        ACT_HALF:   x.act[i] = ($urandom_range(0, 1) == 0) ? rand_int(0, 127) : 0;
        default:    x.act[i] = 0;
      endcase
    end
  endfunction

  function automatic bit group_read(int g);
    int first_output;
    first_output = (g < 2) ? 8 * g : 8 * (g - 2);
    return first_output < LATENT;
  endfunction

  function automatic int beat_key(int xid, bit layer2, int index);
    return 4 * xid + (layer2 ? 2 : index);
  endfunction

  // Expected traffic of one period. An empty beat is a single act beat with
  // encode low.
  function automatic void plan_crossing(tb_xing x, tb_xing later);
    int         f;
    int         f2;
    read_t      rd;
    beat_t      beat;
    bias_read_t bias;

    ded1[x.xid]       = 1'b0;
    ded2[x.xid]       = 1'b0;
    hidden_ded[x.xid] = 1'b0;
    f                 = x.first_cycle;

    for (int k = 0; k < (x.empty ? 1 : N); k++) begin
      sae_act_beat_t a;
      a        = '0;
      a.valid  = 1'b1;
      a.encode = x.encode;
      a.first  = k == 0;
      a.index  = 3'(k);
      a.seq    = seq_t'(x.seq);
      for (int r = 0; r < 8; r++) a.act[r] = 8'(x.act[8*k+r]);
      act_plan[f+k] = a;
    end
    if (!x.encode) return;

    // Layer one
    for (int k = 0; k < N; k++) begin
      rd = '{en: '0, word: k, first: k == 0, layer2: 1'b0, seq: x.seq, xid: x.xid};
      for (int r = 0; r < 8; r++) begin
        for (int g = 0; g < 4; g++) rd.en[4*r+g] = x.act[8*k+r] != 0;
      end
      read_plan[f+k] = rd;
    end
    for (int w = 0; w < 4; w++) begin
      bias = '{
          en: '1,
          word: w,
          first: w == 0,
          layer2: 1'b0,
          seq: x.seq,
          beat: beat_key(x.xid, 1'b0, w / 2)
      };
      bias_read_plan[f+L1_BIAS+w] = bias;
    end
    for (int b = 0; b < 2; b++) begin
      beat.layer2 = 1'b0;
      beat.index  = b;
      beat.seq    = x.seq;
      beat.xid    = x.xid;
      for (int l = 0; l < LANES; l++) begin
        beat.acc[l]   = x.acc1[LANES*b+l];
        beat.value[l] = x.h[LANES*b+l];
      end
      acc_plan[f+L1_ACC+b]      = beat;
      q_plan[f+L1_ACC+b+RQ_LAT] = beat;
    end

    // Layer two, in the next period
    f2 = later.first_cycle;
    if (later.empty) n_empty_l2++;
    for (int c = 0; c < 2; c++) begin
      rd = '{en: '0, word: 8 + c, first: c == 0, layer2: 1'b1, seq: x.seq, xid: x.xid};
      for (int r = 0; r < 8; r++) begin
        bit low_zero;
        bit high_zero;
        low_zero  = x.h[16*c+r] == 0;
        high_zero = x.h[16*c+8+r] == 0;
        if (low_zero != high_zero) n_split_rows++;
        for (int g = 0; g < 4; g++) begin
          rd.en[4*r+g] = group_read(g) && !((g < 2) ? low_zero : high_zero);
        end
      end
      read_plan[f2+L2_READ+c] = rd;

      bias = '{
          en: '0,
          word: 4 + c,
          first: c == 0,
          layer2: 1'b1,
          seq: x.seq,
          beat: beat_key(x.xid, 1'b1, 0)
      };
      for (int l = 0; l < BIAS_SLICES; l++) bias.en[l] = 8 * c + l < LATENT;
      bias_read_plan[f2+L2_READ+c] = bias;
    end
    beat.layer2 = 1'b1;
    beat.index  = 0;
    beat.seq    = x.seq;
    beat.xid    = x.xid;
    for (int l = 0; l < LANES; l++) begin
      beat.acc[l]   = (l < LATENT) ? x.acc2[l] : 0;
      beat.value[l] = (l < LATENT) ? x.z[l] : 0;
    end
    acc_plan[f2+L2_ACC]      = beat;
    q_plan[f2+L2_ACC+RQ_LAT] = beat;
  endfunction

  // Read port checks and the behavioural weight store
  function automatic void check_reads();
    read_t                                 rd;
    bit                                    planned;
    logic  [WEIGHT_SLICES-1:0][DATA_W-1:0] data;

    planned = read_plan.exists(cyc);
    if (planned) begin
      rd = read_plan[cyc];
      read_plan.delete(cyc);
      for (int s = 0; s < WEIGHT_SLICES; s++) begin
        if (wt_rd.en[s] && !rd.en[s])
          fail($sformatf("read of slice %0d whose operand is zero or gated", s));
        if (!wt_rd.en[s] && rd.en[s])
          fail($sformatf("slice %0d not read for a nonzero operand", s));
        if (rd.en[s]) n_reads++;
        else n_skipped++;
      end
      if (int'(wt_rd.word) != rd.word || wt_rd.first != rd.first || wt_rd.layer2 != rd.layer2
          || int'(wt_rd.seq) != rd.seq) begin
        fail($sformatf(
             "read fields word %0d first %0b layer2 %0b seq %0d, expected %0d %0b %0b %0d",
             wt_rd.word,
             wt_rd.first,
             wt_rd.layer2,
             wt_rd.seq,
             rd.word,
             rd.first,
             rd.layer2,
             rd.seq
             ));
      end
    end else if (wt_rd.en != '0 || wt_rd.first) begin
      fail($sformatf("unscheduled weight read en %h first %0b", wt_rd.en, wt_rd.first));
    end

    for (int s = 0; s < WEIGHT_SLICES; s++) begin
      if (wt_rd.en[s]) begin
        if (int'(wt_rd.word) >= WEIGHT_WORDS) fail("weight word out of range");
        else data[s] = wt_mem[s][wt_rd.word];
      end else begin
        data[s] = junk();
      end
    end
    wt_plan[cyc+RD_LAT] = data;

    if (wt_rd.en != '0 && $urandom_range(0, 99) < 4) begin
      wt_ded_plan[cyc+RD_LAT] = 1'b1;
      n_wt_ded++;
      if (planned) begin
        if (rd.layer2) ded2[rd.xid] = 1'b1;
        else ded1[rd.xid] = 1'b1;
      end
    end
  endfunction

  function automatic void check_acc();
    beat_t beat;
    bit    ded;

    if (!acc_plan.exists(cyc)) begin
      if (acc_beat.valid) fail("unexpected acc beat");
      return;
    end
    beat = acc_plan[cyc];
    acc_plan.delete(cyc);
    ded = beat.layer2 ? (ded2[beat.xid] || hidden_ded[beat.xid]) : ded1[beat.xid];
    acc_ded_at[cyc] = ded;

    if (!acc_beat.valid) begin
      fail($sformatf(
           "missing acc beat layer2 %0b index %0d seq %0d", beat.layer2, beat.index, beat.seq));
      return;
    end
    if (!acc_beat.encode || acc_beat.layer2 != beat.layer2 || int'(acc_beat.index) != beat.index
        || int'(acc_beat.seq) != beat.seq || acc_beat.first != (beat.index == 0)) begin
      fail($sformatf(
           "acc beat out of order: layer2 %0b index %0d seq %0d, expected %0b %0d %0d",
           acc_beat.layer2,
           acc_beat.index,
           acc_beat.seq,
           beat.layer2,
           beat.index,
           beat.seq
           ));
    end
    if (acc_beat.ded != ded) fail($sformatf("acc beat ded %0b, expected %0b", acc_beat.ded, ded));
    for (int l = 0; l < LANES; l++) begin
      longint got;
      got = longint'($signed(acc_beat.acc[l]));
      if (got != beat.acc[l]) begin
        fail($sformatf(
             "acc layer2 %0b output %0d: %0d, expected %0d",
             beat.layer2,
             LANES * beat.index + l,
             got,
             beat.acc[l]
             ));
      end
    end
    if (beat.layer2) n_l2_beats++;
  endfunction

  // Bias read checks and the bias slices of the store
  function automatic void check_bias();
    bias_read_t                               bias;
    logic       [BIAS_SLICES-1:0][DATA_W-1:0] data;

    if (bias_read_plan.exists(cyc)) begin
      bias = bias_read_plan[cyc];
      bias_read_plan.delete(cyc);
      if (bias_rd.en != bias.en || int'(bias_rd.word) != bias.word || bias_rd.first != bias.first
          || bias_rd.layer2 != bias.layer2 || int'(bias_rd.seq) != bias.seq) begin
        fail($sformatf(
             "bias read en %h word %0d first %0b layer2 %0b seq %0d, expected %h %0d %0b %0b %0d",
             bias_rd.en,
             bias_rd.word,
             bias_rd.first,
             bias_rd.layer2,
             bias_rd.seq,
             bias.en,
             bias.word,
             bias.first,
             bias.layer2,
             bias.seq
             ));
      end
      if (bias_rd.en != '0 && $urandom_range(0, 99) < 5) begin
        bias_ded_plan[cyc+RD_LAT] = 1'b1;
        bias_ded_beat[bias.beat]  = 1'b1;
        n_bias_ded++;
      end
    end else if (bias_rd.en != '0 || bias_rd.first || bias_rd.layer2) begin
      fail($sformatf("unscheduled bias read en %h word %0d", bias_rd.en, bias_rd.word));
    end

    for (int l = 0; l < BIAS_SLICES; l++) begin
      if (bias_rd.en[l] && int'(bias_rd.word) < BIAS_WORDS) data[l] = bias_mem[l][bias_rd.word];
      else data[l] = junk();
    end
    bias_plan[cyc+RD_LAT] = data;
  endfunction

  function automatic void check_q();
    beat_t beat;
    int    at;
    int    key;
    bit    ded;

    if (!q_plan.exists(cyc)) begin
      if (q_beat.valid) fail("unexpected q beat");
      return;
    end
    beat = q_plan[cyc];
    q_plan.delete(cyc);
    at  = cyc - RQ_LAT;
    key = beat_key(beat.xid, beat.layer2, beat.index);
    ded = (acc_ded_at.exists(at) && acc_ded_at[at]) || bias_ded_beat.exists(key);
    acc_ded_at.delete(at);
    bias_ded_beat.delete(key);
    if (!beat.layer2 && ded) hidden_ded[beat.xid] = 1'b1;

    if (!q_beat.valid) begin
      fail($sformatf(
           "missing q beat layer2 %0b index %0d seq %0d", beat.layer2, beat.index, beat.seq));
      return;
    end
    if (!q_beat.encode || q_beat.layer2 != beat.layer2 || int'(q_beat.index) != beat.index
        || int'(q_beat.seq) != beat.seq || q_beat.first != (beat.index == 0)) begin
      fail($sformatf(
           "q beat out of order: layer2 %0b index %0d seq %0d",
           q_beat.layer2,
           q_beat.index,
           q_beat.seq
           ));
    end
    if (q_beat.ded != ded) fail($sformatf("q beat ded %0b, expected %0b", q_beat.ded, ded));
    for (int l = 0; l < LANES; l++) begin
      int got;
      got = int'($signed(q_beat.value[l]));
      if (got != beat.value[l]) begin
        fail($sformatf(
             "q layer2 %0b output %0d: %0d, expected %0d",
             beat.layer2,
             LANES * beat.index + l,
             got,
             beat.value[l]
             ));
      end
      if (beat.value[l] == 127 || beat.value[l] == -128) n_sat_q++;
      if (!beat.layer2 && beat.value[l] == 0) n_hidden_zero++;
    end
  endfunction

  // One clock cycle: drive at the rising edge, check in the middle
  task automatic step();
    @(posedge clk);
    cyc++;
    if (cyc > WATCHDOG) begin
      $display("RESULT: FAIL");
      $fatal(1, "watchdog expired");
    end
    act_beat <= act_plan.exists(cyc) ? act_plan[cyc] : '0;
    act_next <= act_plan.exists(cyc + 1) ? act_plan[cyc+1] : '0;
    act_plan.delete(cyc);
    clk_en   <= clk_en_value;
    wt_ded   <= wt_ded_plan.exists(cyc);
    bias_ded <= bias_ded_plan.exists(cyc);
    wt_ded_plan.delete(cyc);
    bias_ded_plan.delete(cyc);
    if (wt_plan.exists(cyc)) begin
      wt_data <= wt_plan[cyc];
      wt_plan.delete(cyc);
    end else begin
      for (int s = 0; s < WEIGHT_SLICES; s++) wt_data[s] <= junk();
    end
    if (bias_plan.exists(cyc)) begin
      bias_data <= bias_plan[cyc];
      bias_plan.delete(cyc);
    end else begin
      for (int l = 0; l < BIAS_SLICES; l++) bias_data[l] <= junk();
    end

    @(negedge clk);
    check_reads();
    check_bias();
    check_acc();
    check_q();
    if (encoder_upset || requant_upset) fail("voter mismatch without an upset");
  endtask

  function automatic tb_xing new_period(int first_cycle, density_e density);
    tb_xing x;
    x             = new();
    x.xid         = next_xid++;
    x.first_cycle = first_cycle;
    x.empty       = 1'b0;
    fill_acts(x, density);
    x.seq    = next_seq;
    next_seq = (next_seq + 1) % 8;
    if (x.encode) begin
      int zeros;
      model.layer_one(x.act, x.acc1, x.h);
      model.layer_two(x.h, x.acc2, x.z);
      zeros = 0;
      for (int j = 0; j < HIDDEN; j++) zeros += int'(x.h[j] == 0);
      if (zeros == 1) n_one_zero++;
    end
    return x;
  endfunction

  // Deskew sends an empty beat on the ten-cycle grid of the last full period
  // when no full period starts there. It carries the last full crossing's seq.
  function automatic tb_xing empty_period(int first_cycle);
    tb_xing x;
    x             = new();
    x.xid         = next_xid++;
    x.first_cycle = first_cycle;
    x.empty       = 1'b1;
    fill_acts(x, ACT_BYPASS);
    x.seq = (next_seq + 7) % 8;
    n_empty++;
    return x;
  endfunction

  // A session of count crossings, with one stretched gap, sometimes an empty
  // beat between two crossings, and two trailing periods without layer one
  task automatic run_session(profile_e profile, int count);
    tb_xing xs         [$];
    int     f;
    int     stretch_at;
    int     empty_at;
    int     last;

    load_model(profile);
    f          = cyc + 4;
    stretch_at = rand_int(1, count - 2);
    empty_at   = ($urandom_range(0, 1) == 0) ? rand_int(1, count - 2) : -1;
    for (int i = 0; i < count; i++) begin
      density_e density;
      if (i == 0) density = ACT_DENSE;
      else density = density_e'($urandom_range(0, 4));
      xs.push_back(new_period(f, density));
      if (i == empty_at) begin
        f += PERIOD;
        xs.push_back(empty_period(f));
        f += PERIOD + rand_int(0, 9);
      end else if (i == stretch_at) begin
        f += PERIOD + rand_int(1, 9);
        n_stretched++;
      end else begin
        f += PERIOD;
      end
    end
    for (int i = 0; i < 2; i++) begin
      if ($urandom_range(0, 1) == 0) begin
        xs.push_back(empty_period(f));
        f += PERIOD;
      end else begin
        xs.push_back(new_period(f, ACT_BYPASS));
        f += PERIOD;
      end
    end
    for (int i = 0; i < xs.size(); i++) plan_crossing(xs[i], (i + 1 < xs.size()) ? xs[i+1] : null);

    last = f + L2_ACC + RQ_LAT + 20;
    while (cyc < last) step();
  endtask

  // Main sequence
  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    cyc          = 0;
    errors       = 0;
    next_xid     = 0;
    next_seq     = rand_int(0, 7);
    clk_en_value = 1'b1;
    act_beat     = '0;
    act_next     = '0;
    wt_data      = '0;
    wt_ded       = 1'b0;
    bias_data    = '0;
    bias_ded     = 1'b0;
    clk_en       = 1'b1;
    rst_n        = 1'b0;
    rst_tmr_n    = 3'b000;
    repeat (4) @(posedge clk);
    rst_n     <= 1'b1;
    rst_tmr_n <= 3'b111;
    repeat (2) step();

    run_session(PROFILE_RANDOM, 16);
    run_session(PROFILE_ONE_ZERO, 16);
    run_session(PROFILE_SPARSE, 16);

    // Array clock off while idle
    clk_en_value = 1'b0;
    repeat (20) step();
    clk_en_value = 1'b1;
    repeat (2) step();

    run_session(PROFILE_SATURATE, 16);
    run_session(PROFILE_RANDOM, 24);
    run_session(PROFILE_ONE_ZERO, 16);
    run_session(PROFILE_ROUND, 24);

    if (read_plan.size() != 0 || bias_read_plan.size() != 0 || acc_plan.size() != 0 ||
        q_plan.size() != 0)
      fail("expected traffic left over");
    if (n_empty_l2 == 0) fail("no layer two in an empty period");
    if (n_one_zero == 0) fail("no crossing with exactly one zero hidden value");
    if (n_split_rows == 0) fail("no layer-two row with one zero half");
    if (n_wt_ded == 0 || n_bias_ded == 0) fail("no uncorrectable word injected");
    if (tb_encoder_model::ties == 0) fail("no rounding tie");

    $display("reads %0d skipped %0d split rows %0d one-zero crossings %0d hidden zeros %0d",
             n_reads, n_skipped, n_split_rows, n_one_zero, n_hidden_zero);
    $display(
        "latent beats %0d saturated values %0d ties %0d weight ded %0d bias ded %0d stretched %0d",
        n_l2_beats, n_sat_q, tb_encoder_model::ties, n_wt_ded, n_bias_ded, n_stretched);
    $display("empty beats %0d layer twos in an empty period %0d", n_empty, n_empty_l2);
    verdict_given = 1'b1;
    if (errors == 0) begin
      $display("RESULT: PASS");
      $finish;
    end else begin
      $display("RESULT: FAIL");
      $fatal(1, "%0d errors", errors);
    end
  end

endmodule
