// Unit testbench of calibration, deskew and quantization
module tb_front;
  import sae_pkg::sae_cfg_t;
  import sae_pkg::sae_build;
  import sae_pkg::bx_t;
  import sae_pkg::seq_t;
  import sae_pkg::csr_addr_t;
  import sae_pkg::csr_data_t;
  import sae_pkg::MAX_LANES;
  import sae_pkg::PHASE_W;
  import sae_pkg::PSUM_W;
  import sae_pkg::QOFF_W;
  import sae_pkg::GAIN_W;
  import sae_pkg::PED_W;
  import sae_pkg::DESKEW_SLOTS;
  import sae_pkg::sae_mode_e;
  import sae_pkg::MODE_ENCODER;
  import sae_pkg::MODE_ZERO_SUP;
  import sae_pkg::MODE_TOP12;
  import sae_pkg::MODE_RESERVED;
  import sae_pkg::sae_resp_e;
  import sae_pkg::RESP_OKAY;
  import sae_pkg::RESP_DECERR;
  import sae_pkg::sae_rd_req_t;
  import sae_pkg::sae_rd_rsp_t;
  import sae_pkg::sae_wr_req_t;
  import sae_pkg::sae_wr_rsp_t;
  import sae_pkg::sae_sched_t;
  import sae_pkg::sae_tag_t;
  import sae_pkg::sae_lane_beat_t;
  import sae_pkg::sae_xing_start_t;
  import sae_pkg::sae_energy_beat_t;
  import sae_pkg::sae_act_beat_t;
  import sae_pkg::sae_xing_info_t;
  import front_model_pkg::front_model;
  import front_model_pkg::lane_frame_t;

  parameter int unsigned CHANNELS = 64;

  localparam int unsigned PERIOD       = 10;
  localparam int unsigned MODULE_SUM_W = 22;

  // Calibration registers
  localparam csr_addr_t CALIBRATION_BASE = 16'h1400;
  localparam csr_addr_t PEDESTAL         = 16'h000;
  localparam csr_addr_t GAIN             = 16'h100;
  localparam csr_addr_t QOFFSET          = 16'h200;

  localparam sae_cfg_t CFG = sae_build(CHANNELS, 16);
  localparam int unsigned N_LANES = CHANNELS / 8;
  localparam int unsigned PERIODS = 300;
  localparam int unsigned CYCLES = PERIODS * PERIOD + 200;
  localparam int unsigned BX_START = 3548;
  localparam int unsigned GAP = 30;  // periods between epochs
  localparam int unsigned EPOCHS = 3;
  localparam int unsigned WATCHDOG = 60;  // cycles after last for every output

  // The link sends the latest lane's commit three cycles after sched.last,
  // and a commit later than that misses its crossing.
  localparam int unsigned COMMIT_DEADLINE = 3;
  localparam int unsigned READ_DELAY = COMMIT_DEADLINE + 2;

  // Latency bounds after sched.last
  localparam int unsigned START_BUDGET = COMMIT_DEADLINE + 3;
  localparam int unsigned ACT_BUDGET = START_BUDGET + 5;

  typedef enum int {
    FRAME_MISSING,
    FRAME_GOOD,
    FRAME_BAD,
    FRAME_LATE,
    FRAME_WRONG_BX
  } frame_kind_e;

  typedef enum int {
    PATTERN_RANDOM,
    PATTERN_ZERO,
    PATTERN_S127,
    PATTERN_S128,
    PATTERN_S255,
    PATTERN_FULL
  } pattern_e;

  typedef struct {
    frame_kind_e kind;
    int          start;
    int          commit;
    bx_t         bx;
    int unsigned raw[8];
    int unsigned energy[8];
  } frame_t;

  // A frame beside the one planned for its slot, such as a second frame of a crossing
  typedef struct {
    int     period;
    int     lane;
    frame_t frame;
  } extra_frame_t;

  typedef struct {
    int          last;
    sae_tag_t    tag;
    int unsigned psum[MAX_LANES];
    int unsigned energy[MAX_LANES][8];
    int unsigned act[MAX_LANES][8];
    int unsigned exponent;
    int unsigned module_sum;
    bit          saturated;
  } crossing_t;

  // ---------------------------------------------------------------------------
  // Clock, reset and the units
  // ---------------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [2:0] rst_tmr_n;

  always #5 clk = ~clk;
  assign rst_tmr_n = {3{rst_n}};

  logic                             rd_req_valid = 1'b0;
  logic                             rd_req_ready;
  sae_rd_req_t                      rd_req = '0;
  logic                             rd_rsp_valid;
  logic                             rd_rsp_ready = 1'b1;
  sae_rd_rsp_t                      rd_rsp;
  logic                             wr_req_valid = 1'b0;
  logic                             wr_req_ready;
  sae_wr_req_t                      wr_req = '0;
  logic                             wr_rsp_valid;
  logic                             wr_rsp_ready = 1'b1;
  sae_wr_rsp_t                      wr_rsp;

  sae_lane_beat_t   [  N_LANES-1:0] raw_beat;
  sae_lane_beat_t   [  N_LANES-1:0] cal_beat;
  logic             [   QOFF_W-1:0] q_offset;
  sae_sched_t                       sched;
  logic                             resync;
  logic             [MAX_LANES-1:0] cfg_lane_en;
  sae_mode_e                        cfg_mode;
  logic             [          2:0] cfg_out_lanes;
  sae_xing_start_t                  xing_start;
  sae_energy_beat_t                 energy_beat;
  sae_act_beat_t                    act_beat;
  sae_act_beat_t                    act_next;
  sae_act_beat_t                    act_expected_next;
  sae_xing_info_t                   xing_info;
  sae_energy_beat_t                 byp_beat;
  logic                             calib_upset;
  logic                             deskew_upset;
  logic                             quant_upset;
  logic                             calib_clk_en = 1'b1;

  sae_calib #(
      .CFG(CFG)
  ) u_calib (
      .clk         (clk),
      .rst_n       (rst_n),
      .rst_tmr_n   (rst_tmr_n),
      .rd_req_valid(rd_req_valid),
      .rd_req_ready(rd_req_ready),
      .rd_req      (rd_req),
      .rd_rsp_valid(rd_rsp_valid),
      .rd_rsp_ready(rd_rsp_ready),
      .rd_rsp      (rd_rsp),
      .wr_req_valid(wr_req_valid),
      .wr_req_ready(wr_req_ready),
      .wr_req      (wr_req),
      .wr_rsp_valid(wr_rsp_valid),
      .wr_rsp_ready(wr_rsp_ready),
      .wr_rsp      (wr_rsp),
      .clk_en      (calib_clk_en),
      .beat_in     (raw_beat),
      .beat_out    (cal_beat),
      .q_offset    (q_offset),
      .upset       (calib_upset)
  );

  sae_deskew #(
      .CFG(CFG)
  ) u_deskew (
      .clk          (clk),
      .rst_n        (rst_n),
      .rst_tmr_n    (rst_tmr_n),
      .clk_en       (1'b1),
      .beat_in      (cal_beat),
      .sched        (sched),
      .resync       (resync),
      .cfg_lane_en  (cfg_lane_en),
      .cfg_mode     (cfg_mode),
      .cfg_out_lanes(cfg_out_lanes),
      .xing_start   (xing_start),
      .energy_beat  (energy_beat),
      .upset        (deskew_upset)
  );

  sae_quant #(
      .CFG(CFG)
  ) u_quant (
      .clk        (clk),
      .rst_n      (rst_n),
      .rst_tmr_n  (rst_tmr_n),
      .xing_start (xing_start),
      .energy_beat(energy_beat),
      .q_offset   (q_offset),
      .act_beat   (act_beat),
      .act_next   (act_next),
      .xing_info  (xing_info),
      .byp_beat   (byp_beat),
      .upset      (quant_upset)
  );

  // ---------------------------------------------------------------------------
  // Plan: schedule, frames and settings of every cycle
  // ---------------------------------------------------------------------------

  int                             period_start         [PERIODS];
  int                             period_last          [PERIODS];
  bx_t                            period_bx            [PERIODS];
  seq_t                           period_seq           [PERIODS];
  logic                           period_realign       [PERIODS];
  int                             period_epoch         [PERIODS];
  pattern_e                       period_pattern       [PERIODS];
  int                             epoch_first          [ EPOCHS];
  int                             epoch_end            [ EPOCHS];
  int unsigned                    epoch_ped            [ EPOCHS] [CHANNELS];
  int unsigned                    epoch_gain           [ EPOCHS] [CHANNELS];
  int unsigned                    epoch_qoff           [ EPOCHS];

  frame_t                         frames               [PERIODS] [ N_LANES];
  extra_frame_t                   extra_frames         [      $];
  bit                             directed             [PERIODS] [ N_LANES];

  sae_sched_t                     sched_at             [ CYCLES];
  sae_lane_beat_t [  N_LANES-1:0] beat_at              [ CYCLES];
  logic                           busy_at              [ CYCLES] [ N_LANES];
  logic                           resync_at            [ CYCLES];
  logic           [MAX_LANES-1:0] lane_en_at           [ CYCLES];
  sae_mode_e                      mode_at              [ CYCLES];
  logic           [          2:0] n_out_at             [ CYCLES];
  int                             resync_cycles        [      $];

  crossing_t                      expected             [      $];
  int                             start_queue          [      $];
  int                             energy_queue         [      $];
  int                             act_queue            [      $];
  int                             info_queue           [      $];
  int                             byp_queue            [      $];
  int                             expected_count;

  int                             errors = 0;
  bit                             verdict_given = 1'b0;
  int                             cycle = -6;
  bit                             started = 1'b0;

  // Coverage counters
  int                             seen_sum_zero;
  int                             seen_sum_127;
  int                             seen_sum_128;
  int                             seen_sum_large;
  int                             seen_full_saturation;
  int                             seen_clipped;
  int                             seen_resync_drop;
  int                             seen_disabled;
  int                             seen_lane_err;
  int                             seen_bypass;
  int                             seen_stretch;
  int                             seen_later_frame;
  int                             seen_earlier_unused;

  function automatic void fail(string message);
    $display("ERROR at cycle %0d: %s", cycle, message);
    errors++;
    if (errors > 20) begin
      $display("RESULT: FAIL");
      $fatal(1, "too many errors");
    end

    // The output checks run on the same edge as the verdict and can come after it
    if (verdict_given) begin
      $display("RESULT: FAIL");
      $fatal(1, "error after the verdict");
    end
  endfunction

  function automatic int unsigned draw_raw();
    int unsigned choice = $urandom_range(99);
    if (choice < 35) return 0;
    if (choice < 65) return $urandom_range(300);
    if (choice < 92) return $urandom_range(4095);
    return $urandom_range(65535);
  endfunction

  function automatic bit resync_near(int commit);
    foreach (resync_cycles[i]) begin
      if (commit >= resync_cycles[i] - 6 && commit <= resync_cycles[i] + 6) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit resync_between(int from, int to);
    foreach (resync_cycles[i]) begin
      if (resync_cycles[i] > from && resync_cycles[i] <= to) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Energy words of a frame, without the dropped one, and the commit of a
  // frame that is not bad
  function automatic void plan_beats(int period, int lane, frame_t frame, int drop_word);
    for (int word = 0; word < 8; word++) begin
      sae_lane_beat_t beat;
      beat                            = '0;
      beat.energy_valid               = (word != drop_word);
      beat.word                       = 3'(word);
      beat.energy                     = 16'(frame.raw[word]);
      beat.slot                       = period_seq[period];
      beat.bx                         = frame.bx;
      beat_at[frame.start+word][lane] = beat;
    end
    if (frame.kind != FRAME_BAD) begin
      sae_lane_beat_t beat;
      beat                        = '0;
      beat.commit                 = 1'b1;
      beat.slot                   = period_seq[period];
      beat.bx                     = frame.bx;
      beat_at[frame.commit][lane] = beat;
    end
  endfunction

  // Put one lane frame into the beat plan, or leave it missing on a collision
  function automatic void place_frame(int period, int lane, frame_kind_e kind, int offset);
    frame_t frame;
    int     epoch;
    int     drop_word;
    int     gap;

    frame        = frames[period][lane];
    frame.kind   = kind;
    frame.bx     = period_bx[period];
    gap          = $urandom_range(3) == 0 ? 1 : 0;
    frame.start  = period_last[period] + COMMIT_DEADLINE - 8 - gap - offset;
    frame.commit = frame.start + 8 + gap;
    epoch        = period_epoch[period];
    if (kind == FRAME_WRONG_BX) frame.bx = bx_t'((int'(period_bx[period]) + 1) % 3564);

    if (frame.start < 0 || frame.commit >= CYCLES) kind = FRAME_MISSING;
    if (kind != FRAME_MISSING && kind != FRAME_BAD && resync_near(frame.commit))
      kind = FRAME_MISSING;
    if (kind != FRAME_MISSING) begin
      for (int c = frame.start; c <= frame.commit; c++) begin
        if (busy_at[c][lane]) kind = FRAME_MISSING;
      end
    end
    frame.kind = kind;

    for (int word = 0; word < 8; word++) begin
      int channel = lane * 8 + word;
      frame.energy[word] = front_model::calibrate(frame.raw[word], epoch_ped[epoch][channel],
                                                  epoch_gain[epoch][channel]);
    end
    frames[period][lane] = frame;
    if (kind == FRAME_MISSING) return;

    drop_word = (kind == FRAME_BAD && $urandom_range(1) == 1) ? $urandom_range(7) : -1;
    for (int c = frame.start; c <= frame.commit; c++) busy_at[c][lane] = 1'b1;
    plan_beats(period, lane, frame, drop_word);
  endfunction

  // Put a frame with its own start and BX into the beat plan, filed under the
  // slot of period. A frame placed here must not collide with another one.
  function automatic frame_t put_frame(int period, int lane, frame_kind_e kind, bx_t bx, int start,
                                       int drop_word);
    frame_t frame;
    int     epoch;

    epoch        = period_epoch[period];
    frame.kind   = kind;
    frame.bx     = bx;
    frame.start  = start;
    frame.commit = start + 8;
    for (int word = 0; word < 8; word++) begin
      int channel = lane * 8 + word;
      frame.raw[word]    = $urandom_range(1, 4095);
      frame.energy[word] = front_model::calibrate(frame.raw[word], epoch_ped[epoch][channel],
                                                  epoch_gain[epoch][channel]);
    end

    for (int c = frame.start; c <= frame.commit; c++) begin
      if (busy_at[c][lane]) $fatal(1, "directed frame of lane %0d collides at cycle %0d", lane, c);
      busy_at[c][lane] = 1'b1;
    end
    plan_beats(period, lane, frame, drop_word);
    return frame;
  endfunction

  function automatic void put_extra(int period, int lane, frame_t frame);
    extra_frame_t extra;
    extra.period = period;
    extra.lane   = lane;
    extra.frame  = frame;
    extra_frames.push_back(extra);
  endfunction

  // Two frames of one lane for one crossing. The link sends the next frame's
  // first word two cycles after a commit.
  function automatic void place_directed();
    int     p;
    int     lane;
    int     last;
    int     resync_cycle;
    frame_t first;
    frame_t second;

    // A used frame, then a second frame of its BX right behind it with a bad
    // CRC, with a good CRC and with a lost word
    p    = epoch_first[0] + 18;
    last = period_last[p];
    for (lane = 0; lane < 3; lane++) begin
      first = put_frame(p, lane, FRAME_GOOD, period_bx[p], last - 25, -1);
      second = put_frame(p, lane, lane == 1 ? FRAME_GOOD : FRAME_BAD, period_bx[p],
                         first.commit + 2, lane == 2 ? 3 : -1);
      frames[p][lane]   = first;
      directed[p][lane] = 1'b1;
      put_extra(p, lane, second);
    end

    // A second good frame whose last words arrive after the check and whose
    // commit is late, on the lane that is read last
    p                 = epoch_first[0] + 20;
    last              = period_last[p];
    lane              = N_LANES - 1;
    first             = put_frame(p, lane, FRAME_GOOD, period_bx[p], last - 13, -1);
    second            = put_frame(p, lane, FRAME_GOOD, period_bx[p], first.commit + 2, -1);
    frames[p][lane]   = first;
    directed[p][lane] = 1'b1;
    put_extra(p, lane, second);

    // The frame of crossing p with a header that reads p + 1 fails its CRC, and
    // the true frame of p + 1 right behind it must still be used
    p                     = epoch_first[0] + 24;
    last                  = period_last[p];
    lane                  = 1;
    first                 = put_frame(p + 1, lane, FRAME_BAD, period_bx[p+1], last - 10, -1);
    second                = put_frame(p + 1, lane, FRAME_GOOD, period_bx[p+1], first.start + 10, -1);
    frames[p][lane].kind  = FRAME_MISSING;
    directed[p][lane]     = 1'b1;
    frames[p+1][lane]     = second;
    directed[p+1][lane]   = 1'b1;
    put_extra(p + 1, lane, first);

    // A frame cleared by a resync keeps no later frame of its crossing out. The
    // second frame's first words reach the slot between the resync and the clear.
    resync_cycle = resync_cycles[0];
    p            = epoch_first[1] + 52;
    lane         = N_LANES > 2 ? 2 : 0;
    if (period_last[p] + COMMIT_DEADLINE < resync_cycle + 8) $fatal(1, "resync case does not fit");
    first             = put_frame(p, lane, FRAME_GOOD, period_bx[p], resync_cycle - 10, -1);
    second            = put_frame(p, lane, FRAME_GOOD, period_bx[p], resync_cycle, -1);
    frames[p][lane]   = first;
    directed[p][lane] = 1'b1;
    put_extra(p, lane, second);
    for (int c = period_start[p] + 6; c < period_start[p+1] + 6; c++) lane_en_at[c][lane] = 1'b1;
  endfunction

  function automatic void build_plan();
    int start;
    int stretch_period;
    int epoch_periods[EPOCHS];
    int period;
    int offsets[N_LANES];

    // Epochs and calibration constants
    epoch_periods = '{30, 120, 30};
    period = GAP;
    for (int e = 0; e < EPOCHS; e++) begin
      epoch_first[e] = period;
      epoch_end[e]   = period + epoch_periods[e];
      period         = epoch_end[e] + GAP;
    end
    if (period > PERIODS) $fatal(1, "plan does not fit");

    for (int ch = 0; ch < CHANNELS; ch++) begin
      epoch_ped[0][ch]  = 0;
      epoch_gain[0][ch] = 256;
      epoch_ped[1][ch]  = $urandom_range(99) < 20 ? 0 : $urandom_range(400);
      epoch_gain[1][ch] = $urandom_range(99) < 10 ? 4095 : $urandom_range(100, 1000);
      epoch_ped[2][ch]  = 0;
      epoch_gain[2][ch] = 4095;
    end
    epoch_qoff = '{0, 3, 9};

    // Schedule, with one stretched period in epoch one
    stretch_period = epoch_first[1] + 37;
    start = 0;
    for (int p = 0; p < PERIODS; p++) begin
      int stretch;
      stretch           = (p == stretch_period) ? 6 : 0;
      period_start[p]   = start + stretch;
      period_last[p]    = period_start[p] + 9;
      period_bx[p]      = bx_t'((BX_START + p) % 3564);
      period_seq[p]     = seq_t'(p);
      period_realign[p] = (p == stretch_period);
      period_epoch[p]   = -1;
      period_pattern[p] = PATTERN_RANDOM;
      for (int c = start; c < period_start[p]; c++) begin
        sched_at[c]     = '0;
        sched_at[c].bx  = period_bx[p];
        sched_at[c].seq = period_seq[p];
        sched_at[c].slot = period_seq[p];
      end
      for (int phase = 0; phase < PERIOD; phase++) begin
        int c = period_start[p] + phase;
        if (c < CYCLES) begin
          sched_at[c]         = '0;
          sched_at[c].run     = 1'b1;
          sched_at[c].phase   = PHASE_W'(phase);
          sched_at[c].last    = (phase == PERIOD - 1);
          sched_at[c].realign = (phase == PERIOD - 1) && period_realign[p];
          sched_at[c].bx      = period_bx[p];
          sched_at[c].seq     = period_seq[p];
          sched_at[c].slot    = period_seq[p];
        end
      end
      start = period_start[p] + PERIOD;
    end
    for (int c = start; c < CYCLES; c++) sched_at[c] = '0;

    for (int e = 0; e < EPOCHS; e++) begin
      for (int p = epoch_first[e]; p < epoch_end[e]; p++) period_epoch[p] = e;
    end

    // Directed sums in epoch zero, full saturation in epoch two
    period_pattern[epoch_first[0]+6]  = PATTERN_ZERO;
    period_pattern[epoch_first[0]+8]  = PATTERN_S127;
    period_pattern[epoch_first[0]+10] = PATTERN_S128;
    period_pattern[epoch_first[0]+12] = PATTERN_S255;
    period_pattern[epoch_first[0]+14] = PATTERN_FULL;
    period_pattern[epoch_first[0]+16] = PATTERN_S128;
    period_pattern[epoch_first[2]+6]  = PATTERN_FULL;
    period_pattern[epoch_first[2]+7]  = PATTERN_FULL;
    period_pattern[epoch_first[2]+15] = PATTERN_FULL;

    // Settings, changed at phase 6 so that each crossing reads one value
    for (int c = 0; c < CYCLES; c++) begin
      resync_at[c]  = 1'b0;
      lane_en_at[c] = '1;
      mode_at[c]    = MODE_ENCODER;
      n_out_at[c]   = 3'd2;
      for (int lane = 0; lane < N_LANES; lane++) begin
        busy_at[c][lane] = 1'b0;
        beat_at[c][lane] = '0;
      end
    end
    for (int p = 0; p < PERIODS; p++) begin
      logic      [MAX_LANES-1:0] lane_en;
      sae_mode_e                 mode;
      logic      [          2:0] n_out;
      int                        from;
      int                        to;
      lane_en = '1;
      mode    = MODE_ENCODER;
      n_out   = 3'($urandom_range(2, 4));
      if (period_epoch[p] == 1) begin
        int pick = $urandom_range(99);
        if (p >= epoch_first[1] + 60 && p < epoch_first[1] + 80) begin
          lane_en = 8'b1101_1011;
        end else if ($urandom_range(99) < 10) begin
          lane_en = 8'($urandom());
        end
        if (pick < 15) mode = MODE_ZERO_SUP;
        else if (pick < 25) mode = MODE_TOP12;
      end
      if (period_epoch[p] == 2 && $urandom_range(99) < 30) mode = MODE_TOP12;
      if (p == 3) mode = MODE_ZERO_SUP;
      from = period_start[p] + 6;
      to   = (p + 1 < PERIODS) ? period_start[p+1] + 6 : CYCLES;
      for (int c = from; c < to && c < CYCLES; c++) begin
        lane_en_at[c] = lane_en;
        mode_at[c]    = mode;
        n_out_at[c]   = n_out;
      end
    end

    // Resyncs in epoch one
    resync_cycles = {};
    resync_cycles.push_back(period_start[epoch_first[1]+50] + 7);
    resync_cycles.push_back(period_start[epoch_first[1]+95] + 7);
    foreach (resync_cycles[i]) resync_at[resync_cycles[i]] = 1'b1;

    // Frames
    foreach (directed[p, lane]) directed[p][lane] = 1'b0;
    place_directed();
    for (int lane = 0; lane < N_LANES; lane++) offsets[lane] = $urandom_range(40);
    offsets[$urandom_range(N_LANES-1)] = 0;
    for (int p = 0; p < PERIODS; p++) begin
      int e = period_epoch[p];
      for (int lane = 0; lane < N_LANES; lane++) begin
        frame_kind_e kind;
        int          offset;
        int          pick;

        if (directed[p][lane]) continue;
        for (int word = 0; word < 8; word++) begin
          case (period_pattern[p])
            PATTERN_ZERO: frames[p][lane].raw[word] = 0;
            PATTERN_S127: frames[p][lane].raw[word] = (lane == 0 && word == 3) ? 127 : 0;
            PATTERN_S128: frames[p][lane].raw[word] = (lane == 1 && word == 0) ? 128 : 0;
            PATTERN_S255: frames[p][lane].raw[word] = (lane == N_LANES - 1 && word == 7) ? 255 : 0;
            PATTERN_FULL: frames[p][lane].raw[word] = 65535;
            default:      frames[p][lane].raw[word] = draw_raw();
          endcase
          if (e == 2 && period_pattern[p] == PATTERN_RANDOM && $urandom_range(99) < 50) begin
            frames[p][lane].raw[word] = 65535;
          end
        end

        kind   = FRAME_GOOD;
        offset = offsets[lane];
        if (e < 0) begin
          kind = FRAME_MISSING;
        end else if (period_pattern[p] == PATTERN_RANDOM) begin
          pick = $urandom_range(99);
          if (e == 1 && pick < 5) kind = FRAME_BAD;
          else if (e == 1 && pick < 9) kind = FRAME_MISSING;
          else if (e == 1 && pick < 12) kind = FRAME_WRONG_BX;
          else if (e == 1 && pick < 15) begin
            kind   = FRAME_LATE;
            offset = -int'($urandom_range(1, 4));
          end
          if (e == 1 && $urandom_range(99) < 4) begin
            offsets[lane] = $urandom_range(40);
          end
        end
        if (e == 0 && p == epoch_first[0] + 22) begin
          kind   = FRAME_LATE;
          offset = -1;
        end
        if (period_pattern[p] != PATTERN_RANDOM) offset = offsets[lane];
        place_frame(p, lane, kind, offset);
      end
    end
  endfunction

  // Expected outputs of every crossing, from the plan alone
  function automatic void build_expected();
    for (int p = 0; p < PERIODS; p++) begin
      crossing_t                   crossing;
      int                          read_cycle;
      int                          e;
      int unsigned                 qoff;
      logic        [MAX_LANES-1:0] lane_en;

      read_cycle = period_last[p] + READ_DELAY;
      if (period_last[p] + WATCHDOG >= CYCLES) break;
      e       = period_epoch[p];
      qoff    = epoch_qoff[(e<0)?0 : e];
      lane_en = lane_en_at[read_cycle];

      // The offset in force is that of the epoch whose programming is done
      if (e < 0) begin
        qoff = 0;
        for (int k = EPOCHS - 1; k >= 0; k--) begin
          if (p >= epoch_end[k]) begin
            qoff = epoch_qoff[k];
            break;
          end
        end
      end

      crossing.last         = period_last[p];
      crossing.tag.bx       = period_bx[p];
      crossing.tag.seq      = period_seq[p];
      crossing.tag.mode     = mode_at[read_cycle];
      crossing.tag.n_out    = n_out_at[read_cycle];
      crossing.tag.realign  = period_realign[p];
      crossing.tag.lane_err = '0;
      crossing.module_sum   = 0;
      crossing.saturated    = 1'b0;

      for (int lane = 0; lane < MAX_LANES; lane++) begin
        crossing.psum[lane] = 0;
        for (int word = 0; word < 8; word++) begin
          crossing.energy[lane][word] = 0;
          crossing.act[lane][word]    = 0;
        end
      end

      for (int lane = 0; lane < N_LANES; lane++) begin
        frame_t      frame;
        frame_t      lane_frames[$];
        lane_frame_t candidates [$];
        int          pick;
        bit          used;
        bit          committed;

        // Every frame filed under this slot, in arrival order
        if (frames[p][lane].kind != FRAME_MISSING) lane_frames.push_back(frames[p][lane]);
        foreach (extra_frames[i]) begin
          if (extra_frames[i].period == p && extra_frames[i].lane == lane) begin
            int at = 0;
            while (at < lane_frames.size() && lane_frames[at].start < extra_frames[i].frame.start)
              at++;
            lane_frames.insert(at, extra_frames[i].frame);
          end
        end
        foreach (lane_frames[i]) begin
          lane_frame_t candidate;
          candidate.committed = lane_frames[i].kind != FRAME_BAD;
          candidate.bx        = int'(lane_frames[i].bx);
          candidate.commit    = lane_frames[i].commit;
          candidate.dropped   = resync_between(lane_frames[i].commit, read_cycle);
          candidates.push_back(candidate);
        end
        pick = front_model::used_frame(candidates, int'(period_bx[p]),
                                       period_last[p] + COMMIT_DEADLINE);
        used = lane_en[lane] && pick >= 0;
        if (used && lane_frames.size() > pick + 1) seen_later_frame++;
        if (used && pick > 0) seen_earlier_unused++;

        frame     = frames[p][lane];
        committed = frame.kind != FRAME_MISSING && frame.kind != FRAME_BAD;
        if (lane_en[lane] && committed && frame.bx == period_bx[p] &&
            frame.commit <= period_last[p] + COMMIT_DEADLINE &&
            resync_between(frame.commit, read_cycle)) begin
          seen_resync_drop++;
        end
        if (!lane_en[lane]) seen_disabled++;
        if (lane_en[lane] && !used) begin
          crossing.tag.lane_err[lane] = 1'b1;
          seen_lane_err++;
        end
        if (used) begin
          for (int word = 0; word < 8; word++) begin
            crossing.energy[lane][word] = lane_frames[pick].energy[word];
            crossing.psum[lane] += lane_frames[pick].energy[word];
          end
        end
        crossing.module_sum += crossing.psum[lane];
      end

      crossing.exponent = front_model::exponent(crossing.module_sum, qoff);
      if (crossing.tag.mode == MODE_ENCODER) begin
        for (int lane = 0; lane < N_LANES; lane++) begin
          for (int word = 0; word < 8; word++) begin
            bit clipped;
            crossing.act[lane][word] =
                front_model::activation(crossing.energy[lane][word], crossing.exponent, clipped);
            if (clipped) crossing.saturated = 1'b1;
          end
        end
      end else begin
        seen_bypass++;
      end

      // Cover points
      if (crossing.tag.lane_err == '0 && crossing.tag.mode == MODE_ENCODER) begin
        if (period_pattern[p] == PATTERN_ZERO && crossing.module_sum == 0) seen_sum_zero++;
        if (crossing.module_sum == 127) seen_sum_127++;
        if (crossing.module_sum == 128) seen_sum_128++;
        if (crossing.module_sum >= (1 << 20)) seen_sum_large++;
        if (period_pattern[p] == PATTERN_FULL && e == 2 && crossing.module_sum == CHANNELS * 65535)
          seen_full_saturation++;
      end
      if (crossing.saturated) seen_clipped++;
      if (period_realign[p]) seen_stretch++;

      expected.push_back(crossing);
      start_queue.push_back(expected.size() - 1);
      for (int lane = 0; lane < N_LANES; lane++) begin
        energy_queue.push_back((expected.size() - 1) * 8 + lane);
        act_queue.push_back((expected.size() - 1) * 8 + lane);
        if (crossing.tag.mode != MODE_ENCODER)
          byp_queue.push_back((expected.size() - 1) * 8 + lane);
      end
      info_queue.push_back(expected.size() - 1);
    end
    expected_count = expected.size();
  endfunction

  // ---------------------------------------------------------------------------
  // Drive and check
  // ---------------------------------------------------------------------------

  int start_latency = -1;
  int energy_latency = -1;
  int act_latency = -1;
  int info_latency = -1;
  int byp_latency = -1;
  int energy_prev = -1;
  int act_prev = -1;
  int byp_prev = -1;

  function automatic void check_latency(string name, int last, int budget, ref int latency);
    int measured = cycle - last;
    if (latency < 0) latency = measured;
    if (measured != latency) fail($sformatf("%s latency %0d, was %0d", name, measured, latency));
    if (budget > 0 && measured > budget)
      fail($sformatf("%s latency %0d over %0d", name, measured, budget));
  endfunction

  function automatic void check_outputs();
    // Crossing start
    if (xing_start.valid) begin
      if (start_queue.size() == 0) fail("unexpected xing_start");
      else begin
        crossing_t crossing = expected[start_queue.pop_front()];
        check_latency("xing_start", crossing.last, START_BUDGET, start_latency);
        if (xing_start.tag !== crossing.tag) begin
          fail($sformatf("xing_start tag %p, expected %p", xing_start.tag, crossing.tag));
        end
        for (int lane = 0; lane < MAX_LANES; lane++) begin
          if (xing_start.psum[lane] !== PSUM_W'(crossing.psum[lane])) begin
            fail($sformatf(
                 "bx %0d lane %0d psum %0d, expected %0d",
                 crossing.tag.bx,
                 lane,
                 xing_start.psum[lane],
                 crossing.psum[lane]
                 ));
          end
        end
      end
    end

    // Energy beats. A gap of ten cycles without a period gives an empty beat
    // in mode 3, which carries no crossing.
    if (energy_beat.valid && energy_beat.mode == MODE_RESERVED) begin
      if (!energy_beat.first || energy_beat.energy != '0) fail("empty beat not first or not zero");
    end else if (energy_beat.valid) begin
      if (energy_queue.size() == 0) fail("unexpected energy beat");
      else begin
        int        key = energy_queue.pop_front();
        int        lane = key % 8;
        crossing_t crossing = expected[key/8];
        if (lane == 0) check_latency("energy beat", crossing.last, 0, energy_latency);
        else if (cycle != energy_prev + 1) fail("energy beats not consecutive");
        energy_prev = cycle;
        if (energy_beat.mode !== crossing.tag.mode || energy_beat.first !== (lane == 0) ||
            energy_beat.index !== 3'(lane) || energy_beat.seq !== crossing.tag.seq) begin
          fail($sformatf(
               "energy beat fields %p, bx %0d lane %0d", energy_beat, crossing.tag.bx, lane));
        end
        for (int word = 0; word < 8; word++) begin
          if (energy_beat.energy[word] !== 16'(crossing.energy[lane][word])) begin
            fail($sformatf(
                 "bx %0d channel %0d energy %0d, expected %0d",
                 crossing.tag.bx,
                 lane * 8 + word,
                 energy_beat.energy[word],
                 crossing.energy[lane][word]
                 ));
          end
        end
      end
    end

    // Activations, and their copy of the cycle before
    if (act_beat.valid && act_beat !== act_expected_next)
      fail($sformatf("act beat %p differs from the next beat %p", act_beat, act_expected_next));
    act_expected_next = act_next;

    if (act_beat.valid) begin
      if (act_queue.size() == 0) fail("unexpected act beat");
      else begin
        int        key = act_queue.pop_front();
        int        lane = key % 8;
        crossing_t crossing = expected[key/8];
        if (lane == 0) check_latency("act beat", crossing.last, ACT_BUDGET, act_latency);
        else if (cycle != act_prev + 1) fail("act beats not consecutive");
        act_prev = cycle;
        if (act_beat.encode !== (crossing.tag.mode == MODE_ENCODER) ||
            act_beat.first !== (lane == 0) || act_beat.index !== 3'(lane) ||
            act_beat.seq !== crossing.tag.seq) begin
          fail($sformatf("act beat fields %p, bx %0d lane %0d", act_beat, crossing.tag.bx, lane));
        end
        for (int word = 0; word < 8; word++) begin
          if (act_beat.act[word] !== 8'(crossing.act[lane][word])) begin
            fail($sformatf(
                 "bx %0d channel %0d act %0d, expected %0d (energy %0d, e %0d)",
                 crossing.tag.bx,
                 lane * 8 + word,
                 act_beat.act[word],
                 crossing.act[lane][word],
                 crossing.energy[lane][word],
                 crossing.exponent
                 ));
          end
        end
      end
    end

    // Crossing result
    if (xing_info.valid) begin
      if (info_queue.size() == 0) fail("unexpected xing_info");
      else begin
        crossing_t crossing = expected[info_queue.pop_front()];
        check_latency("xing_info", crossing.last, 0, info_latency);
        if (xing_info.tag !== crossing.tag || xing_info.exponent !== 4'(crossing.exponent) ||
            xing_info.module_sum !== MODULE_SUM_W'(crossing.module_sum) ||
            xing_info.saturated !== crossing.saturated) begin
          fail($sformatf(
               "xing_info e %0d sum %0d sat %0d tag %p, expected e %0d sum %0d sat %0d tag %p",
               xing_info.exponent,
               xing_info.module_sum,
               xing_info.saturated,
               xing_info.tag,
               crossing.exponent,
               crossing.module_sum,
               crossing.saturated,
               crossing.tag
               ));
        end
      end
    end

    // Bypass energies, where the empty gap beat shows as well
    if (byp_beat.valid && byp_beat.mode == MODE_RESERVED) begin
      if (!byp_beat.first || byp_beat.energy != '0) fail("empty bypass beat not first or not zero");
    end else if (byp_beat.valid) begin
      if (byp_queue.size() == 0) fail("unexpected bypass beat");
      else begin
        int        key = byp_queue.pop_front();
        int        lane = key % 8;
        crossing_t crossing = expected[key/8];
        if (lane == 0) check_latency("bypass beat", crossing.last, 0, byp_latency);
        else if (cycle != byp_prev + 1) fail("bypass beats not consecutive");
        byp_prev = cycle;
        if (byp_beat.mode !== crossing.tag.mode || byp_beat.first !== (lane == 0) ||
            byp_beat.index !== 3'(lane) || byp_beat.seq !== crossing.tag.seq) begin
          fail($sformatf("bypass beat fields, bx %0d lane %0d", crossing.tag.bx, lane));
        end
        for (int word = 0; word < 8; word++) begin
          if (byp_beat.energy[word] !== 16'(crossing.energy[lane][word])) begin
            fail($sformatf(
                 "bx %0d channel %0d bypass energy %0d, expected %0d",
                 crossing.tag.bx,
                 lane * 8 + word,
                 byp_beat.energy[word],
                 crossing.energy[lane][word]
                 ));
          end
        end
      end
    end

    // Watchdog on the oldest crossing still owed a result
    if (info_queue.size() != 0 && cycle > expected[info_queue[0]].last + WATCHDOG) begin
      fail($sformatf("no result for bx %0d", expected[info_queue[0]].tag.bx));
      void'(info_queue.pop_front());
    end

  endfunction

  function automatic void drive_inputs();
    if (cycle >= 0 && cycle < CYCLES) begin
      sched         = sched_at[cycle];
      raw_beat      = beat_at[cycle];
      resync        = resync_at[cycle];
      cfg_lane_en   = lane_en_at[cycle];
      cfg_mode      = mode_at[cycle];
      cfg_out_lanes = n_out_at[cycle];
    end else begin
      sched         = '0;
      raw_beat      = '0;
      resync        = 1'b0;
      cfg_lane_en   = '1;
      cfg_mode      = MODE_ENCODER;
      cfg_out_lanes = 3'd2;
    end
  endfunction

  always @(negedge clk) begin
    cycle++;
    if (started && cycle > 0) check_outputs();
    if (cycle == 0) rst_n = 1'b1;
    drive_inputs();
  end

  // ---------------------------------------------------------------------------
  // Upsets
  // ---------------------------------------------------------------------------

  // One copy of a triplicated register is flipped in each unit during traffic.
  // The voter must hide it, so every output still matches the model, and the
  // unit must report it.
  int upset_allowed_until = -1;
  int calib_upsets = 0;
  int deskew_upsets = 0;
  int quant_upsets = 0;

  always @(posedge clk) begin
    if (rst_n && cycle > 0) begin
      if (calib_upset) calib_upsets++;
      if (deskew_upset) deskew_upsets++;
      if (quant_upset) quant_upsets++;
      if ((calib_upset || deskew_upset || quant_upset) && cycle > upset_allowed_until) begin
        fail("upset without an injected fault");
      end
    end
  end

  initial begin
    logic     [      GAIN_W-1:0] gain_flip;
    logic     [DESKEW_SLOTS-1:0] valid_flip;
    sae_tag_t                    tag_flip;

    wait (started);
    wait (cycle == period_start[epoch_first[1]+20] + 3);
    #1;
    gain_flip = ~u_calib.g_channel[3].u_gain.copy1;
    upset_allowed_until = cycle + 1;
    force u_calib.g_channel[3].u_gain.copy1 = gain_flip;
    #1;
    release u_calib.g_channel[3].u_gain.copy1;

    wait (cycle == period_start[epoch_first[1]+30] + 1);
    #1;
    valid_flip = ~u_deskew.g_lane[0].u_lane.u_slot_valid.copy2;
    upset_allowed_until = cycle + 1;
    force u_deskew.g_lane[0].u_lane.u_slot_valid.copy2 = valid_flip;
    #1;
    release u_deskew.g_lane[0].u_lane.u_slot_valid.copy2;

    wait (cycle == period_start[epoch_first[1]+40] + 8);
    #1;
    tag_flip = ~u_quant.u_start_tag.copy0;
    upset_allowed_until = cycle + 1;
    force u_quant.u_start_tag.copy0 = tag_flip;
    #1;
    release u_quant.u_start_tag.copy0;
  end

  // ---------------------------------------------------------------------------
  // Slow control
  // ---------------------------------------------------------------------------

  sae_resp_e wr_expect     [$];
  sae_resp_e rd_expect_resp[$];
  csr_data_t rd_expect_data[$];
  int        wr_done = 0;
  int        rd_done = 0;

  always @(posedge clk) begin
    if (rst_n && wr_rsp_valid && wr_rsp_ready) begin
      if (wr_expect.size() == 0) fail("unexpected write response");
      else begin
        sae_resp_e resp;
        resp = wr_expect.pop_front();
        if (wr_rsp.resp !== resp)
          fail($sformatf("write response %s, expected %s", wr_rsp.resp.name(), resp.name()));
      end
      wr_done++;
    end
    if (rst_n && rd_rsp_valid && rd_rsp_ready) begin
      if (rd_expect_resp.size() == 0) fail("unexpected read response");
      else begin
        sae_resp_e resp;
        csr_data_t data;
        resp = rd_expect_resp.pop_front();
        data = rd_expect_data.pop_front();
        if (rd_rsp.resp !== resp || (resp == RESP_OKAY && rd_rsp.data !== data)) begin
          fail($sformatf(
               "read response %s %h, expected %s %h",
               rd_rsp.resp.name(),
               rd_rsp.data,
               resp.name(),
               data
               ));
        end
      end
      rd_done++;
    end
  end

  // Requests are driven after the negedge and taken at the next posedge with ready
  task automatic csr_write(csr_addr_t offset, csr_data_t data, logic [3:0] strb, sae_resp_e resp);
    wr_expect.push_back(resp);
    wr_req_valid = 1'b1;
    wr_req.addr  = CALIBRATION_BASE + offset;
    wr_req.data  = data;
    wr_req.strb  = strb;
    #1;
    while (!wr_req_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    wr_req_valid = 1'b0;
  endtask

  // A write takes effect from the second cycle after its accept, so a read sees
  // it once accepted after the write's response has been given
  task automatic csr_write_done(csr_addr_t offset, csr_data_t data, logic [3:0] strb,
                                sae_resp_e resp);
    csr_write(offset, data, strb, resp);
    while (wr_expect.size() != 0) @(negedge clk);
  endtask

  task automatic csr_read(csr_addr_t offset, csr_data_t data, sae_resp_e resp);
    rd_expect_resp.push_back(resp);
    rd_expect_data.push_back(data);
    rd_req_valid = 1'b1;
    rd_req.addr  = CALIBRATION_BASE + offset;
    #1;
    while (!rd_req_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    rd_req_valid = 1'b0;
  endtask

  task automatic wait_responses();
    while (wr_expect.size() != 0 || rd_expect_resp.size() != 0) @(negedge clk);
  endtask

  task automatic program_epoch(int e);
    for (int ch = 0; ch < CHANNELS; ch++) begin
      csr_write(PEDESTAL + csr_addr_t'(4 * ch), epoch_ped[e][ch], 4'b0011, RESP_OKAY);
      csr_write(GAIN + csr_addr_t'(4 * ch), epoch_gain[e][ch], 4'b0011, RESP_OKAY);
    end
    csr_write(QOFFSET, epoch_qoff[e], 4'b0001, RESP_OKAY);
    for (int ch = 0; ch < CHANNELS; ch += 7) begin
      csr_read(PEDESTAL + csr_addr_t'(4 * ch), epoch_ped[e][ch], RESP_OKAY);
      csr_read(GAIN + csr_addr_t'(4 * ch), epoch_gain[e][ch], RESP_OKAY);
    end
    wait_responses();
  endtask

  // With clk_en low and a quiet port the calibration clock must stay shut, and a
  // copy mismatch must still open it for the refresh and the cycle after
  int calib_clock_edges = 0;

  always @(posedge u_calib.unit_clk) calib_clock_edges++;

  task automatic calib_idle_check();
    int               edges;
    logic [PED_W-1:0] ped_flip;

    repeat (4) @(negedge clk);
    edges = calib_clock_edges;
    repeat (20) @(negedge clk);
    if (calib_clock_edges != edges) begin
      fail($sformatf("calibration clock ran %0d times while idle", calib_clock_edges - edges));
    end

    #1;
    ped_flip = ~u_calib.g_channel[5].u_ped.copy0;
    upset_allowed_until = cycle + 1;
    force u_calib.g_channel[5].u_ped.copy0 = ped_flip;
    #1;
    release u_calib.g_channel[5].u_ped.copy0;
    edges = calib_clock_edges;
    repeat (3) @(negedge clk);
    if (u_calib.g_channel[5].u_ped.copy0 !== u_calib.g_channel[5].u_ped.copy1 ||
        calib_clock_edges - edges != 2) begin
      fail($sformatf("idle pedestal flip: %0d clock edges, copies %h %h", calib_clock_edges - edges,
                     u_calib.g_channel[5].u_ped.copy0, u_calib.g_channel[5].u_ped.copy1));
    end
  endtask

  task automatic register_checks();
    // Access in the first cycle after reset, both directions at once
    wr_expect.push_back(RESP_OKAY);
    rd_expect_resp.push_back(RESP_OKAY);
    rd_expect_data.push_back(32'd256);
    wr_req_valid = 1'b1;
    wr_req.addr  = CALIBRATION_BASE + PEDESTAL + 16'h4;
    wr_req.data  = 32'h0000_1234;
    wr_req.strb  = 4'hF;
    rd_req_valid = 1'b1;
    rd_req.addr  = CALIBRATION_BASE + GAIN;
    #1;
    if (!wr_req_ready || !rd_req_ready) fail("request not taken in the first cycle after reset");
    @(negedge clk);
    wr_req_valid = 1'b0;
    rd_req_valid = 1'b0;
    while (wr_expect.size() != 0) @(negedge clk);
    csr_read(PEDESTAL + 16'h4, 32'h1234, RESP_OKAY);

    // Byte strobes
    csr_write_done(PEDESTAL + 16'h8, 32'hFFFF_ABCD, 4'b0001, RESP_OKAY);
    csr_read(PEDESTAL + 16'h8, 32'h0000_00CD, RESP_OKAY);
    csr_write_done(PEDESTAL + 16'h8, 32'h0000_5600, 4'b0010, RESP_OKAY);
    csr_read(PEDESTAL + 16'h8, 32'h0000_56CD, RESP_OKAY);
    csr_write_done(GAIN + 16'hC, 32'hFFFF_FFFF, 4'b0010, RESP_OKAY);
    csr_read(GAIN + 16'hC, 32'h0000_0F00, RESP_OKAY);
    csr_write_done(GAIN + 16'hC, 32'hFFFF_FFFF, 4'b1100, RESP_OKAY);
    csr_read(GAIN + 16'hC, 32'h0000_0F00, RESP_OKAY);
    csr_write_done(QOFFSET, 32'hFFFF_FFF5, 4'b0001, RESP_OKAY);
    csr_read(QOFFSET, 32'h5, RESP_OKAY);
    csr_write_done(QOFFSET, 32'h0, 4'b0000, RESP_OKAY);
    csr_read(QOFFSET, 32'h5, RESP_OKAY);
    csr_write_done(QOFFSET, 32'h0, 4'b1111, RESP_OKAY);
    csr_read(GAIN + csr_addr_t'(4 * (CHANNELS - 1)), 32'd256, RESP_OKAY);
    csr_read(PEDESTAL + csr_addr_t'(4 * (CHANNELS - 1)), 32'd0, RESP_OKAY);

    // Holes and channels beyond the build
    csr_read(16'h204, 32'h0, RESP_DECERR);
    csr_read(16'h300, 32'h0, RESP_DECERR);
    csr_read(16'h3FC, 32'h0, RESP_DECERR);
    csr_write(16'h208, 32'h1, 4'hF, RESP_DECERR);
    csr_write(16'h3F0, 32'h1, 4'hF, RESP_DECERR);
    if (CHANNELS < 64) begin
      csr_read(PEDESTAL + csr_addr_t'(4 * CHANNELS), 32'h0, RESP_DECERR);
      csr_write(GAIN + csr_addr_t'(4 * CHANNELS), 32'h1, 4'hF, RESP_DECERR);
      csr_read(GAIN + 16'hFC, 32'h0, RESP_DECERR);
    end

    // Back-pressure on the responses
    rd_rsp_ready = 1'b0;
    wr_rsp_ready = 1'b0;
    fork
      begin
        csr_write(PEDESTAL + 16'h10, 32'h77, 4'hF, RESP_OKAY);
        csr_write(PEDESTAL + 16'h14, 32'h78, 4'hF, RESP_OKAY);
      end
      begin
        csr_read(PEDESTAL + 16'h4, 32'h1234, RESP_OKAY);
        csr_read(16'h3FC, 32'h0, RESP_DECERR);
      end
      begin
        repeat (6) @(negedge clk);
        rd_rsp_ready = 1'b1;
        wr_rsp_ready = 1'b1;
      end
    join
    while (wr_expect.size() != 0) @(negedge clk);
    csr_read(PEDESTAL + 16'h14, 32'h78, RESP_OKAY);
    wait_responses();
    write_timing_check();
  endtask

  // A calibration write accepted in cycle D is used from cycle D + 2: a lane
  // word arriving in D + 1 still takes the old pedestal and gain, and the
  // offset output still shows the old value. Lane 0 carries idle beats of
  // word 0 here, so its selected constants are those of channel 0.
  function automatic void check_constants(string when, int unsigned ped_value,
                                          int unsigned gain_value, int unsigned qoff_value);
    if (raw_beat[0].word != 3'd0) fail("write timing check needs word 0 on lane 0");
    if (u_calib.g_lane[0].lane_ped !== PED_W'(ped_value) ||
        u_calib.g_lane[0].lane_gain !== GAIN_W'(gain_value) ||
        q_offset !== QOFF_W'(qoff_value)) begin
      fail($sformatf(
           "%s: pedestal %0d gain %0d offset %0d in use, expected %0d %0d %0d",
           when,
           u_calib.g_lane[0].lane_ped,
           u_calib.g_lane[0].lane_gain,
           q_offset,
           ped_value,
           gain_value,
           qoff_value
           ));
    end
  endfunction

  task automatic timed_write(csr_addr_t offset, csr_data_t data, int unsigned old_ped,
                             int unsigned old_gain, int unsigned old_qoff, int unsigned new_ped,
                             int unsigned new_gain, int unsigned new_qoff);
    wr_expect.push_back(RESP_OKAY);
    wr_req_valid = 1'b1;
    wr_req.addr  = CALIBRATION_BASE + offset;
    wr_req.data  = data;
    wr_req.strb  = 4'hF;
    #1;
    if (!wr_req_ready) fail("write timing check: request not taken at once");
    check_constants($sformatf("write %h, accept cycle", offset), old_ped, old_gain, old_qoff);
    @(negedge clk);
    wr_req_valid = 1'b0;
    #1;
    check_constants($sformatf("write %h, first cycle after the accept", offset), old_ped,
                    old_gain, old_qoff);
    @(negedge clk);
    #1;
    check_constants($sformatf("write %h, second cycle after the accept", offset), new_ped,
                    new_gain, new_qoff);
    @(negedge clk);
    #1;
    check_constants($sformatf("write %h, third cycle after the accept", offset), new_ped,
                    new_gain, new_qoff);
    wait_responses();
  endtask

  task automatic write_timing_check();
    timed_write(PEDESTAL, 32'h0123, 0, 256, 0, 16'h0123, 256, 0);
    timed_write(GAIN, 32'h0456, 16'h0123, 256, 0, 16'h0123, 12'h456, 0);
    timed_write(QOFFSET, 32'h7, 16'h0123, 12'h456, 0, 16'h0123, 12'h456, 7);
    timed_write(PEDESTAL, 32'h0, 16'h0123, 12'h456, 7, 0, 12'h456, 7);
    timed_write(GAIN, 32'd256, 0, 12'h456, 7, 0, 256, 7);
    timed_write(QOFFSET, 32'h0, 0, 256, 7, 0, 256, 0);
    staged_write_flip();
  endtask

  // One flipped copy of the staged write, with every bit turned so that it
  // names a write, must be reported and must not write any register
  task automatic staged_write_flip();
    int unsigned                                   upsets_before;
    logic        [$bits(u_calib.u_stage.copy1)-1:0] stage_flip;
    logic        [                      PED_W-1:0] ped_before [CHANNELS];
    logic        [                     GAIN_W-1:0] gain_before[CHANNELS];

    upsets_before = calib_upsets;
    for (int ch = 0; ch < CHANNELS; ch++) begin
      ped_before[ch]  = u_calib.ped[ch];
      gain_before[ch] = u_calib.gain[ch];
    end
    @(negedge clk);
    #1;
    stage_flip = ~u_calib.u_stage.copy1;
    upset_allowed_until = cycle + 1;
    force u_calib.u_stage.copy1 = stage_flip;
    #1;
    release u_calib.u_stage.copy1;
    repeat (3) @(negedge clk);
    #1;
    check_constants("flipped staged write", 0, 256, 0);
    for (int ch = 0; ch < CHANNELS; ch++) begin
      if (u_calib.ped[ch] !== ped_before[ch] || u_calib.gain[ch] !== gain_before[ch]) begin
        fail($sformatf("flipped staged write changed channel %0d", ch));
      end
    end
    if (calib_upsets == upsets_before) fail("flipped staged write not reported");
  endtask

  initial begin
    build_plan();
    build_expected();
    $display("tb_front: %0d channels, %0d crossings planned", CHANNELS, expected_count);
    started = 1'b1;

    wait (cycle == 0);
    register_checks();

    for (int e = 0; e < EPOCHS; e++) begin
      int program_start;
      int deadline;
      program_start = (e == 0) ? 0 : period_last[epoch_end[e-1]] + 4;
      deadline      = period_start[epoch_first[e]] - 60;
      while (cycle < program_start) @(negedge clk);

      // The gaps carry no frames, so calibration runs with clk_en low while it is programmed
      if (e > 0) calib_clk_en = 1'b0;
      program_epoch(e);
      if (e > 0) begin
        calib_idle_check();
        calib_clk_en = 1'b1;
      end
      if (cycle >= deadline)
        fail($sformatf("epoch %0d programming ran past cycle %0d", e, deadline));
    end

    while (info_queue.size() != 0 && cycle < CYCLES - 1) @(negedge clk);
    @(negedge clk);

    if (start_queue.size() != 0 || energy_queue.size() != 0 || act_queue.size() != 0 ||
        info_queue.size() != 0 || byp_queue.size() != 0) begin
      fail($sformatf(
           "outputs missing: %0d starts, %0d energy, %0d act, %0d info, %0d bypass",
           start_queue.size(),
           energy_queue.size(),
           act_queue.size(),
           info_queue.size(),
           byp_queue.size()
           ));
    end

    // Cover points
    if (seen_sum_zero == 0) fail("not covered: module sum 0");
    if (seen_sum_127 == 0) fail("not covered: module sum 127");
    if (seen_sum_128 == 0) fail("not covered: module sum 128");
    if (seen_sum_large == 0) fail("not covered: large module sum");
    if (seen_full_saturation == 0) fail("not covered: every channel saturated");
    if (seen_clipped == 0) fail("not covered: clipped activation");
    if (seen_resync_drop == 0) fail("not covered: slot cleared by resync");
    if (seen_disabled == 0) fail("not covered: disabled lane");
    if (seen_lane_err == 0) fail("not covered: lane error");
    if (seen_bypass == 0) fail("not covered: bypass crossing");
    if (seen_stretch == 0) fail("not covered: stretched period");
    if (seen_later_frame < 4) fail("not covered: later frame of a used crossing");
    if (seen_earlier_unused < 2) fail("not covered: unused frame ahead of the used one");
    if (calib_upsets == 0 || deskew_upsets == 0 || quant_upsets == 0) begin
      fail($sformatf(
           "injected upsets not reported: calib %0d, deskew %0d, quant %0d",
           calib_upsets,
           deskew_upsets,
           quant_upsets
           ));
    end

    $display(
        "tb_front: %0d crossings, latency after last: start %0d, energy %0d, act %0d, info %0d, bypass %0d",
        expected_count, start_latency, energy_latency, act_latency, info_latency, byp_latency);
    $display(
        "tb_front: covered sum0 %0d sum127 %0d sum128 %0d large %0d full %0d clipped %0d resync %0d disabled %0d err %0d bypass %0d later %0d unused %0d",
        seen_sum_zero, seen_sum_127, seen_sum_128, seen_sum_large, seen_full_saturation,
        seen_clipped, seen_resync_drop, seen_disabled, seen_lane_err, seen_bypass,
        seen_later_frame, seen_earlier_unused);
    $display("tb_front: upset cycles calib %0d deskew %0d quant %0d", calib_upsets, deskew_upsets,
             quant_upsets);
    verdict_given = 1'b1;
    if (errors == 0) begin
      $display("RESULT: PASS");
      $finish;
    end else begin
      $display("RESULT: FAIL");
      $fatal(1, "%0d errors", errors);
    end
  end

  // Cycle watchdog
  initial begin
    #(10 * (CYCLES + 400));
    $display("ERROR: watchdog expired at cycle %0d", cycle);
    $display("RESULT: FAIL");
    $fatal(1, "watchdog");
  end

endmodule
