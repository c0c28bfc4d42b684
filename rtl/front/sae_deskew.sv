// Deskew buffer. Every lane has eight slots, indexed by the slot number that
// comes with each beat: each word position of a lane has its own 8 x 16 register
// file, and the slot's BX, partial sum and zero flags sit in flops beside it.
// A fixed number of cycles after sched.last we check every lane's slot for the
// crossing, send the tag and the masked partial sums, and then stream the
// lanes' energies out one lane per cycle, which is the only read of each slot.
// Slots of short periods are dropped unread at the same offset. When a move
// leaves no full period on the ten-cycle grid of the last one, we send one
// empty beat in mode 3 there, so that the encoder still runs layer two of the
// crossing it holds. The schedule keeps the unit clock running while crossings
// pass even with clk_en low, since lanes then report errors and send zeros.
module sae_deskew
  import sae_pkg::*;
#(
    parameter sae_cfg_t CFG = SAE_CFG_DEFAULT,
    localparam int unsigned N_LANES = CFG.n_channels / LANE_CHANNELS
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic             [          2:0] rst_tmr_n,
    input  logic                             clk_en,
    input  sae_lane_beat_t   [  N_LANES-1:0] beat_in,
    input  sae_sched_t                       sched,
    input  logic                             resync,
    input  logic             [MAX_LANES-1:0] cfg_lane_en,
    input  sae_mode_e                        cfg_mode,
    input  logic             [          2:0] cfg_out_lanes,
    output sae_xing_start_t                  xing_start,
    output sae_energy_beat_t                 energy_beat,
    output logic                             upset
);

  // The latest lane's commit leaves the link three cycles after sched.last and
  // spends two more in calibration. We check the slots in the cycle it arrives
  // and bypass it into the check.
  localparam int unsigned LINK_COMMIT_DELAY = 3;
  localparam int unsigned CALIB_DELAY = 2;
  localparam int unsigned CHECK_DELAY = LINK_COMMIT_DELAY + CALIB_DELAY;
  // Cycles from the check to the first register file read
  localparam int unsigned STREAM_DELAY = 2;
  // The resync pulse comes in the first cycle of a period, but commits trail
  // their CRC word by five cycles. We clear four cycles after the pulse, in the
  // cycle of the previous period's check, which drops every frame whose CRC word
  // came before the period start while that check still takes its bypass.
  localparam int unsigned CLEAR_DELAY = CHECK_DELAY - 1;
  // The encoder holds the layer two of one crossing
  localparam int unsigned GAP_W = 4;
  localparam logic [GAP_W-1:0] GAP_LIMIT = GAP_W'(PERIOD);
  localparam int unsigned STEP_W = 4;

  typedef logic [SEQ_W-1:0] slot_t;
  typedef logic [PSUM_W-1:0] psum_t;
  typedef logic [DESKEW_SLOTS-1:0] slot_mask_t;
  typedef logic [$clog2(MAX_LANES)-1:0] lane_t;
  typedef logic [CLEAR_DELAY-1:0] clear_delay_t;

  // Where a lane's finished frame sum is found
  typedef enum logic [1:0] {
    DONE_ZERO,
    DONE_RUN,
    DONE_HELD
  } done_src_e;

  typedef struct packed {
    logic  valid;
    slot_t slot;
  } drop_t;
  typedef drop_t [CHECK_DELAY-1:0] drop_line_t;

  // Crossing captured at sched.last
  typedef struct packed {
    logic [CHECK_DELAY-1:0] pending;
    bx_t                    bx;
    seq_t                   seq;
    slot_t                  slot;
    logic                   realign;
    logic                   empty;
  } capture_t;

  // Cycles since the last full period's phase 9, and whether a full period
  // has started since
  typedef struct packed {
    logic [GAP_W-1:0] count;
    logic             full;
  } gap_t;

  localparam gap_t GAP_RESET = '{count: '1, full: 1'b1};

  typedef struct packed {
    logic     valid;
    sae_tag_t tag;
  } start_ctrl_t;

  // Lane stream of the crossing being read
  typedef struct packed {
    logic                 active;
    logic [STEP_W-1:0]    step;
    slot_t                slot;
    logic [MAX_LANES-1:0] lane_ok;
    seq_t                 seq;
    sae_mode_e            mode;
    logic                 empty;
  } stream_t;


  typedef struct packed {
    logic      valid;
    sae_mode_e mode;
    logic      first;
    lane_t     index;
    seq_t      seq;
  } beat_ctrl_t;

  // Clock tree
  logic     unit_en;
  logic     unit_clk;
  logic     in_flight;

  // ---------------------------------------------------------------------------
  // Read schedule
  // ---------------------------------------------------------------------------

  capture_t capture;
  capture_t capture_d;
  logic     capture_we;
  logic     capture_upset;
  logic     check;
  logic     check_full;
  gap_t     gap;
  gap_t     gap_d;
  logic     gap_upset;
  logic     full_start;
  logic     empty_last;

  // Empty period on the grid of the last full one
  assign full_start = sched.run && sched.phase == '0;
  assign empty_last = !gap.full && !full_start && gap.count == GAP_LIMIT;

  always_comb begin
    gap_d = gap;
    if (sched.last) gap_d = '{count: GAP_W'(1), full: 1'b0};
    else if (gap.count <= GAP_LIMIT) gap_d.count = gap.count + 1'b1;
    if (full_start) gap_d.full = 1'b1;
  end

  sae_tmr_reg #(
      .T    (gap_t),
      .RESET(GAP_RESET)
  ) u_gap (
      .clk      (unit_clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (gap_d != gap),
      .d        (gap_d),
      .q        (gap),
      .upset    (gap_upset)
  );

  always_comb begin
    capture_d         = capture;
    capture_d.pending = {capture.pending[CHECK_DELAY-2:0], 1'b0};
    if (sched.last) begin
      capture_d.pending[0] = 1'b1;
      capture_d.bx         = sched.bx;
      capture_d.seq        = sched.seq;
      capture_d.slot       = sched.slot;
      capture_d.realign    = sched.realign;
      capture_d.empty      = 1'b0;
    end else if (empty_last) begin
      capture_d.pending[0] = 1'b1;
      capture_d.empty      = 1'b1;
    end
  end

  if (N_LANES < MAX_LANES) begin : g_unused_lanes
    logic unused_lane_en;
    assign unused_lane_en = ^cfg_lane_en[MAX_LANES-1:N_LANES];
  end

  logic unused_sched;
  assign unused_sched = ^{sched.orbit, sched.short_period};

  // Delayed clear and short-period drops
  clear_delay_t clear_line;
  clear_delay_t clear_line_d;
  logic         clear;
  logic         clear_upset;
  drop_line_t   drop_line;
  drop_line_t   drop_line_d;
  logic         drop_upset;
  drop_t        drop;

  assign clear_line_d = {clear_line[CLEAR_DELAY-2:0], resync};
  assign clear        = clear_line[CLEAR_DELAY-1];

  sae_tmr_reg #(
      .T    (clear_delay_t),
      .RESET('0)
  ) u_clear_line (
      .clk      (unit_clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (resync || (|clear_line)),
      .d        (clear_line_d),
      .q        (clear_line),
      .upset    (clear_upset)
  );

  always_comb begin
    drop_line_d = {drop_line[CHECK_DELAY-2:0], drop_t'(0)};
    drop_line_d[0].valid = sched.short_end;
    drop_line_d[0].slot = sched.short_end ? sched.slot : '0;
  end

  assign drop = drop_line[CHECK_DELAY-1];

  sae_tmr_reg #(
      .T    (drop_line_t),
      .RESET('0)
  ) u_drop_line (
      .clk      (unit_clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (drop_line_d != drop_line),
      .d        (drop_line_d),
      .q        (drop_line),
      .upset    (drop_upset)
  );

  assign capture_we = sched.last || empty_last || (|capture.pending);
  assign check      = capture.pending[CHECK_DELAY-1];
  assign check_full = check && !capture.empty;

  sae_tmr_reg #(
      .T    (capture_t),
      .RESET('0)
  ) u_capture (
      .clk      (unit_clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (capture_we),
      .d        (capture_d),
      .q        (capture),
      .upset    (capture_upset)
  );

  // ---------------------------------------------------------------------------
  // Slots
  // ---------------------------------------------------------------------------

  stream_t                                                stream;
  logic    [N_LANES-1:0]                                  lane_ok;
  logic    [N_LANES-1:0]                                  lane_err;
  psum_t   [N_LANES-1:0]                                  lane_psum;
  logic    [N_LANES-1:0]                                  valid_upset;
  logic    [N_LANES-1:0][LANE_CHANNELS-1:0]               zero_now;
  logic    [N_LANES-1:0][LANE_CHANNELS-1:0]               lane_rd_en;
  logic    [N_LANES-1:0][LANE_CHANNELS-1:0][ENERGY_W-1:0] lane_rd_data;
  logic                                                   stream_read;
  lane_t                                                  stream_lane;

  assign stream_read = stream.active && (stream.step >= STEP_W'(STREAM_DELAY));
  assign stream_lane = lane_t'(stream.step - STEP_W'(STREAM_DELAY));

  for (genvar lane = 0; lane < N_LANES; lane++) begin : g_lane
    sae_lane_beat_t                                       beat;
    logic                                                 write_en;
    logic                                                 commit_en;
    logic                                                 sum_en;
    logic                                                 sum_clk;
    psum_t                                                sum_run;
    psum_t                                                sum_next;
    psum_t                                                sum_done;
    slot_mask_t                                           slot_valid;
    slot_mask_t                                           slot_valid_d;
    bx_t            [DESKEW_SLOTS-1:0]                    slot_bx;
    psum_t          [DESKEW_SLOTS-1:0]                    slot_psum;
    logic           [DESKEW_SLOTS-1:0][LANE_CHANNELS-1:0] slot_zero;
    logic                                                 stored_ok;
    logic                                                 bypass_ok;

    assign beat = beat_in[lane];
    assign write_en = beat.energy_valid && clk_en;
    assign commit_en = beat.commit && clk_en;

    // Partial sum, kept until the commit of its frame. Zero words clock no sum
    // register. A zero first word only sets run_zero, and at the last word we
    // note where the finished sum sits. It is copied into sum_done only when a
    // new frame is about to overwrite sum_run before the commit.
    logic      run_zero;
    done_src_e done_src;
    logic      word_zero;
    logic      first_word;
    logic      last_word;
    psum_t     sum_base;
    psum_t     sum_final;

    assign word_zero  = beat.energy == '0;
    assign first_word = beat.word == '0;
    assign last_word  = beat.word == 3'(LANE_CHANNELS - 1);
    assign sum_base   = (first_word || run_zero) ? '0 : sum_run;
    assign sum_next   = sum_base + psum_t'(beat.energy);
    assign sum_en     = write_en && !word_zero;

    sae_clock_gate u_sum_gate (
        .clk (unit_clk),
        .en  (sum_en),
        .gclk(sum_clk)
    );

    always_ff @(posedge sum_clk) begin
      sum_run <= sum_next;
      if (done_src == DONE_RUN && !last_word) sum_done <= sum_run;
    end

    always_ff @(posedge unit_clk or negedge rst_n) begin
      if (!rst_n) begin
        run_zero <= 1'b1;
        done_src <= DONE_ZERO;
      end else if (write_en) begin
        if (!word_zero) run_zero <= 1'b0;
        else if (first_word) run_zero <= 1'b1;

        if (last_word) done_src <= (word_zero && (first_word || run_zero)) ? DONE_ZERO : DONE_RUN;
        else if (!word_zero && done_src == DONE_RUN) done_src <= DONE_HELD;
      end
    end

    always_comb begin
      case (done_src)
        DONE_RUN:  sum_final = sum_run;
        DONE_HELD: sum_final = sum_done;
        default:   sum_final = '0;
      endcase
    end

    // Energies, one register file per word position
    for (genvar word = 0; word < LANE_CHANNELS; word++) begin : g_word
      logic wr_en;

      assign wr_en = write_en && (beat.word == 3'(word)) && (beat.energy != '0);

      sae_regfile #(
          .WORDS(DESKEW_SLOTS),
          .WIDTH(ENERGY_W)
      ) u_energy (
          .clk    (unit_clk),
          .wr_en  (wr_en),
          .wr_addr(beat.slot),
          .wr_data(beat.energy),
          .rd_en  (lane_rd_en[lane][word]),
          .rd_addr(stream.slot),
          .rd_data(lane_rd_data[lane][word])
      );
    end

    // Slot BX, partial sum and zero flags
    for (genvar slot = 0; slot < DESKEW_SLOTS; slot++) begin : g_slot
      logic                      slot_write;
      logic                      slot_commit;
      logic                      slot_clk;
      bx_t                       bx_q;
      psum_t                     psum_q;
      logic  [LANE_CHANNELS-1:0] zero_q;

      assign slot_write  = write_en && (beat.slot == slot_t'(slot));
      assign slot_commit = commit_en && (beat.slot == slot_t'(slot));

      sae_clock_gate u_slot_gate (
          .clk (unit_clk),
          .en  (slot_write || slot_commit),
          .gclk(slot_clk)
      );

      always_ff @(posedge slot_clk) begin
        if (slot_write) zero_q[beat.word] <= (beat.energy == '0);
        if (slot_commit) begin
          bx_q   <= beat.bx;
          psum_q <= sum_final;
        end
      end

      assign slot_bx[slot]   = bx_q;
      assign slot_psum[slot] = psum_q;
      assign slot_zero[slot] = zero_q;
    end

    // Slot valid bits. A read clears its slot even when a commit to it arrives
    // in the same cycle, because that commit has been bypassed into the check.
    // A stale slot needs no clearing when its lane sends a new frame, since the
    // BX compare rejects it.
    always_comb begin
      slot_valid_d = slot_valid;
      if (commit_en) slot_valid_d[beat.slot] = 1'b1;
      if (check_full) slot_valid_d[capture.slot] = 1'b0;
      if (drop.valid) slot_valid_d[drop.slot] = 1'b0;
      if (clear) slot_valid_d = '0;
    end

    sae_tmr_reg #(
        .T    (slot_mask_t),
        .RESET('0)
    ) u_slot_valid (
        .clk      (unit_clk),
        .rst_tmr_n(rst_tmr_n),
        .we       (commit_en || check_full || drop.valid || clear),
        .d        (slot_valid_d),
        .q        (slot_valid),
        .upset    (valid_upset[lane])
    );

    // Slot check
    assign stored_ok = slot_valid[capture.slot] && (slot_bx[capture.slot] == capture.bx);
    assign bypass_ok = commit_en && (beat.slot == capture.slot) && (beat.bx == capture.bx);

    // With the unit clock off an enabled lane reports an error and sends zeros
    assign lane_ok[lane] = cfg_lane_en[lane] && clk_en && !capture.empty && (stored_ok || bypass_ok);
    assign lane_err[lane] = cfg_lane_en[lane] && !lane_ok[lane];
    assign lane_psum[lane] = !lane_ok[lane] ? '0 : bypass_ok ? sum_final : slot_psum[capture.slot];

    // Stream reads skip zero words and lanes without data
    assign zero_now[lane] = slot_zero[stream.slot];

    for (genvar word = 0; word < LANE_CHANNELS; word++) begin : g_read
      assign lane_rd_en[lane][word] = stream_read && (stream_lane == lane_t'(lane)) &&
                                      stream.lane_ok[lane] && !zero_now[lane][word] && clk_en;
    end
  end

  // ---------------------------------------------------------------------------
  // Crossing start
  // ---------------------------------------------------------------------------

  start_ctrl_t                 start_ctrl;
  start_ctrl_t                 start_ctrl_d;
  logic                        start_upset;
  logic                        psum_clk;
  psum_t       [MAX_LANES-1:0] start_psum;

  always_comb begin
    start_ctrl_d                           = '0;
    start_ctrl_d.valid                     = check_full;
    start_ctrl_d.tag.bx                    = capture.bx;
    start_ctrl_d.tag.seq                   = capture.seq;
    start_ctrl_d.tag.mode                  = cfg_mode;
    start_ctrl_d.tag.n_out                 = cfg_out_lanes;
    start_ctrl_d.tag.lane_err[N_LANES-1:0] = lane_err;
    start_ctrl_d.tag.realign               = capture.realign;
    if (!check_full) start_ctrl_d.tag = start_ctrl.tag;
  end

  sae_tmr_reg #(
      .T    (start_ctrl_t),
      .RESET('0)
  ) u_start_ctrl (
      .clk      (unit_clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (check_full || start_ctrl.valid),
      .d        (start_ctrl_d),
      .q        (start_ctrl),
      .upset    (start_upset)
  );

  sae_clock_gate u_psum_gate (
      .clk (unit_clk),
      .en  (check_full),
      .gclk(psum_clk)
  );

  always_ff @(posedge psum_clk) begin
    start_psum <= '0;
    for (int lane = 0; lane < N_LANES; lane++) start_psum[lane] <= lane_psum[lane];
  end

  assign xing_start.valid = start_ctrl.valid;
  assign xing_start.tag   = start_ctrl.tag;
  assign xing_start.psum  = start_psum;

  // ---------------------------------------------------------------------------
  // Lane stream
  // ---------------------------------------------------------------------------

  stream_t stream_d;
  logic    stream_we;
  logic    stream_upset;

  // A finished stream keeps its slot and lane mask, so the read address and
  // the zero flag select of every register file hold still until the next check
  always_comb begin
    stream_d = stream;
    if (stream.active) begin
      stream_d.step = stream.step + 1'b1;
      if (stream.step == STEP_W'(STREAM_DELAY + N_LANES - 1)) begin
        stream_d.active = 1'b0;
        stream_d.step   = '0;
      end

      // Only the first beat, since the quantizer reports a crossing at its last beat
      if (stream.empty && stream.step == STEP_W'(STREAM_DELAY)) begin
        stream_d.active = 1'b0;
        stream_d.step   = '0;
      end
    end
    if (check) begin
      stream_d.active               = 1'b1;
      stream_d.step                 = '0;
      stream_d.slot                 = capture.slot;
      stream_d.lane_ok              = '0;
      stream_d.lane_ok[N_LANES-1:0] = lane_ok;
      stream_d.seq                  = capture.seq;
      stream_d.mode                 = capture.empty ? MODE_RESERVED : cfg_mode;
      stream_d.empty                = capture.empty;
    end
  end

  assign stream_we = check || stream.active;

  sae_tmr_reg #(
      .T    (stream_t),
      .RESET('0)
  ) u_stream (
      .clk      (unit_clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (stream_we),
      .d        (stream_d),
      .q        (stream),
      .upset    (stream_upset)
  );

  // Energy beats
  beat_ctrl_t                     beat_ctrl;
  beat_ctrl_t                     beat_ctrl_d;
  logic                           beat_upset;
  logic                           keep_clk;
  logic       [LANE_CHANNELS-1:0] keep;

  // The lane select holds after the last beat, and keep with it
  always_comb begin
    beat_ctrl_d       = beat_ctrl;
    beat_ctrl_d.valid = 1'b0;
    if (stream_read) begin
      beat_ctrl_d.valid = 1'b1;
      beat_ctrl_d.mode  = stream.mode;
      beat_ctrl_d.first = stream_lane == '0;
      beat_ctrl_d.index = stream_lane;
      beat_ctrl_d.seq   = stream.seq;
    end
  end

  sae_tmr_reg #(
      .T    (beat_ctrl_t),
      .RESET('0)
  ) u_beat_ctrl (
      .clk      (unit_clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (stream_read || beat_ctrl.valid),
      .d        (beat_ctrl_d),
      .q        (beat_ctrl),
      .upset    (beat_upset)
  );

  sae_clock_gate u_keep_gate (
      .clk (unit_clk),
      .en  (stream_read),
      .gclk(keep_clk)
  );

  always_ff @(posedge keep_clk) begin
    keep <= stream.lane_ok[stream_lane] && clk_en ? ~zero_now[stream_lane] : '0;
  end

  always_comb begin
    energy_beat       = '0;
    energy_beat.valid = beat_ctrl.valid;
    energy_beat.mode  = beat_ctrl.mode;
    energy_beat.first = beat_ctrl.first;
    energy_beat.index = beat_ctrl.index;
    energy_beat.seq   = beat_ctrl.seq;
    for (int word = 0; word < LANE_CHANNELS; word++) begin
      if (keep[word]) energy_beat.energy[word] = lane_rd_data[beat_ctrl.index][word];
    end
  end

  assign upset = capture_upset || start_upset || stream_upset || beat_upset || clear_upset ||
                 drop_upset || gap_upset || (|valid_upset);

  // ---------------------------------------------------------------------------
  // Unit clock
  // ---------------------------------------------------------------------------

  // Slot writes, commits and reads all need clk_en. The rest is schedule work.
  assign in_flight = (gap_d != gap) || capture_we || resync || (|clear_line) ||
                     (drop_line_d != drop_line) || drop.valid || start_ctrl.valid ||
                     stream.active || beat_ctrl.valid;

  sae_unit_gate u_unit_gate (
      .clk   (clk),
      .rst_n (rst_n),
      .active(clk_en || in_flight),
      .upset (upset),
      .en    (unit_en),
      .gclk  (unit_clk)
  );

`ifndef SYNTHESIS
  // Each register file is read once per crossing, by the lane stream, and so
  // never more than once in a cycle.
  for (genvar lane = 0; lane < N_LANES; lane++) begin : g_check
    int unsigned reads;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) reads <= 0;
      else if (stream.active && stream.step == '0) reads <= 0;
      else if (|lane_rd_en[lane]) reads <= reads + 1;
    end

    a_one_read :
    assert property (@(posedge clk) disable iff (!rst_n) |lane_rd_en[lane] |-> reads == 0);
    a_read_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
      |lane_rd_en[lane] |-> stream_read && stream_lane == lane_t'(lane));
    a_beat_kind :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(beat_in[lane].energy_valid && beat_in[lane].commit));
  end

  a_stream_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    check |-> !stream.active || stream.step == STEP_W'(STREAM_DELAY + N_LANES - 1));
  a_empty_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    energy_beat.valid && energy_beat.mode == MODE_RESERVED |-> energy_beat.first);
  a_check_period :
  assert property (@(posedge clk) disable iff (!rst_n) sched.last |-> !(|capture.pending));
  a_empty_alone :
  assert property (@(posedge clk) disable iff (!rst_n) empty_last |-> !(|capture.pending));
  a_drop_not_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    drop.valid && check_full |-> drop.slot != capture.slot);

  // Every load of the unit lands on an open unit clock
  a_tree_slots :
  assert property (@(posedge clk) disable iff (!rst_n)
    check_full || clear || stream_we || stream_read || (|lane_rd_en) |-> unit_en);
`endif

endmodule
