// Control of the deskew buffer. A fixed number of cycles after sched.last we
// check every lane's slot for the crossing, send the tag and the masked partial
// sums, and then stream the lanes' energies out one lane per cycle, which is
// the only read of each slot. Slots of short periods are dropped unread at the
// same offset, and when a move leaves no full period on the ten-cycle grid of
// the last one we send one empty beat in mode 3 there, so that the encoder
// still runs layer two of the crossing it holds. Busy keeps the unit clock
// running while crossings pass even with clk_en low, since lanes then report
// errors and send zeros.
module sae_deskew_control
  import sae_pkg::*;
#(
    parameter sae_cfg_t CFG = SAE_CFG_DEFAULT,
    localparam int unsigned N_LANES = CFG.n_channels / LANE_CHANNELS
) (
    // The free clock and rst_n serve only the assertions
    input  logic                                                                 clk,
    input  logic                                                                 unit_gclk,
    input  logic                                                                 rst_n,
    input  logic             [             2:0]                                  rst_tmr_n,
    input  logic                                                                 clk_en,
    input  sae_sched_t                                                           sched,
    input  logic                                                                 resync,
    input  logic             [   MAX_LANES-1:0]                                  cfg_lane_en,
    input  sae_mode_e                                                            cfg_mode,
    input  logic             [             2:0]                                  cfg_out_lanes,
    output logic                                                                 check_full,
    output logic             [       SEQ_W-1:0]                                  check_slot,
    output bx_t                                                                  check_bx,
    output logic                                                                 drop_valid,
    output logic             [       SEQ_W-1:0]                                  drop_slot,
    output logic                                                                 clear,
    output logic                                                                 clear_pending,
    output logic             [DESKEW_SLOTS-1:0]                                  closed,
    output logic             [       SEQ_W-1:0]                                  read_slot,
    output logic             [     N_LANES-1:0]                                  lane_read,
    input  logic             [     N_LANES-1:0]                                  lane_found,
    input  logic             [     N_LANES-1:0][       PSUM_W-1:0]               lane_check_psum,
    input  logic             [     N_LANES-1:0][LANE_CHANNELS-1:0]               lane_read_zero,
    input  logic             [     N_LANES-1:0][LANE_CHANNELS-1:0][ENERGY_W-1:0] lane_read_data,
    output sae_xing_start_t                                                      xing_start,
    output sae_energy_beat_t                                                     energy_beat,
    output logic                                                                 busy,
    output logic                                                                 upset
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
  typedef logic [$clog2(MAX_LANES)-1:0] lane_t;
  typedef logic [CLEAR_DELAY-1:0] clear_delay_t;
  typedef logic [DESKEW_SLOTS-1:0] slot_mask_t;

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

  // ---------------------------------------------------------------------------
  // Read schedule
  // ---------------------------------------------------------------------------

  capture_t capture;
  capture_t capture_d;
  logic     capture_we;
  logic     capture_upset;
  logic     check;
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
      .clk      (unit_gclk),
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
  logic         clear_upset;
  drop_line_t   drop_line;
  drop_line_t   drop_line_d;
  logic         drop_upset;
  drop_t        drop;

  assign clear_line_d  = {clear_line[CLEAR_DELAY-2:0], resync};
  assign clear         = clear_line[CLEAR_DELAY-1];
  assign clear_pending = resync || (|clear_line);

  sae_tmr_reg #(
      .T    (clear_delay_t),
      .RESET('0)
  ) u_clear_line (
      .clk      (unit_gclk),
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
      .clk      (unit_gclk),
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
      .clk      (unit_gclk),
      .rst_tmr_n(rst_tmr_n),
      .we       (capture_we),
      .d        (capture_d),
      .q        (capture),
      .upset    (capture_upset)
  );

  // ---------------------------------------------------------------------------
  // Lane check and turns
  // ---------------------------------------------------------------------------

  stream_t               stream;
  logic    [N_LANES-1:0] lane_ok;
  logic    [N_LANES-1:0] lane_err;
  psum_t   [N_LANES-1:0] lane_psum;
  logic                  stream_read;
  lane_t                 stream_lane;

  assign check_slot  = capture.slot;
  assign check_bx    = capture.bx;
  assign drop_valid  = drop.valid;
  assign drop_slot   = drop.slot;
  assign read_slot   = stream.slot;

  assign stream_read = stream.active && (stream.step >= STEP_W'(STREAM_DELAY));
  assign stream_lane = lane_t'(stream.step - STEP_W'(STREAM_DELAY));

  for (genvar lane = 0; lane < N_LANES; lane++) begin : g_lane
    assign lane_read[lane] = stream_read && (stream_lane == lane_t'(lane)) && stream.lane_ok[lane];

    // With the unit clock off an enabled lane reports an error and sends zeros
    assign lane_ok[lane]   = cfg_lane_en[lane] && clk_en && !capture.empty && lane_found[lane];
    assign lane_err[lane]  = cfg_lane_en[lane] && !lane_ok[lane];
    assign lane_psum[lane] = !lane_ok[lane] ? '0 : lane_check_psum[lane];
  end

  // Closed slots. A slot closes at the check or drop of its crossing and takes
  // no frame until the next crossing that maps to it can send one. Frames of
  // crossing b have their header in the periods of b-WINDOW to b, so we free
  // slot s+WINDOW+1 at the end of the period with slot s. A late frame of the old crossing
  // has a beat while its slot is closed and stays cut to its commit, and this
  // also holds after short periods, which have no check of their own.
  localparam int unsigned FREE_AHEAD = WINDOW + 1;

  slot_mask_t closed_d;
  logic       closed_upset;
  logic       period_end;
  slot_t      free_slot;

  assign period_end = sched.last || sched.short_end;
  assign free_slot  = sched.slot + slot_t'(FREE_AHEAD);

  always_comb begin
    closed_d = closed;
    if (period_end) closed_d[free_slot] = 1'b0;
    if (check_full) closed_d[capture.slot] = 1'b1;
    if (drop.valid) closed_d[drop.slot] = 1'b1;
  end

  sae_tmr_reg #(
      .T    (slot_mask_t),
      .RESET('0)
  ) u_closed (
      .clk      (unit_gclk),
      .rst_tmr_n(rst_tmr_n),
      .we       (period_end || check_full || drop.valid),
      .d        (closed_d),
      .q        (closed),
      .upset    (closed_upset)
  );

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
      .clk      (unit_gclk),
      .rst_tmr_n(rst_tmr_n),
      .we       (check_full || start_ctrl.valid),
      .d        (start_ctrl_d),
      .q        (start_ctrl),
      .upset    (start_upset)
  );

  sae_clock_gate u_psum_gate (
      .clk (unit_gclk),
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
      .clk      (unit_gclk),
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
      .clk      (unit_gclk),
      .rst_tmr_n(rst_tmr_n),
      .we       (stream_read || beat_ctrl.valid),
      .d        (beat_ctrl_d),
      .q        (beat_ctrl),
      .upset    (beat_upset)
  );

  sae_clock_gate u_keep_gate (
      .clk (unit_gclk),
      .en  (stream_read),
      .gclk(keep_clk)
  );

  always_ff @(posedge keep_clk) begin
    keep <= stream.lane_ok[stream_lane] && clk_en ? ~lane_read_zero[stream_lane] : '0;
  end

  always_comb begin
    energy_beat       = '0;
    energy_beat.valid = beat_ctrl.valid;
    energy_beat.mode  = beat_ctrl.mode;
    energy_beat.first = beat_ctrl.first;
    energy_beat.index = beat_ctrl.index;
    energy_beat.seq   = beat_ctrl.seq;
    for (int word = 0; word < LANE_CHANNELS; word++) begin
      if (keep[word]) energy_beat.energy[word] = lane_read_data[beat_ctrl.index][word];
    end
  end

  assign upset = capture_upset || start_upset || stream_upset || beat_upset || clear_upset ||
                 drop_upset || gap_upset || closed_upset;

  // Slot writes, commits and reads all need clk_en. The rest is schedule work.
  assign busy = (gap_d != gap) || capture_we || resync || (|clear_line) ||
                (drop_line_d != drop_line) || drop.valid || start_ctrl.valid ||
                stream.active || beat_ctrl.valid;

`ifndef SYNTHESIS
  for (genvar lane = 0; lane < N_LANES; lane++) begin : g_check
    a_read_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
      lane_read[lane] |-> stream_read && stream_lane == lane_t'(lane));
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
  a_closed_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) check_full |-> !closed[capture.slot]);
  a_drop_open :
  assert property (@(posedge clk) disable iff (!rst_n) drop.valid |-> !closed[drop.slot]);
  a_free_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
    period_end |-> !(check_full && capture.slot == free_slot) &&
                   !(drop.valid && drop.slot == free_slot));
  a_drop_not_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    drop.valid && check_full |-> drop.slot != capture.slot);
`endif

endmodule
