// Reference model of the output frames and the bypass formats
package tb_output_model;
  import sae_pkg::bx_t;
  import sae_pkg::seq_t;
  import sae_pkg::sae_mode_e;
  import sae_pkg::MODE_ENCODER;
  import sae_pkg::MODE_ZERO_SUP;
  import sae_pkg::MODE_TOP12;

`ifndef SAE_TB_CHANNELS
  `define SAE_TB_CHANNELS 64
`endif
`ifndef SAE_TB_LATENT
  `define SAE_TB_LATENT 16
`endif

  localparam int unsigned CHANNELS = `SAE_TB_CHANNELS;
  localparam int unsigned LATENT = `SAE_TB_LATENT;

  // Frame and trigger timing
  localparam int unsigned LATENCY   = 62;
  localparam int unsigned ORBIT_LEN = 3564;

  // Field widths of the frame
  localparam int unsigned INPUT_LANES  = 8;
  localparam int unsigned OUTPUT_LANES = 4;
  localparam int unsigned LATENT_SLOTS = 16;
  localparam int unsigned EXPONENT_W   = 4;
  localparam int unsigned MODULE_SUM_W = 22;
  localparam int unsigned SCORE_W      = 20;

  typedef struct {
    int unsigned             period_len;
    int unsigned             last_cycle;
    bx_t                     bx;
    seq_t                    seq;
    sae_mode_e               mode;
    int unsigned             lanes;
    logic [INPUT_LANES-1:0]  lane_err;
    logic                    realign;
    logic [EXPONENT_W-1:0]   exponent;
    logic [MODULE_SUM_W-1:0] module_sum;
    logic                    saturated;
    logic [15:0]             energy[CHANNELS];
    logic [7:0]              latent[LATENT_SLOTS];
    logic [SCORE_W-1:0]      score;
    logic [1:0]              trig;
    logic                    ded;
    int unsigned             enc_delay;
    bit                      drop_record;  // encoder or bypass record never sent
    int                      thr_beat;  // beat whose comparison sees thr_next, -1 for none
    logic [15:0]             thr_next;
  } crossing_t;

  function automatic logic [15:0] crc_bitwise(logic [15:0] words[$], int unsigned count);
    logic [15:0] crc = 16'hFFFF;
    for (int w = 0; w < int'(count); w++) begin
      for (int b = 15; b >= 0; b--) begin
        logic feedback = crc[15] ^ words[w][b];
        crc = {crc[14:0], 1'b0};
        if (feedback) crc = crc ^ 16'h1021;
      end
    end
    return crc;
  endfunction

  // Channels of the twelve largest energies, ties to the lower channel
  function automatic void top12(const ref crossing_t x, output int channel[12]);
    bit taken[CHANNELS];
    for (int k = 0; k < 12; k++) begin
      int best = -1;
      for (int c = 0; c < CHANNELS; c++) begin
        if (!taken[c] && (best < 0 || x.energy[c] > x.energy[best])) best = c;
      end
      taken[best] = 1;
      channel[k]  = best;
    end
  endfunction

  // Mode field of word 1, from its own table rather than a cast of the mode type
  function automatic logic [1:0] mode_field(sae_mode_e mode);
    case (mode)
      MODE_ENCODER:  return 2'd0;
      MODE_ZERO_SUP: return 2'd1;
      MODE_TOP12:    return 2'd2;
      default:       return 2'd3;
    endcase
  endfunction

  function automatic void frame(const ref crossing_t x, input logic [15:0] threshold,
                                output logic [15:0] words[$]);
    int unsigned        n = x.lanes;
    int unsigned        size = 10 * n;
    int unsigned        capacity = size - 8;
    logic        [15:0] payload             [$];
    logic               truncated = 0;
    logic               ded = 0;

    if (x.drop_record && x.mode == MODE_ENCODER) begin
      for (int k = 0; k < 8; k++) payload.push_back('0);
      payload.push_back('0);
      payload.push_back({2'b00, x.exponent, 10'd0});
      payload.push_back(x.module_sum[15:0]);
      payload.push_back({10'd0, x.module_sum[21:16]});
    end else if (x.drop_record) begin
      // bypass payload reads as zero
    end else
      case (x.mode)
        MODE_ENCODER: begin
          logic [7:0] z[LATENT_SLOTS];
          for (int k = 0; k < LATENT_SLOTS; k++) z[k] = (k < int'(LATENT)) ? x.latent[k] : '0;
          for (int k = 0; k < 8; k++) payload.push_back({z[2*k+1], z[2*k]});
          payload.push_back(x.score[15:0]);
          payload.push_back({x.trig, x.exponent, 6'd0, x.score[19:16]});
          payload.push_back(x.module_sum[15:0]);
          payload.push_back({10'd0, x.module_sum[21:16]});
          ded = x.ded;
        end
        MODE_ZERO_SUP: begin
          logic [63:0] map = '0;
          int hits = 0;
          logic [15:0] list[$];
          for (int c = 0; c < CHANNELS; c++) begin
            if (x.energy[c] > threshold) begin
              map[c] = 1;
              hits++;
              list.push_back(x.energy[c]);
            end
          end
          payload.push_back(16'(hits));
          for (int w = 0; w < 4; w++) payload.push_back(map[16*w+:16]);
          for (int h = 0; h < hits && h < int'(capacity); h++) payload.push_back(list[h]);
          truncated = hits > int'(capacity);
        end
        default: begin
          int channel[12];
          logic [79:0] packed_channels = '0;
          top12(x, channel);
          for (int k = 0; k < 12; k++) begin
            payload.push_back(x.energy[channel[k]]);
            packed_channels[6*k+:6] = 6'(channel[k]);
          end
          for (int w = 0; w < 5; w++) payload.push_back(packed_channels[16*w+:16]);
        end
      endcase

    words = {};
    words.push_back({4'h5, x.bx});
    words.push_back({x.lane_err, mode_field(x.mode), 2'(n - 2), ded, truncated, x.saturated, x.realign});
    for (int w = 2; w < int'(size) - 1; w++) begin
      words.push_back(w - 2 < payload.size() ? payload[w-2] : 16'd0);
    end
    words.push_back(crc_bitwise(words, size - 1));
  endfunction

endpackage
