// Sigtuna-AE shared definitions
package sae_pkg;

  // ---------------------------------------------------------------------------
  // Build configuration
  // ---------------------------------------------------------------------------

  typedef struct packed {
    int unsigned n_channels;      // 32, 48 or 64
    int unsigned n_latent;        // 8, 12 or 16
    int unsigned acc_width;       // accumulator width
    int unsigned orbit_len;       // crossings per orbit
    int unsigned queue_depth;     // slow-control order queues, per direction
    int unsigned lock_good;       // reset value of the lock threshold
    int unsigned lock_bad;        // reset value of the unlock threshold
    int unsigned latency;         // L, last input word to last frame word
    int unsigned scrub_interval;  // reset value, cycles per scrubbed word
  } sae_cfg_t;

  function automatic sae_cfg_t sae_build(int unsigned channels, int unsigned latent);
    sae_cfg_t cfg;
    cfg.n_channels     = channels;
    cfg.n_latent       = latent;
    cfg.acc_width      = 24;
    cfg.orbit_len      = 3564;
    cfg.queue_depth    = 4;
    cfg.lock_good      = 4;
    cfg.lock_bad       = 4;
    cfg.latency        = 62;
    cfg.scrub_interval = 2;
    return cfg;
  endfunction

  localparam sae_cfg_t SAE_CFG_DEFAULT = sae_build(64, 16);

  function automatic int unsigned n_in_lanes(sae_cfg_t cfg);
    return cfg.n_channels / 8;
  endfunction

  // ---------------------------------------------------------------------------
  // Fixed dimensions
  // ---------------------------------------------------------------------------

  localparam int unsigned PERIOD = 10;  // cycles per crossing
  localparam int unsigned MAX_LANES = 8;  // input lanes of the largest build
  localparam int unsigned LANE_WORDS = 10;  // words per lane frame
  localparam int unsigned LANE_CHANNELS = 8;  // energies per lane frame
  localparam int unsigned OUT_LANES = 4;
  localparam int unsigned ROWS = 8;
  localparam int unsigned COLS = 32;
  localparam int unsigned N_HIDDEN = 32;
  localparam int unsigned MAX_LATENT = 16;
  localparam int unsigned GROUPS = COLS / 8;  // column groups per row
  localparam int unsigned WT_SLICES = ROWS * GROUPS;  // 32
  localparam int unsigned BIAS_SLICES = 8;
  localparam int unsigned SLICES = WT_SLICES + BIAS_SLICES;
  localparam int unsigned WT_WORDS = 10;  // words per weight slice
  localparam int unsigned BIAS_WORDS = 6;  // words per bias slice
  localparam int unsigned L2_FIRST_WORD = 8;  // words 8 and 9 feed layer two
  localparam int unsigned DESKEW_SLOTS = 8;
  localparam int unsigned WINDOW = 4;  // crossings of lead allowed

  localparam int unsigned BX_W = 12;
  localparam int unsigned ORBIT_W = 32;
  localparam int unsigned PHASE_W = 4;
  localparam int unsigned SEQ_W = 3;
  localparam int unsigned ENERGY_W = 16;
  localparam int unsigned PSUM_W = 19;  // sum of eight energies
  localparam int unsigned SUM_W = 22;  // module sum
  localparam int unsigned EXP_W = 4;
  localparam int unsigned ACT_W = 8;
  localparam int unsigned PED_W = 16;
  localparam int unsigned GAIN_W = 12;
  localparam int unsigned QOFF_W = 4;
  localparam int unsigned SCORE_W = 20;
  localparam int unsigned BIAS_W = 24;
  localparam int unsigned MULT_W = 16;
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned DATA_W = 64;  // SECDED data bits
  localparam int unsigned CHECK_W = 8;
  localparam int unsigned CODE_W = DATA_W + CHECK_W;  // 72

  localparam logic [3:0] LANE_PATTERN = 4'hA;  // lane header alignment pattern
  localparam logic [3:0] FRAME_SYNC = 4'h5;  // output header sync pattern
  localparam logic [15:0] CRC_INIT = 16'hFFFF;
  localparam logic [15:0] CRC_POLY = 16'h1021;

  typedef logic [BX_W-1:0] bx_t;
  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [ENERGY_W-1:0] energy_t;
  typedef logic [ACT_W-1:0] act_t;
  typedef logic [CODE_W-1:0] codeword_t;
  typedef logic [DATA_W-1:0] dataword_t;

  // ---------------------------------------------------------------------------
  // Named states and codes
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    FC_ORBIT_ZERO = 2'd0,
    FC_RESYNC     = 2'd1,
    FC_LINK_RESET = 2'd2,
    FC_BANK_SWAP  = 2'd3
  } sae_fc_e;

  typedef enum logic [1:0] {
    MODE_ENCODER  = 2'd0,
    MODE_ZERO_SUP = 2'd1,
    MODE_TOP12    = 2'd2,
    MODE_RESERVED = 2'd3
  } sae_mode_e;

  typedef enum logic [1:0] {
    RESP_OKAY   = 2'b00,
    RESP_EXOKAY = 2'b01,
    RESP_SLVERR = 2'b10,
    RESP_DECERR = 2'b11
  } sae_resp_e;

  // ---------------------------------------------------------------------------
  // Slow-control child channels
  // ---------------------------------------------------------------------------

  localparam int unsigned CSR_ADDR_W = 16;
  localparam int unsigned CSR_DATA_W = 32;

  typedef logic [CSR_ADDR_W-1:0] csr_addr_t;
  typedef logic [CSR_DATA_W-1:0] csr_data_t;

  typedef struct packed {csr_addr_t addr;} sae_rd_req_t;

  typedef struct packed {
    csr_data_t data;
    sae_resp_e resp;
  } sae_rd_rsp_t;

  typedef struct packed {
    csr_addr_t  addr;
    csr_data_t  data;
    logic [3:0] strb;
  } sae_wr_req_t;

  typedef struct packed {sae_resp_e resp;} sae_wr_rsp_t;

  // Decoder children, in address order
  typedef enum logic [2:0] {
    CHILD_GLOBAL = 3'd0,
    CHILD_TIMING = 3'd1,
    CHILD_LINK   = 3'd2,
    CHILD_CALIB  = 3'd3,
    CHILD_TRIG   = 3'd4,
    CHILD_WEIGHT = 3'd5
  } sae_child_e;

  localparam int unsigned N_CHILDREN = 6;

  // Region bases (low 16 address bits)
  localparam csr_addr_t REGION_GLOBAL = 16'h0000;  // size 0x400
  localparam csr_addr_t REGION_UPSET = 16'h0400;  // size 0x400, served by the global child
  localparam csr_addr_t REGION_TIMING = 16'h0800;  // size 0x400
  localparam csr_addr_t REGION_LINK = 16'h1000;  // size 0x400
  localparam csr_addr_t REGION_CALIB = 16'h1400;  // size 0x400
  localparam csr_addr_t REGION_TRIG = 16'h1800;  // size 0x400
  localparam csr_addr_t REGION_WEIGHT = 16'h2000;  // size 0x400
  localparam csr_addr_t REGION_BANK0 = 16'h8000;  // size 0x2000, served by the weight child
  localparam csr_addr_t REGION_BANK1 = 16'hA000;  // size 0x2000, served by the weight child

  // Global registers (offsets within REGION_GLOBAL)
  localparam csr_addr_t REG_ID = 16'h000;
  localparam csr_addr_t REG_BUILD = 16'h004;
  localparam csr_addr_t REG_MODE = 16'h008;
  localparam csr_addr_t REG_OUT_LANES = 16'h00C;
  localparam csr_addr_t REG_LANE_EN = 16'h010;
  localparam csr_addr_t REG_CLK_EN = 16'h014;
  localparam csr_addr_t REG_SWAP = 16'h018;
  localparam csr_addr_t REG_STATUS = 16'h01C;
  localparam csr_addr_t REG_SCRATCH = 16'h020;

  localparam logic [31:0] SAE_ID_VALUE = 32'h5341_4531;  // "SAE1"
  localparam logic [7:0] SAE_VERSION = 8'd1;

  // Upset counters (offsets within REGION_UPSET), one per unit
  typedef enum logic [3:0] {
    UNIT_GLOBAL  = 4'd0,
    UNIT_TIMING  = 4'd1,
    UNIT_LINK    = 4'd2,
    UNIT_CALIB   = 4'd3,
    UNIT_DESKEW  = 4'd4,
    UNIT_QUANT   = 4'd5,
    UNIT_ENCODER = 4'd6,
    UNIT_WEIGHT  = 4'd7,
    UNIT_REQUANT = 4'd8,
    UNIT_TRIGGER = 4'd9,
    UNIT_BYPASS  = 4'd10,
    UNIT_FORMAT  = 4'd11,
    UNIT_DECODER = 4'd12
  } sae_unit_e;

  localparam int unsigned N_UNITS = 13;

  localparam logic [3:0] NO_CHILD = 4'hF;

  // Child that serves a low address, or NO_CHILD
  function automatic logic [3:0] csr_decode(csr_addr_t addr);
    logic [3:0] child;
    child = NO_CHILD;
    if (addr[15]) begin
      if (addr[14] == 1'b0) child = 4'(CHILD_WEIGHT);  // 0x8000 to 0xBFFF
    end else if (addr[14:13] == 2'b00) begin
      case (addr[12:10])
        3'd0, 3'd1: child = 4'(CHILD_GLOBAL);  // 0x0000 to 0x07FF
        3'd2:       child = 4'(CHILD_TIMING);  // 0x0800
        3'd4:       child = 4'(CHILD_LINK);  // 0x1000
        3'd5:       child = 4'(CHILD_CALIB);  // 0x1400
        3'd6:       child = 4'(CHILD_TRIG);  // 0x1800
        default:    child = NO_CHILD;
      endcase
    end else if (addr[14:10] == 5'b01000) begin
      child = 4'(CHILD_WEIGHT);  // 0x2000 to 0x23FF
    end
    return child;
  endfunction

  // Timing registers
  localparam csr_addr_t REG_TM_BX = 16'h000;
  localparam csr_addr_t REG_TM_ORBIT = 16'h004;
  localparam csr_addr_t REG_TM_STATUS = 16'h008;
  localparam csr_addr_t REG_TM_OZ_MISS = 16'h00C;
  localparam csr_addr_t REG_TM_ALIGNS = 16'h010;
  localparam csr_addr_t REG_TM_SKIPS = 16'h014;

  // Link registers
  localparam csr_addr_t REG_LK_LOCK_GOOD = 16'h000;
  localparam csr_addr_t REG_LK_LOCK_BAD = 16'h004;
  localparam csr_addr_t REG_LK_STATUS = 16'h008;
  localparam csr_addr_t REG_LK_LANE_BASE = 16'h100;  // + 0x20 * lane
  localparam csr_addr_t REG_LK_LANE_STRIDE = 16'h020;
  localparam csr_addr_t REG_LK_L_STATUS = 16'h000;
  localparam csr_addr_t REG_LK_L_CRC_ERR = 16'h004;
  localparam csr_addr_t REG_LK_L_LOCK_LOSS = 16'h008;
  localparam csr_addr_t REG_LK_L_ALIGN_ERR = 16'h00C;
  localparam csr_addr_t REG_LK_L_OFFSET = 16'h010;

  // Calibration registers
  localparam csr_addr_t REG_CAL_PED_BASE = 16'h000;  // + 4 * channel
  localparam csr_addr_t REG_CAL_GAIN_BASE = 16'h100;  // + 4 * channel
  localparam csr_addr_t REG_CAL_QOFFSET = 16'h200;
  localparam logic [GAIN_W-1:0] GAIN_UNITY = 12'd256;

  // Trigger and bypass registers
  localparam csr_addr_t REG_TR_THR_HI = 16'h000;
  localparam csr_addr_t REG_TR_THR_LO = 16'h004;
  localparam csr_addr_t REG_TR_PRESCALE = 16'h008;
  localparam csr_addr_t REG_TR_CNT_HI = 16'h00C;
  localparam csr_addr_t REG_TR_CNT_LO = 16'h010;
  localparam csr_addr_t REG_TR_ZS_THR = 16'h014;

  // Weight store registers
  localparam csr_addr_t REG_WS_STATUS = 16'h000;
  localparam csr_addr_t REG_WS_SCRUB = 16'h004;
  localparam csr_addr_t REG_WS_CORR0 = 16'h008;
  localparam csr_addr_t REG_WS_CORR1 = 16'h00C;
  localparam csr_addr_t REG_WS_DED0 = 16'h010;
  localparam csr_addr_t REG_WS_DED1 = 16'h014;

  // ---------------------------------------------------------------------------
  // Schedule from the timing unit (voted values)
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic               run;           // low during the added cycles of a stretched period
    logic [PHASE_W-1:0] phase;         // 0 to 9 while run is high
    logic               last;          // phase 9 of a full period: the last input word arrives now
    logic               realign;       // with last: first period after an alignment move
    bx_t                bx;            // crossing of the current period
    seq_t               seq;           // full periods, modulo eight
    logic [ORBIT_W-1:0] orbit;
    seq_t               slot;          // deskew slot, advances with every period, short ones too
    logic               short_end;     // last cycle of a short period
    logic               short_period;  // both cycles of a short period
  } sae_sched_t;

  // Tag of a crossing, sampled when it is read out of the deskew buffer.
  // mode, n_out and valid steer control and are carried in triplicated registers.
  typedef struct packed {
    bx_t                  bx;
    seq_t                 seq;
    sae_mode_e            mode;
    logic [2:0]           n_out;     // output lanes, 2 to 4
    logic [MAX_LANES-1:0] lane_err;
    logic                 realign;
  } sae_tag_t;

  // ---------------------------------------------------------------------------
  // Main path streams
  // ---------------------------------------------------------------------------

  // One input lane after word lock. Energy beats carry the deskew slot chosen at
  // the header. A commit beat follows the CRC word of a good, in-window frame.
  typedef struct packed {
    logic             energy_valid;
    logic [2:0]       word;
    energy_t          energy;
    logic [SEQ_W-1:0] slot;
    logic             commit;
    bx_t              bx;
  } sae_lane_beat_t;

  // Start of a crossing's read: tag and the masked lane partial sums
  typedef struct packed {
    logic                             valid;
    sae_tag_t                         tag;
    logic [MAX_LANES-1:0][PSUM_W-1:0] psum;
  } sae_xing_start_t;

  // Quantized activations, one lane (eight channels) per beat, in channel order.
  // encode is low for crossings of a bypass mode, whose activations are zero.
  typedef struct packed {
    logic                  valid;
    logic                  encode;
    logic                  first;
    logic [2:0]            index;   // lane 0 .. n_channels/8-1
    seq_t                  seq;
    logic [7:0][ACT_W-1:0] act;
  } sae_act_beat_t;

  // Calibrated energies of the crossing being read, one lane per beat.
  // Lanes flagged in the lane error mask carry zeros.
  typedef struct packed {
    logic                     valid;
    sae_mode_e                mode;
    logic                     first;
    logic [2:0]               index;
    seq_t                     seq;
    logic [7:0][ENERGY_W-1:0] energy;
  } sae_energy_beat_t;

  // Per-crossing results of the quantizer
  typedef struct packed {
    logic             valid;
    sae_tag_t         tag;
    logic [EXP_W-1:0] exponent;
    logic [SUM_W-1:0] module_sum;
    logic             saturated;   // an activation was clipped at 127
  } sae_xing_info_t;

  // Weight reads from the array: one word index for all enabled slices.
  // Slice index is 4 * row + column group.
  typedef struct packed {
    logic [WT_SLICES-1:0] en;
    logic [3:0]           word;
    logic                 first;   // first read of a crossing's layer
    logic                 layer2;
    seq_t                 seq;
  } sae_wt_rd_t;

  typedef struct packed {
    logic [BIAS_SLICES-1:0] en;
    logic [2:0]             word;
    logic                   first;
    logic                   layer2;
    seq_t                   seq;
  } sae_bias_rd_t;

  localparam int unsigned WT_RD_LAT = 2;  // request to corrected data
  localparam int unsigned BEAT_LANES = 16;  // outputs per acc and requantized beat
  localparam int unsigned BEAT_ACC_W = 24;  // accumulator bits per lane of an acc beat

  // Accumulators of sixteen outputs, from the array to requantization
  typedef struct packed {
    logic                                  valid;
    logic                                  encode;
    logic                                  first;
    logic                                  layer2;
    logic                                  index;   // layer one: outputs 0 to 15 or 16 to 31
    seq_t                                  seq;
    logic                                  ded;     // an uncorrectable weight word was read
    logic [BEAT_LANES-1:0][BEAT_ACC_W-1:0] acc;
  } sae_acc_beat_t;

  // Requantized outputs: hidden values (layer one) or latent values (layer two)
  typedef struct packed {
    logic                             valid;
    logic                             encode;
    logic                             first;
    logic                             layer2;
    logic                             index;
    seq_t                             seq;
    logic                             ded;
    logic [BEAT_LANES-1:0][ACT_W-1:0] value;
  } sae_q_beat_t;

  // Bias word fields
  typedef struct packed {
    logic [17:0]        reserved;
    logic               relu;
    logic [SHIFT_W-1:0] shift;
    logic [MULT_W-1:0]  mult;
    logic [BIAS_W-1:0]  bias;
  } sae_bias_word_t;

  // Bias word as requantization keeps it, without the reserved bits
  typedef struct packed {
    logic               relu;
    logic [SHIFT_W-1:0] shift;
    logic [MULT_W-1:0]  mult;
    logic [BIAS_W-1:0]  bias;
  } sae_requant_word_t;

  localparam int unsigned REQUANT_STAGES = 4;  // bias, two multiply stages, shift

  // Clock enables from the clock controller
  typedef struct packed {
    logic calib;
    logic deskew;
    logic encoder;  // array, requantization and the store's array port
    logic trigger;
    logic bypass;
  } sae_clk_en_t;

  // Encoder result of one crossing, for the formatter
  typedef struct packed {
    logic                             valid;
    seq_t                             seq;
    logic [MAX_LATENT-1:0][ACT_W-1:0] latent;
    logic [SCORE_W-1:0]               score;
    logic [1:0]                       trig;    // bit 1 high threshold, bit 0 prescaled low
    logic                             ded;
  } sae_enc_result_t;

  // Bypass payload of one crossing
  localparam int unsigned BYP_WORDS = 37;  // payload words of a four-lane frame
  typedef struct packed {
    logic                       valid;
    seq_t                       seq;
    logic [6:0]                 hits;     // zero suppression hit count
    logic [BYP_WORDS-1:0][15:0] payload;  // payload words of a four-lane frame
  } sae_byp_result_t;

  // ---------------------------------------------------------------------------
  // CRC-16 (polynomial 0x1021, MSB first, no reflection, no final XOR)
  // ---------------------------------------------------------------------------

  function automatic logic [15:0] crc16_word(logic [15:0] crc, logic [15:0] data);
    logic [15:0] c;
    c = crc;
    for (int i = 15; i >= 0; i--) begin
      if (c[15] ^ data[i]) c = {c[14:0], 1'b0} ^ CRC_POLY;
      else c = {c[14:0], 1'b0};
    end
    return c;
  endfunction

  // ---------------------------------------------------------------------------
  // Small helpers
  // ---------------------------------------------------------------------------

  function automatic logic majority3(logic [2:0] v);
    return (v[0] & v[1]) | (v[0] & v[2]) | (v[1] & v[2]);
  endfunction

endpackage
