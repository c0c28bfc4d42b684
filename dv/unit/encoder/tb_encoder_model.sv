// Reference encoder and weight layout for the unit testbench
package tb_encoder_model_pkg;

  localparam int MAX_IN = 64;
  localparam int HIDDEN = 32;
  localparam int MAX_Z = 16;
  localparam int PERIOD = 10;

  // Weight store slices
  localparam int WEIGHT_SLICES = 32;
  localparam int WEIGHT_WORDS  = 10;
  localparam int BIAS_SLICES   = 8;
  localparam int BIAS_WORDS    = 6;

  typedef struct {
    int bias;
    int mult;
    int shift;
    bit relu;
  } tb_bias_t;

  class tb_encoder_model;
    int channels;
    int latent;
    int w1[HIDDEN][MAX_IN];
    int w2[MAX_Z][HIDDEN];
    tb_bias_t bias1[HIDDEN];
    tb_bias_t bias2[MAX_Z];

    static int ties = 0;  // unsaturated results that were exactly between two values

    function new(int n_channels, int n_latent);
      channels = n_channels;
      latent   = n_latent;
    endfunction

    // Requantization in plain integer arithmetic
    static function int requantize(longint acc, tb_bias_t b);
      longint t;
      longint p;
      longint d;
      longint q;
      longint rem;
      t = acc + longint'(b.bias);
      if (t > 64'sd8388607) t = 64'sd8388607;
      if (t < -64'sd8388608) t = -64'sd8388608;
      if (b.relu && t < 0) t = 0;
      p   = t * longint'(b.mult);
      d   = longint'(1) << b.shift;
      q   = p / d;
      rem = p - q * d;
      if (rem < 0) begin
        q   = q - 1;
        rem = rem + d;
      end
      if (2 * rem == d && q >= -128 && q < 127) ties++;
      if (2 * rem > d || (2 * rem == d && q % 2 != 0)) q = q + 1;
      if (q > 127) q = 127;
      if (q < -128) q = -128;
      return int'(q);
    endfunction

    function void layer_one(input int act[MAX_IN], output longint acc[HIDDEN],
                            output int h[HIDDEN]);
      for (int j = 0; j < HIDDEN; j++) begin
        acc[j] = 0;
        for (int i = 0; i < channels; i++) acc[j] += longint'(w1[j][i]) * longint'(act[i]);
        h[j] = requantize(acc[j], bias1[j]);
      end
    endfunction

    function void layer_two(input int h[HIDDEN], output longint acc[MAX_Z], output int z[MAX_Z]);
      for (int k = 0; k < MAX_Z; k++) begin
        acc[k] = 0;
        z[k]   = 0;
        if (k < latent) begin
          for (int i = 0; i < HIDDEN; i++) acc[k] += longint'(w2[k][i]) * longint'(h[i]);
          z[k] = requantize(acc[k], bias2[k]);
        end
      end
    endfunction

    // Store words of a weight slice and a bias slice
    function bit [63:0] weight_word(int slice, int word, bit [63:0] filler);
      int        r;
      int        g;
      bit [63:0] data;
      r    = slice / 4;
      g    = slice % 4;
      data = filler;
      for (int k = 0; k < 8; k++) begin
        if (word < channels / 8) begin
          data[8*k+:8] = 8'(w1[8*g+k][8*word+r]);
        end else if (word == 8 || word == 9) begin
          int c;
          int o;
          int i;
          c = word - 8;
          o = (g < 2) ? 8 * g + k : 8 * (g - 2) + k;
          i = (g < 2) ? 16 * c + r : 16 * c + 8 + r;
          if (o < latent) data[8*k+:8] = 8'(w2[o][i]);
        end
      end
      return data;
    endfunction

    function bit [63:0] bias_word(int lane, int word, bit [63:0] filler);
      tb_bias_t b;
      bit [63:0] data;
      data = filler;
      if (word < 4) begin
        b = bias1[8*word+lane];
      end else if (8 * (word - 4) + lane < latent) begin
        b = bias2[8*(word-4)+lane];
      end else begin
        return data;
      end
      data[23:0]  = 24'(b.bias);
      data[39:24] = 16'(b.mult);
      data[44:40] = 5'(b.shift);
      data[45]    = b.relu;
      return data;
    endfunction

  endclass

endpackage
