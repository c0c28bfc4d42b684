// Quantizer. The masked partial sums of a crossing are added into the module
// sum and turned into the shared exponent over three pipeline stages, and the
// deskew unit holds the lane energies back by the same three cycles.
// Each energy beat is then shifted with round half to even and clipped at 127
// in two more stages. Crossings of a bypass mode keep their act beats, with
// zero activations, and also send their energies to the bypass unit. The unit
// has its own gated clock, open only while a crossing is inside.
module sae_quant
  import sae_pkg::*;
#(
    parameter sae_cfg_t CFG = SAE_CFG_DEFAULT,
    localparam int unsigned N_LANES = CFG.n_channels / LANE_CHANNELS
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic             [       2:0] rst_tmr_n,
    input  sae_xing_start_t               xing_start,
    input  sae_energy_beat_t              energy_beat,
    input  logic             [QOFF_W-1:0] q_offset,
    output sae_act_beat_t                 act_beat,
    output sae_act_beat_t                 act_next,
    output sae_xing_info_t                xing_info,
    output sae_energy_beat_t              byp_beat,
    output logic                          upset
);

  localparam int unsigned HALF_W = PSUM_W + 2;
  localparam int unsigned BITLEN_W = $clog2(SUM_W + 1);
  localparam int unsigned EXP_RAW_W = BITLEN_W + 1;
  localparam int unsigned ACT_BITS = 7;
  localparam int unsigned ACT_MAX = (1 << ACT_BITS) - 1;
  // Bits of the module sum that are kept in an activation at exponent zero
  localparam int unsigned KEEP_BITS = 7;

  typedef logic [SUM_W-1:0] sum_t;
  typedef logic [HALF_W-1:0] half_t;
  typedef logic [EXP_W-1:0] exp_t;

  typedef struct packed {
    logic       valid;
    logic       encode;
    logic       first;
    logic       last;
    logic [2:0] index;
    seq_t       seq;
  } act_ctrl_t;

  typedef struct packed {
    logic       valid;
    sae_mode_e  mode;
    logic       first;
    logic [2:0] index;
    seq_t       seq;
  } byp_ctrl_t;

  typedef struct packed {
    logic     valid;
    sae_tag_t tag;
  } info_ctrl_t;

  // Clock tree
  logic           unit_en;
  logic           unit_clk;
  logic           in_flight;

  // ---------------------------------------------------------------------------
  // Module sum and exponent
  // ---------------------------------------------------------------------------

  logic     [1:0] sum_valid;
  logic           sum_valid_upset;
  sae_tag_t       start_tag;
  sae_tag_t       crossing_tag;
  logic           start_tag_upset;
  logic           crossing_tag_upset;

  sae_tmr_reg #(
      .T    (logic [1:0]),
      .RESET('0)
  ) u_sum_valid (
      .clk      (unit_clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (xing_start.valid || (|sum_valid)),
      .d        ({sum_valid[0], xing_start.valid}),
      .q        (sum_valid),
      .upset    (sum_valid_upset)
  );

  sae_tmr_reg #(
      .T    (sae_tag_t),
      .RESET('0)
  ) u_start_tag (
      .clk      (unit_clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (xing_start.valid),
      .d        (xing_start.tag),
      .q        (start_tag),
      .upset    (start_tag_upset)
  );

  sae_tmr_reg #(
      .T    (sae_tag_t),
      .RESET('0)
  ) u_crossing_tag (
      .clk      (unit_clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (sum_valid[1]),
      .d        (start_tag),
      .q        (crossing_tag),
      .upset    (crossing_tag_upset)
  );

  half_t [          1:0] half_sum;
  sum_t                  module_sum;
  sum_t                  crossing_sum;
  exp_t                  exponent;
  logic  [ BITLEN_W-1:0] bitlen;
  logic  [EXP_RAW_W-1:0] exp_raw;
  logic                  half_clk;
  logic                  sum_clk;
  logic                  exp_clk;

  sae_clock_gate u_half_gate (
      .clk (unit_clk),
      .en  (xing_start.valid),
      .gclk(half_clk)
  );

  sae_clock_gate u_sum_gate (
      .clk (unit_clk),
      .en  (sum_valid[0]),
      .gclk(sum_clk)
  );

  sae_clock_gate u_exp_gate (
      .clk (unit_clk),
      .en  (sum_valid[1]),
      .gclk(exp_clk)
  );

  // Two four-lane sums, then the module sum
  always_ff @(posedge half_clk) begin
    half_sum[0] <= half_t'(xing_start.psum[0]) + half_t'(xing_start.psum[1]) +
                   half_t'(xing_start.psum[2]) + half_t'(xing_start.psum[3]);
    half_sum[1] <= half_t'(xing_start.psum[4]) + half_t'(xing_start.psum[5]) +
                   half_t'(xing_start.psum[6]) + half_t'(xing_start.psum[7]);
  end

  always_ff @(posedge sum_clk) begin
    module_sum <= sum_t'(half_sum[0]) + sum_t'(half_sum[1]);
  end

  // Bit length, offset and clamp
  always_comb begin
    bitlen = '0;
    for (int bit_index = 0; bit_index < SUM_W; bit_index++) begin
      if (module_sum[bit_index]) bitlen = BITLEN_W'(bit_index + 1);
    end
    exp_raw = EXP_RAW_W'(bitlen) - EXP_RAW_W'(KEEP_BITS) - EXP_RAW_W'(q_offset);
  end

  // The sum is 22 bits wide, so the exponent can never pass 15 and only the
  // low clamp is needed.
  always_ff @(posedge exp_clk) begin
    exponent     <= exp_raw[EXP_RAW_W-1] ? '0 : exp_raw[EXP_W-1:0];
    crossing_sum <= module_sum;
  end

  // ---------------------------------------------------------------------------
  // Shift and round
  // ---------------------------------------------------------------------------

  act_ctrl_t                                   shift_ctrl;
  act_ctrl_t                                   shift_ctrl_d;
  act_ctrl_t                                   out_ctrl;
  logic                                        shift_upset;
  logic                                        out_upset;
  logic                                        shift_clk;
  logic                                        out_clk;

  logic      [LANE_CHANNELS-1:0][ACT_BITS-1:0] shift_low;
  logic      [LANE_CHANNELS-1:0]               shift_big;
  logic      [LANE_CHANNELS-1:0]               shift_round;
  logic      [LANE_CHANNELS-1:0][ACT_BITS-1:0] low_d;
  logic      [LANE_CHANNELS-1:0]               big_d;
  logic      [LANE_CHANNELS-1:0]               round_d;

  always_comb begin
    shift_ctrl_d = '0;
    if (energy_beat.valid) begin
      shift_ctrl_d.valid  = 1'b1;
      shift_ctrl_d.encode = energy_beat.mode == MODE_ENCODER;
      shift_ctrl_d.first  = energy_beat.first;
      shift_ctrl_d.last   = int'(energy_beat.index) == N_LANES - 1;
      shift_ctrl_d.index  = energy_beat.index;
      shift_ctrl_d.seq    = energy_beat.seq;
    end
  end

  sae_tmr_reg #(
      .T    (act_ctrl_t),
      .RESET('0)
  ) u_shift_ctrl (
      .clk      (unit_clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (energy_beat.valid || shift_ctrl.valid),
      .d        (shift_ctrl_d),
      .q        (shift_ctrl),
      .upset    (shift_upset)
  );

  // We keep only seven result bits plus a flag for anything larger, since every
  // larger value clips to 127 anyway.
  always_comb begin
    for (int word = 0; word < LANE_CHANNELS; word++) begin
      energy_t energy;
      energy_t shifted;
      energy_t dropped;

      energy = energy_beat.energy[word];
      shifted = energy >> exponent;
      dropped = (energy_t'(1) << exponent) - energy_t'(1);
      low_d[word] = shifted[ACT_BITS-1:0];
      big_d[word] = |shifted[ENERGY_W-1:ACT_BITS];
      round_d[word] = (|(energy & (dropped ^ (dropped >> 1)))) &&
                      ((|(energy & (dropped >> 1))) || shifted[0]);
    end
  end

  sae_clock_gate u_shift_gate (
      .clk (unit_clk),
      .en  (energy_beat.valid && shift_ctrl_d.encode),
      .gclk(shift_clk)
  );

  // Zero words travel as flags from here on and leave their word registers
  // unclocked. The word gates hang below the beat gates, so their latches
  // only see the clock of a beat.
  logic [LANE_CHANNELS-1:0] beat_zero;
  logic [LANE_CHANNELS-1:0] shift_zero;

  for (genvar word = 0; word < LANE_CHANNELS; word++) begin : g_beat_zero
    assign beat_zero[word] = energy_beat.energy[word] == '0;
  end

  always_ff @(posedge shift_clk) begin
    shift_zero <= beat_zero;
  end

  for (genvar word = 0; word < LANE_CHANNELS; word++) begin : g_shift_word
    logic                word_clk;
    logic [ACT_BITS-1:0] low_q;
    logic                big_q;
    logic                round_q;

    sae_clock_gate u_word_gate (
        .clk (shift_clk),
        .en  (energy_beat.valid && shift_ctrl_d.encode && !beat_zero[word]),
        .gclk(word_clk)
    );

    always_ff @(posedge word_clk) begin
      low_q   <= low_d[word];
      big_q   <= big_d[word];
      round_q <= round_d[word];
    end

    assign shift_low[word]   = low_q;
    assign shift_big[word]   = big_q;
    assign shift_round[word] = round_q;
  end

  // Round and clip
  logic [LANE_CHANNELS-1:0][ACT_W-1:0] act_d;
  logic [LANE_CHANNELS-1:0]            clipped;
  logic [LANE_CHANNELS-1:0][ACT_W-1:0] act_q;

  always_comb begin
    for (int word = 0; word < LANE_CHANNELS; word++) begin
      logic [ACT_BITS:0] rounded;

      rounded = {1'b0, shift_low[word]} + (ACT_BITS + 1)'(shift_round[word]);
      clipped[word] = shift_ctrl.encode && !shift_zero[word] &&
                      (shift_big[word] || rounded[ACT_BITS]);
      act_d[word] = '0;
      if (shift_ctrl.encode) begin
        act_d[word] = clipped[word] ? ACT_W'(ACT_MAX) : ACT_W'(rounded[ACT_BITS-1:0]);
      end
    end
  end

  sae_tmr_reg #(
      .T    (act_ctrl_t),
      .RESET('0)
  ) u_out_ctrl (
      .clk      (unit_clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (shift_ctrl.valid || out_ctrl.valid),
      .d        (shift_ctrl),
      .q        (out_ctrl),
      .upset    (out_upset)
  );

  sae_clock_gate u_out_gate (
      .clk (unit_clk),
      .en  (shift_ctrl.valid),
      .gclk(out_clk)
  );

  logic [LANE_CHANNELS-1:0] act_zero;

  always_ff @(posedge out_clk) begin
    act_zero <= shift_ctrl.encode ? shift_zero : '1;
  end

  for (genvar word = 0; word < LANE_CHANNELS; word++) begin : g_act_word
    logic             word_clk;
    logic [ACT_W-1:0] act_word_q;

    sae_clock_gate u_word_gate (
        .clk (out_clk),
        .en  (shift_ctrl.valid && shift_ctrl.encode && !shift_zero[word]),
        .gclk(word_clk)
    );

    always_ff @(posedge word_clk) begin
      act_word_q <= act_d[word];
    end

    assign act_q[word] = act_word_q;
  end

  logic unused_out_last;
  assign unused_out_last = out_ctrl.last;

  assign act_beat.valid  = out_ctrl.valid;
  assign act_beat.encode = out_ctrl.encode;
  assign act_beat.first  = out_ctrl.first;
  assign act_beat.index  = out_ctrl.index;
  assign act_beat.seq    = out_ctrl.seq;
  for (genvar word = 0; word < LANE_CHANNELS; word++) begin : g_act_out
    assign act_beat.act[word] = act_zero[word] ? '0 : act_q[word];
  end

  // Beat of the next cycle
  // The encoder registers its weight reads from this copy of the output
  // register's input, so a read still reaches the weight store in the cycle
  // of its act beat.
  assign act_next.valid  = shift_ctrl.valid;
  assign act_next.encode = shift_ctrl.encode;
  assign act_next.first  = shift_ctrl.first;
  assign act_next.index  = shift_ctrl.index;
  assign act_next.seq    = shift_ctrl.seq;
  for (genvar word = 0; word < LANE_CHANNELS; word++) begin : g_act_next
    assign act_next.act[word] = shift_zero[word] ? '0 : act_d[word];
  end

  // ---------------------------------------------------------------------------
  // Crossing result
  // ---------------------------------------------------------------------------

  info_ctrl_t info_ctrl;
  info_ctrl_t info_ctrl_d;
  logic       info_upset;
  logic       info_clk;
  logic       clip_seen;
  logic       clip_total;
  exp_t       info_exponent;
  sum_t       info_sum;
  logic       info_saturated;

  assign clip_total = (shift_ctrl.first ? 1'b0 : clip_seen) || (|clipped);

  always_ff @(posedge out_clk) begin
    clip_seen <= clip_total;
  end

  always_comb begin
    info_ctrl_d       = '0;
    info_ctrl_d.valid = shift_ctrl.valid && shift_ctrl.last;
    info_ctrl_d.tag   = crossing_tag;
    if (!info_ctrl_d.valid) info_ctrl_d.tag = info_ctrl.tag;
  end

  sae_tmr_reg #(
      .T    (info_ctrl_t),
      .RESET('0)
  ) u_info_ctrl (
      .clk      (unit_clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (info_ctrl_d.valid || info_ctrl.valid),
      .d        (info_ctrl_d),
      .q        (info_ctrl),
      .upset    (info_upset)
  );

  sae_clock_gate u_info_gate (
      .clk (unit_clk),
      .en  (info_ctrl_d.valid),
      .gclk(info_clk)
  );

  always_ff @(posedge info_clk) begin
    info_exponent  <= exponent;
    info_sum       <= crossing_sum;
    info_saturated <= clip_total;
  end

  assign xing_info.valid      = info_ctrl.valid;
  assign xing_info.tag        = info_ctrl.tag;
  assign xing_info.exponent   = info_exponent;
  assign xing_info.module_sum = info_sum;
  assign xing_info.saturated  = info_saturated;

  // ---------------------------------------------------------------------------
  // Bypass energies
  // ---------------------------------------------------------------------------

  byp_ctrl_t                                   byp_ctrl;
  byp_ctrl_t                                   byp_ctrl_d;
  logic                                        byp_upset;
  logic                                        byp_load;
  logic                                        byp_clk;
  logic      [LANE_CHANNELS-1:0][ENERGY_W-1:0] byp_energy;

  assign byp_load = energy_beat.valid && (energy_beat.mode != MODE_ENCODER);

  always_comb begin
    byp_ctrl_d = '0;
    if (byp_load) begin
      byp_ctrl_d.valid = 1'b1;
      byp_ctrl_d.mode  = energy_beat.mode;
      byp_ctrl_d.first = energy_beat.first;
      byp_ctrl_d.index = energy_beat.index;
      byp_ctrl_d.seq   = energy_beat.seq;
    end
  end

  sae_tmr_reg #(
      .T    (byp_ctrl_t),
      .RESET('0)
  ) u_byp_ctrl (
      .clk      (unit_clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (byp_load || byp_ctrl.valid),
      .d        (byp_ctrl_d),
      .q        (byp_ctrl),
      .upset    (byp_upset)
  );

  sae_clock_gate u_byp_gate (
      .clk (unit_clk),
      .en  (byp_load),
      .gclk(byp_clk)
  );

  logic [LANE_CHANNELS-1:0] byp_zero;

  always_ff @(posedge byp_clk) begin
    byp_zero <= beat_zero;
  end

  for (genvar word = 0; word < LANE_CHANNELS; word++) begin : g_byp_word
    logic    word_clk;
    energy_t energy_q;

    sae_clock_gate u_word_gate (
        .clk (byp_clk),
        .en  (byp_load && !beat_zero[word]),
        .gclk(word_clk)
    );

    always_ff @(posedge word_clk) begin
      energy_q <= energy_beat.energy[word];
    end

    assign byp_energy[word] = energy_q;
  end

  assign byp_beat.valid = byp_ctrl.valid;
  assign byp_beat.mode  = byp_ctrl.mode;
  assign byp_beat.first = byp_ctrl.first;
  assign byp_beat.index = byp_ctrl.index;
  assign byp_beat.seq   = byp_ctrl.seq;
  for (genvar word = 0; word < LANE_CHANNELS; word++) begin : g_byp_out
    assign byp_beat.energy[word] = byp_zero[word] ? '0 : byp_energy[word];
  end

  assign upset = sum_valid_upset || start_tag_upset || crossing_tag_upset || shift_upset ||
                 out_upset || info_upset || byp_upset;

  // ---------------------------------------------------------------------------
  // Unit clock
  // ---------------------------------------------------------------------------

  assign in_flight = xing_start.valid || (|sum_valid) || energy_beat.valid || shift_ctrl.valid ||
                     out_ctrl.valid || info_ctrl.valid || byp_ctrl.valid;

  sae_unit_gate u_unit_gate (
      .clk   (clk),
      .rst_n (rst_n),
      .active(in_flight),
      .upset (upset),
      .en    (unit_en),
      .gclk  (unit_clk)
  );

`ifndef SYNTHESIS
  a_exponent_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    sum_valid[1] |-> exp_raw[EXP_RAW_W-1] || exp_raw <= EXP_RAW_W'(15));
  a_beats_after_exponent :
  assert property (@(posedge clk) disable iff (!rst_n)
    energy_beat.valid && energy_beat.first |-> !(|sum_valid) && !xing_start.valid);
  a_tree_stages :
  assert property (@(posedge clk) disable iff (!rst_n)
    xing_start.valid || (|sum_valid) || energy_beat.valid || shift_ctrl.valid || info_ctrl_d.valid ||
    byp_load |-> unit_en);
  a_info_once :
  assert property (@(posedge clk) disable iff (!rst_n) xing_info.valid |=> !xing_info.valid);
  a_act_next :
  assert property (@(posedge clk) disable iff (!rst_n) act_next.valid |=> act_beat == $past(
      act_next
  ));
  a_act_order :
  assert property (@(posedge clk) disable iff (!rst_n) act_beat.valid && !act_beat.first |-> $past(
      act_beat.valid
  ) && act_beat.index == $past(
      act_beat.index
  ) + 3'd1);
`endif

endmodule
