// Result booking of the bypass. A triplicated table books each crossing's
// result for a fixed cycle after its first beat, which depends only on the
// mode, and in that cycle the result register takes the payload of the hit
// list or of the top-12 list. The booking counts on its own time base, which
// runs on the unit clock.
module sae_bypass_booking
  import sae_pkg::*;
#(
    parameter int unsigned TOP_READY = 29,  // first beat to top-12 list, 64 channels
    parameter int unsigned ZS_READY = 11,  // first beat to hit list, 64 channels
    parameter int unsigned TIME_W = 6,
    parameter int unsigned CHANNEL_W = 6,
    parameter int unsigned TOP_COUNT = 12,
    localparam int unsigned ZS_LIST = BYP_WORDS - 5,
    localparam int unsigned ENTRY_W = 1 + ENERGY_W + CHANNEL_W
) (
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] rst_tmr_n,

    input logic             accept,
    input sae_energy_beat_t byp_beat,

    input logic [                ZS_LIST-1:0][ENERGY_W-1:0] zs_energy,
    input logic [MAX_LANES*LANE_CHANNELS-1:0]               zs_map,
    input logic [                        6:0]               zs_count,
    input logic [              TOP_COUNT-1:0][ ENTRY_W-1:0] top_list,

    output sae_byp_result_t byp_result,
    output logic            booked,
    output logic            upset
);

  localparam int unsigned SLOTS = 1 << SEQ_W;

  // Payload words
  localparam int unsigned ZS_COUNT_WORD = 0;
  localparam int unsigned ZS_MAP_WORD = 1;
  localparam int unsigned ZS_MAP_WORDS = 4;
  localparam int unsigned ZS_HIT_WORD = 5;
  localparam int unsigned TOP_CHAN_WORD = TOP_COUNT;
  localparam int unsigned TOP_CHAN_W = 80;

  typedef logic [TIME_W-1:0] time_t;

  typedef struct packed {
    logic  pending;
    logic  top;
    time_t due;
  } flight_t;
  typedef flight_t [SLOTS-1:0] flight_table_t;

  typedef struct packed {
    logic valid;
    seq_t seq;
  } result_ctl_t;

  typedef struct packed {
    result_ctl_t deferred;
    result_ctl_t result;
  } emit_ctl_t;

  // Payload of either mode
  logic [ BYP_WORDS-1:0][15:0] zs_payload;
  logic [ BYP_WORDS-1:0][15:0] top_payload;
  logic [TOP_CHAN_W-1:0]       top_channels;

  always_comb begin
    zs_payload                = '0;
    zs_payload[ZS_COUNT_WORD] = 16'(zs_count);
    for (int w = 0; w < ZS_MAP_WORDS; w++) zs_payload[ZS_MAP_WORD+w] = zs_map[16*w+:16];
    for (int h = 0; h < ZS_LIST; h++) zs_payload[ZS_HIT_WORD+h] = zs_energy[h];
  end

  always_comb begin
    top_payload  = '0;
    top_channels = '0;
    for (int k = 0; k < TOP_COUNT; k++) begin
      top_payload[k]                       = top_list[k][CHANNEL_W+:ENERGY_W];
      top_channels[CHANNEL_W*k+:CHANNEL_W] = ~top_list[k][CHANNEL_W-1:0];
    end
    for (int w = 0; w < TOP_CHAN_W / 16; w++) top_payload[TOP_CHAN_WORD+w] = top_channels[16*w+:16];
  end

  // Result booking
  time_t                     now_q;
  flight_table_t             flight_q;
  flight_table_t             flight_d;
  emit_ctl_t                 emit_q;
  emit_ctl_t                 emit_d;
  logic          [      2:0] tmr_upset;

  logic          [SLOTS-1:0] top_due;
  logic          [SLOTS-1:0] zs_due;
  seq_t                      top_seq;
  seq_t                      zs_seq;
  logic                      top_emit;
  logic                      zs_emit;
  seq_t                      zs_emit_seq;

  always_comb begin
    top_due = '0;
    zs_due  = '0;
    top_seq = '0;
    zs_seq  = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (flight_q[s].pending && flight_q[s].due == now_q) begin
        top_due[s] = flight_q[s].top;
        zs_due[s]  = !flight_q[s].top;
        if (flight_q[s].top) top_seq = seq_t'(s);
        else zs_seq = seq_t'(s);
      end
    end
  end

  // When a top-12 and a zero-suppression result fall due together, which takes
  // a schedule move between modes, the zero-suppression one goes a cycle later.
  // Its hit list stays intact for that cycle.
  assign top_emit    = |top_due;
  assign zs_emit     = emit_q.deferred.valid || (|zs_due && !top_emit);
  assign zs_emit_seq = emit_q.deferred.valid ? emit_q.deferred.seq : zs_seq;

  always_comb begin
    flight_d = flight_q;
    for (int s = 0; s < SLOTS; s++) begin
      if (top_due[s] || zs_due[s]) flight_d[s].pending = 1'b0;
    end
    if (accept && byp_beat.first) begin
      flight_d[byp_beat.seq] = '{
          pending: 1'b1,
          top: byp_beat.mode == MODE_TOP12,
          due: now_q + time_t'(byp_beat.mode == MODE_TOP12 ? TOP_READY : ZS_READY)
      };
    end
  end

  always_comb begin
    emit_d.deferred = '{valid: |zs_due && top_emit, seq: zs_seq};
    emit_d.result   = '0;
    if (top_emit) emit_d.result = '{valid: 1'b1, seq: top_seq};
    else if (zs_emit) emit_d.result = '{valid: 1'b1, seq: zs_emit_seq};
  end

  sae_tmr_reg #(
      .T(time_t),
      .GATED(1'b0)
  ) u_now (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (1'b1),
      .d        (now_q + time_t'(1)),
      .q        (now_q),
      .upset    (tmr_upset[0])
  );

  sae_tmr_reg #(
      .T(flight_table_t)
  ) u_flight (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (flight_d != flight_q),
      .d        (flight_d),
      .q        (flight_q),
      .upset    (tmr_upset[1])
  );

  sae_tmr_reg #(
      .T(emit_ctl_t)
  ) u_emit (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (emit_d != emit_q),
      .d        (emit_d),
      .q        (emit_q),
      .upset    (tmr_upset[2])
  );

  // Result register
  typedef struct packed {
    logic [6:0]                 hits;
    logic [BYP_WORDS-1:0][15:0] payload;
  } result_data_t;

  result_data_t result_next;
  result_data_t result_q;

  assign result_next = top_emit ?
      '{hits: '0, payload: top_payload} :
      '{hits: zs_count, payload: zs_payload};

  sae_gated_reg #(
      .T        (result_data_t),
      .HAS_RESET(1'b0)
  ) u_result (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (top_emit || zs_emit),
      .d    (result_next),
      .q    (result_q)
  );

  assign byp_result = '{
          valid: emit_q.result.valid,
          seq: emit_q.result.seq,
          hits: result_q.hits,
          payload: result_q.payload
      };

  assign upset = |tmr_upset;

  always_comb begin
    booked = emit_q.deferred.valid || emit_q.result.valid;
    for (int s = 0; s < SLOTS; s++) booked |= flight_q[s].pending;
  end

  // The input registers take the rest of the beat, and every top entry is occupied
  logic unused_inputs;

  always_comb begin
    unused_inputs = ^{byp_beat.valid, byp_beat.index, byp_beat.energy};
    for (int k = 0; k < TOP_COUNT; k++) unused_inputs ^= top_list[k][ENTRY_W-1];
  end

endmodule
