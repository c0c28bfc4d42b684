// Output frames checked against the frame format, apart from the model

  typedef struct {
    int ped[64];
    int gain[64];
    int qoffset;
    int zs_thr;
    int thr_hi;
    int thr_lo;
  } op_config_t;

  bit  op_watch;
  bit  op_raw_check;
  bit  op_prescale_one;
  bit [7:0] op_lane_en;

  // Configuration versions in write order. Frames that start before op_change_cycle
  // use version op_first, frames from op_settle_cycle on the last one, and frames in
  // between any of them, in order. Pedestals and gains apply as the lane words arrive
  // and the other registers later, so the two groups are matched to versions apart.
  op_config_t op_versions[$];
  int  op_first;
  int  op_least;
  int  op_least_calibration;
  int  op_change_cycle;
  int  op_settle_cycle;

  int  op_frames_checked;
  int  op_short_checked;
  int  op_raw_frames;
  int  op_window_frames;
  int  op_late_versions;
  int  op_high_bits;
  int  op_low_bits;
  int  op_truncated;
  int  op_seen_differing;
  int  op_model_differs[string];
  string op_window_label;
  string op_window_log;
  int  op_dumps;
  int  op_model_dumps;
  int  op_scores[$];
  int  op_saturated;

  logic [15:0] op_words[40];
  int  op_lanes;
  int  op_previous_lanes;
  int  op_cycles;
  bit  op_in_frame;
  // The watch can start in mid-frame, so the idle check waits for the first start of frame
  bit  op_synced;
  logic [1:0] op_trig_bits;

  function automatic int op_bitlen(int value);
    int length = 0;
    while (value != 0) begin
      length++;
      value = value >>> 1;
    end
    return length;
  endfunction

  function automatic int op_calibrate(int raw, int ped, int gain);
    longint energy = raw > ped ? longint'(raw) - longint'(ped) : 0;
    energy = (energy * gain + 128) >>> 8;
    return energy > 65535 ? 65535 : int'(energy);
  endfunction

  // Quotient E / 2^e rounded half to even, before the limit of 127
  function automatic int op_round(int energy, int shift);
    int quotient;
    int remainder;
    int half;
    if (shift == 0) return energy;
    quotient = energy >>> shift;
    remainder = energy & ((1 << shift) - 1);
    half = 1 << (shift - 1);
    if (remainder > half || (remainder == half && quotient[0])) quotient++;
    return quotient;
  endfunction

  function automatic int op_exponent(int sum, int qoffset);
    int e = op_bitlen(sum) - 7 - qoffset;
    return e < 0 ? 0 : (e > 15 ? 15 : e);
  endfunction

  // Raw energies of the crossing with this BX, if the senders still hold exactly one
  function automatic bit op_find_raw(int bx, output logic [15:0] raw[64]);
    int found = 0;
    foreach (lanes.sent[index])
      if (int'(lanes.sent[index].bx) == bx) begin
        raw = lanes.sent[index].energy;
        found++;
      end
    return found == 1;
  endfunction

  function automatic void op_energies(input logic [15:0] raw[64], input op_config_t config_version,
                                      input logic [7:0] error_mask, output int energy[64]);
    for (int ch = 0; ch < 64; ch++) begin
      int lane = ch / 8;
      energy[ch] = 0;
      if (ch < int'(CHANNELS) && op_lane_en[lane] && !error_mask[lane])
        energy[ch] = op_calibrate(int'(raw[ch]), config_version.ped[ch], config_version.gain[ch]);
    end
  endfunction

  // Payload, header flags and trigger bits of a full frame against one configuration
  function automatic bit op_matches(op_config_t config_version, bit have_raw, logic [15:0] raw[64], int n,
                                    output string why);
    int mode = int'(op_words[1][7:6]);
    logic [7:0] error_mask = op_words[1][15:8];
    int energy[64];
    int last = 10 * n - 2;
    why = "";
    if (have_raw) op_energies(raw, config_version, error_mask, energy);

    if (mode == 0) begin
      int score = int'(op_words[10]) | (int'(op_words[11][3:0]) << 16);
      int sum = int'(op_words[12]) | (int'(op_words[13][5:0]) << 16);
      int exponent = int'(op_words[11][13:10]);
      bit high = op_words[11][15];
      bit low = op_words[11][14];
      if (high != (score >= config_version.thr_hi)) begin
        why = $sformatf("high bit %0b with score %0d and THR_HI %0d", high, score, config_version.thr_hi);
        return 0;
      end
      if (op_prescale_one && low != (score >= config_version.thr_lo)) begin
        why = $sformatf("low bit %0b with score %0d, THR_LO %0d and every crossing selected", low, score,
                        config_version.thr_lo);
        return 0;
      end
      if (exponent != op_exponent(sum, config_version.qoffset)) begin
        why = $sformatf("exponent %0d for module sum %0d and QOFFSET %0d", exponent, sum, config_version.qoffset);
        return 0;
      end
      if (have_raw) begin
        int expected_sum = 0;
        bit saturated = 0;
        for (int ch = 0; ch < int'(CHANNELS); ch++) expected_sum += energy[ch];
        expected_sum &= (1 << 22) - 1;
        if (sum != expected_sum) begin
          why = $sformatf("module sum %0d, calibrated energies give %0d", sum, expected_sum);
          return 0;
        end
        for (int ch = 0; ch < int'(CHANNELS); ch++)
          if (op_round(energy[ch], exponent) > 127) saturated = 1;
        if (op_words[1][1] != saturated) begin
          why = $sformatf("saturation flag %0b, activations give %0b", op_words[1][1], saturated);
          return 0;
        end
      end
      return 1;
    end

    if (mode == 1) begin
      int hits = int'(op_words[2]);
      int kept = hits < 10 * n - 8 ? hits : 10 * n - 8;
      int position = 7;
      for (int ch = 0; ch < int'(CHANNELS) && position < 7 + kept; ch++)
        if (op_words[3 + ch / 16][ch % 16] && int'(op_words[position++]) <= config_version.zs_thr) begin
          why = $sformatf("hit energy %0d at or below ZS_THR %0d", op_words[position - 1], config_version.zs_thr);
          return 0;
        end
      if (have_raw) begin
        int count = 0;
        position = 7;
        for (int ch = 0; ch < int'(CHANNELS); ch++) begin
          bit hit = energy[ch] > config_version.zs_thr;
          if (op_words[3 + ch / 16][ch % 16] != hit) begin
            why = $sformatf("channel %0d hit %0b, energy %0d against ZS_THR %0d", ch, op_words[3 + ch / 16][ch % 16],
                            energy[ch], config_version.zs_thr);
            return 0;
          end
          if (hit) begin
            count++;
            if (position <= last && position < 7 + kept && int'(op_words[position++]) != energy[ch]) begin
              why = $sformatf("energy of channel %0d is %0d, calibration gives %0d", ch, op_words[position - 1],
                              energy[ch]);
              return 0;
            end
          end
        end
        if (count != hits) begin
          why = $sformatf("%0d hits, calibration gives %0d", hits, count);
          return 0;
        end
      end
      return 1;
    end

    if (mode == 2 && have_raw) begin
      bit taken[64];
      logic [79:0] numbers = {op_words[18], op_words[17], op_words[16], op_words[15], op_words[14]};
      for (int k = 0; k < 12; k++) begin
        int best = -1;
        for (int ch = 0; ch < int'(CHANNELS); ch++)
          if (!taken[ch] && (best < 0 || energy[ch] > energy[best])) best = ch;
        taken[best] = 1;
        if (int'(op_words[2 + k]) != energy[best] || int'(numbers[6*k+:6]) != best) begin
          why = $sformatf("entry %0d is channel %0d energy %0d, calibration gives channel %0d energy %0d", k,
                          numbers[6*k+:6], op_words[2 + k], best, energy[best]);
          return 0;
        end
      end
    end
    return 1;
  endfunction

  // Rules that hold whatever the configuration
  function automatic void op_check_form(int n, bit is_short, int now);
    int mode = int'(op_words[1][7:6]);
    int bx = int'(op_words[0][11:0]);
    int words = is_short ? 2 * n : 10 * n;
    logic [15:0] crc = 16'hFFFF;
    string where = $sformatf("frame bx %0d ending cycle %0d", bx, now);

    for (int i = 0; i < words - 1; i++) crc = crc16_word(crc, op_words[i]);
    sae_checks::check(crc == op_words[words - 1], $sformatf("%s: CRC %h, words give %h", where, op_words[words - 1],
                                                           crc));
    sae_checks::check(op_words[0][15:12] == 4'h5 && bx < ORBIT_LEN,
                      $sformatf("%s: header %h", where, op_words[0]));
    sae_checks::check(int'(op_words[1][5:4]) == n - 2,
                      $sformatf("%s: lane count field %0d on %0d lanes", where, op_words[1][5:4], n));
    sae_checks::check(int'(op_trig_bits) == (mode == 0 ? int'(op_words[11][15:14]) : 0),
                      $sformatf("%s: trigger port bits %0d in mode %0d", where, op_trig_bits, mode));

    if (is_short) begin
      sae_checks::check(mode == 3 && (op_words[1] & 16'hFF0F) == 0, $sformatf("%s: short frame word 1 %h", where,
                                                                                op_words[1]));
      for (int i = 2; i < words - 1; i++)
        sae_checks::check(op_words[i] == 0, $sformatf("%s: short frame word %0d is %h", where, i, op_words[i]));
      sae_checks::check(op_previous_lanes == 0 || n == op_previous_lanes,
                        $sformatf("%s: short frame on %0d lanes after a frame on %0d", where, n, op_previous_lanes));
      op_short_checked++;
      return;
    end

    sae_checks::check(mode != 3, $sformatf("%s: full frame in mode 3", where));
    sae_checks::check((op_words[1][15:8] >> N_LANES) == 0,
                      $sformatf("%s: lane error mask %h above lane %0d", where, op_words[1][15:8], N_LANES - 1));
    if (mode != 0)
      sae_checks::check(op_words[1][3] == 0 && op_words[1][1] == 0,
                        $sformatf("%s: weight or saturation flag in mode %0d, word 1 %h", where, mode, op_words[1]));

    if (mode == 0) begin
      int score = 0;
      for (int k = 0; k < 16; k++) begin
        int z = k % 2 != 0 ? int'($signed(op_words[2 + k / 2][15:8])) : int'($signed(op_words[2 + k / 2][7:0]));
        if (k >= int'(LATENT))
          sae_checks::check(z == 0, $sformatf("%s: latent value %0d is %0d beyond latent %0d", where, k, z, LATENT));
        score += z * z;
      end
      sae_checks::check(int'(op_words[10]) == (score & 16'hFFFF) && int'(op_words[11][3:0]) == score >> 16,
                        $sformatf("%s: score words %h %h, latent values give %0d", where, op_words[10],
                                  op_words[11], score));
      sae_checks::check(op_words[13][15:6] == 0, $sformatf("%s: module sum word %h", where, op_words[13]));
      for (int i = 14; i < words - 1; i++)
        sae_checks::check(op_words[i] == 0, $sformatf("%s: encoder padding word %0d is %h", where, i, op_words[i]));
      op_scores.push_back(score);
      if (op_scores.size() > 200) void'(op_scores.pop_front());
      op_high_bits += op_words[11][15];
      op_low_bits += op_words[11][14];
      op_saturated += op_words[1][1];
    end

    if (mode == 1) begin
      int hits = int'(op_words[2]);
      int mapped = 0;
      int room = 10 * n - 8;
      int kept = hits < room ? hits : room;
      for (int w = 3; w <= 6; w++)
        for (int b = 0; b < 16; b++)
          if (op_words[w][b]) begin
            mapped++;
            sae_checks::check(16 * (w - 3) + b < int'(CHANNELS),
                              $sformatf("%s: hit map bit of channel %0d", where, 16 * (w - 3) + b));
          end
      sae_checks::check(hits == mapped && hits <= int'(CHANNELS),
                        $sformatf("%s: hit count %0d, hit map holds %0d", where, hits, mapped));
      sae_checks::check(op_words[1][2] == (hits > room),
                        $sformatf("%s: truncation flag %0b with %0d hits and room for %0d", where, op_words[1][2],
                                  hits, room));
      for (int i = 7 + kept; i < words - 1; i++)
        sae_checks::check(op_words[i] == 0, $sformatf("%s: zero-suppression padding word %0d is %h", where, i,
                                                      op_words[i]));
      op_truncated += op_words[1][2];
    end

    if (mode == 2) begin
      logic [79:0] numbers = {op_words[18], op_words[17], op_words[16], op_words[15], op_words[14]};
      bit used[64];
      for (int k = 0; k < 12; k++) begin
        int channel = int'(numbers[6*k+:6]);
        sae_checks::check(channel < int'(CHANNELS) && !used[channel],
                          $sformatf("%s: top-12 entry %0d names channel %0d", where, k, channel));
        if (channel < 64) used[channel] = 1;
        if (k > 0) begin
          int previous = int'(numbers[6*(k-1)+:6]);
          sae_checks::check(op_words[2 + k] < op_words[1 + k] ||
                            (op_words[2 + k] == op_words[1 + k] && channel > previous),
                            $sformatf("%s: top-12 entry %0d (channel %0d, %0d) after channel %0d, %0d", where, k,
                                      channel, op_words[2 + k], previous, op_words[1 + k]));
        end
      end
      for (int i = 19; i < words - 1; i++)
        sae_checks::check(op_words[i] == 0, $sformatf("%s: top-12 padding word %0d is %h", where, i, op_words[i]));
    end
  endfunction

  // Configuration versions that explain a full frame, earliest first
  function automatic void op_check_config(int start, int now);
    int bx = int'(op_words[0][11:0]);
    int low = op_least;
    int low_calibration = op_least_calibration;
    int high = op_versions.size() - 1;
    logic [15:0] raw[64];
    bit have_raw = op_raw_check && op_find_raw(bx, raw);
    string why;
    string first_why = "";
    if (start >= op_settle_cycle) begin
      low = high;
      low_calibration = high;
    end else if (start < op_change_cycle) begin
      high = op_first;
    end
    if (have_raw) op_raw_frames++;
    if (high > low || high > low_calibration) op_window_frames++;
    for (int v = low; v <= high; v++)
      for (int u = low_calibration; u <= high; u++) begin
        op_config_t values = op_versions[v];
        values.ped = op_versions[u].ped;
        values.gain = op_versions[u].gain;
        if (op_matches(values, have_raw, raw, op_lanes, why)) begin
          if (v > op_least || u > op_least_calibration) op_late_versions++;
          op_least = v;
          op_least_calibration = u;
          return;
        end else begin
          first_why = {first_why, $sformatf(" [%0d, calibration %0d] %s", v, u, why)};
        end
      end
    sae_checks::check(0, $sformatf("frame bx %0d ending cycle %0d, configuration versions %0d to %0d:%s", bx,
                                   now, low, high, first_why));
    if (op_dumps < 4) $display("  writes of the change:%s", op_window_log);
    if (op_dumps < 4) begin
      string text = "";
      int energy[64];
      op_dumps++;
      for (int i = 0; i < 10 * op_lanes; i++) text = {text, $sformatf(" %h", op_words[i])};
      $display("  frame:%s", text);
      if (have_raw)
        for (int v = low; v <= high; v++) begin
          op_energies(raw, op_versions[v], op_words[1][15:8], energy);
          text = "";
          for (int ch = 0; ch < int'(CHANNELS); ch++) text = {text, $sformatf(" %0d", energy[ch])};
          $display("  energies of version %0d:%s", v, text);
        end
    end
  endfunction

  // The scoreboard has counted this cycle already, so now is the model's number of it
  always @(negedge clk) begin
    int now;
    #1.5ns;
    now = cycle - 1;
    if (op_watch && running && change_differing_frames != op_seen_differing) begin
      op_seen_differing = change_differing_frames;
      op_model_differs[op_window_label]++;
      if (op_model_differs[op_window_label] == 1 && op_model_dumps < 20) begin
        op_model_dumps++;
        $display("  cycle %0d: frame bx %0d differs from the model after%s", now, expected_bx, op_window_log);
      end
    end
    if (op_watch && running) begin
      sae_checks::check(trig_valid == out_sof && (trig_valid || (trig_bits == 0 && trig_bx == 0)),
                        $sformatf("cycle %0d: trigger valid %0b bits %0d bx %0d with sof %0b", now, trig_valid,
                                  trig_bits, trig_bx, out_sof));
      if (out_sof) begin
        op_in_frame = 1;
        op_synced = 1;
        op_lanes = $countones(out_valid);
        op_cycles = 0;
        op_trig_bits = trig_bits;
        sae_checks::check(op_lanes >= 2 && op_lanes <= 4 && out_valid == 4'((1 << op_lanes) - 1),
                          $sformatf("cycle %0d: frame starts with valid %b", now, out_valid));
        sae_checks::check(trig_bx == out_data[0][11:0], $sformatf("cycle %0d: trigger bx %0d with frame bx %0d",
                                                                 now, trig_bx, out_data[0][11:0]));
      end
      if (op_in_frame) begin
        sae_checks::check(out_valid == 4'((1 << op_lanes) - 1),
                          $sformatf("cycle %0d: valid %b inside a frame on %0d lanes", now, out_valid, op_lanes));
        for (int lane = 0; lane < 4; lane++)
          if (lane < op_lanes) op_words[op_cycles * op_lanes + lane] = out_data[lane];
          else sae_checks::check(out_data[lane] == 0, $sformatf("cycle %0d: unused lane %0d carries %h", now, lane,
                                                               out_data[lane]));
        op_cycles++;
        if (out_eof) begin
          bit is_short;
          is_short = op_cycles == 2;
          sae_checks::check(op_cycles == 2 || op_cycles == 10, $sformatf("cycle %0d: frame of %0d cycles", now,
                                                                         op_cycles));
          op_check_form(op_lanes, is_short, now);
          if (!is_short && op_versions.size() > 0) op_check_config(now - op_cycles + 1, now);
          op_frames_checked++;
          op_previous_lanes = op_lanes;
          op_in_frame = 0;
        end
      end else if (op_synced) begin
        sae_checks::check(out_valid == 0 && out_data == 0 && !out_eof,
                          $sformatf("cycle %0d: lanes between frames valid %b data %h eof %0b", now, out_valid,
                                    out_data, out_eof));
      end
    end
  end
