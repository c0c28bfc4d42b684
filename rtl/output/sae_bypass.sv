// Bypass formats. Calibrated energies arrive one input lane per beat. In
// zero-suppression mode they go through the hit compaction, and in top-12 mode
// each beat is sorted and the sorted beats are merged by a tree of pipelined
// nodes, one node per level used in turn by the lists of that level. A
// triplicated table books each crossing's result for a fixed cycle after its
// first beat, which depends only on the mode.
module sae_bypass
  import sae_pkg::*;
#(
    parameter sae_cfg_t CFG = SAE_CFG_DEFAULT
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic             [         2:0] rst_tmr_n,
    input  logic                            clk_en,
    input  sae_energy_beat_t                byp_beat,
    input  logic             [ENERGY_W-1:0] zs_threshold,
    output sae_byp_result_t                 byp_result,
    output logic                            upset
);

  localparam int unsigned N_BEATS = CFG.n_channels / LANE_CHANNELS;
  localparam int unsigned TREE_LEVELS = $clog2(N_BEATS);
  localparam int unsigned CHANNEL_W = 6;
  localparam int unsigned ENTRY_W = 1 + ENERGY_W + CHANNEL_W;
  localparam int unsigned NODE_WIDTH = 16;
  localparam int unsigned TOP_COUNT = 12;
  localparam int unsigned ZS_LIST = BYP_WORDS - 5;
  localparam int unsigned SLOTS = 1 << SEQ_W;
  localparam int unsigned TIME_W = 6;

  // Pipeline depths, counted from the beat on the port
  localparam int unsigned INPUT_STAGES = 1;
  localparam int unsigned SORT_STAGES = 6;
  localparam int unsigned MERGE_STAGES = $clog2(NODE_WIDTH) + 1;
  localparam int unsigned ZS_STAGES = 3;
  localparam int unsigned TOP_READY    = INPUT_STAGES + SORT_STAGES + N_BEATS - 1 +
                                         MERGE_STAGES * TREE_LEVELS;
  localparam int unsigned ZS_READY = INPUT_STAGES + ZS_STAGES + N_BEATS - 1;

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

  logic                                   unit_clk;

  // Input stage
  logic                                   accept;
  logic                                   input_active;
  logic                                   input_clk;
  logic                                   beat_valid;
  logic                                   beat_top;
  logic                                   beat_first;
  logic [              2:0]               beat_index;
  logic [LANE_CHANNELS-1:0][ENERGY_W-1:0] beat_energy;
  logic [LANE_CHANNELS-1:0][ ENTRY_W-1:0] beat_entry;

  assign accept = clk_en && byp_beat.valid &&
                  (byp_beat.mode == MODE_ZERO_SUP || byp_beat.mode == MODE_TOP12);

  assign input_active = accept || (clk_en && beat_valid);

  sae_clock_gate u_gate_input (
      .clk (unit_clk),
      .en  (input_active),
      .gclk(input_clk)
  );

  always_ff @(posedge input_clk or negedge rst_n) begin
    if (!rst_n) beat_valid <= 1'b0;
    else if (clk_en) beat_valid <= accept;
  end

  always_ff @(posedge input_clk) begin
    if (accept) begin
      beat_top    <= byp_beat.mode == MODE_TOP12;
      beat_first  <= byp_beat.first;
      beat_index  <= byp_beat.index;
      beat_energy <= byp_beat.energy;
    end
  end

  // An entry compares as one number, so the larger energy wins and the lower
  // channel breaks a tie. Empty entries are zero and lose to every channel.
  always_comb begin
    for (int k = 0; k < LANE_CHANNELS; k++) begin
      beat_entry[k] = {1'b1, beat_energy[k], ~CHANNEL_W'(beat_index * LANE_CHANNELS + k)};
    end
  end

  // Zero suppression
  logic                                             zs_active;
  logic                                             zs_clk;
  logic                                             zs_busy;
  logic [                ZS_LIST-1:0][ENERGY_W-1:0] zs_energy;
  logic [MAX_LANES*LANE_CHANNELS-1:0]               zs_map;
  logic [                        6:0]               zs_count;

  assign zs_active = clk_en && ((beat_valid && !beat_top) || zs_busy);

  sae_clock_gate u_gate_zero_sup (
      .clk (unit_clk),
      .en  (zs_active),
      .gclk(zs_clk)
  );

  sae_zero_sup #(
      .LIST_LEN(ZS_LIST)
  ) u_zero_sup (
      .clk       (zs_clk),
      .rst_n     (rst_n),
      .en        (clk_en),
      .in_valid  (beat_valid && !beat_top),
      .in_first  (beat_first),
      .in_index  (beat_index),
      .in_energy (beat_energy),
      .threshold (zs_threshold),
      .hit_energy(zs_energy),
      .hit_map   (zs_map),
      .hit_count (zs_count),
      .busy      (zs_busy)
  );

  // Top-12 sort and merge tree
  logic                                  top_active;
  logic                                  top_clk;
  logic                                  sort_busy;
  logic [  TREE_LEVELS-1:0]              merge_busy;
  logic                                  sorted_valid;
  logic [              2:0]              sorted_index;
  logic                                  sorted_last;
  logic [LANE_CHANNELS-1:0][ENTRY_W-1:0] sorted_list;

  assign top_active = clk_en && ((beat_valid && beat_top) || sort_busy || |merge_busy);

  sae_clock_gate u_gate_top (
      .clk (unit_clk),
      .en  (top_active),
      .gclk(top_clk)
  );

  sae_sort8 #(
      .ENTRY_W(ENTRY_W)
  ) u_sort8 (
      .clk      (top_clk),
      .rst_n    (rst_n),
      .en       (clk_en),
      .in_valid (beat_valid && beat_top),
      .in_index (beat_index),
      .in_last  (beat_index == 3'(N_BEATS - 1)),
      .in_list  (beat_entry),
      .out_valid(sorted_valid),
      .out_index(sorted_index),
      .out_last (sorted_last),
      .out_list (sorted_list),
      .busy     (sort_busy)
  );

  logic [TREE_LEVELS:0]                              node_valid;
  logic [TREE_LEVELS:0][           2:0]              node_index;
  logic [TREE_LEVELS:0]                              node_last;
  logic [TREE_LEVELS:0][NODE_WIDTH-1:0][ENTRY_W-1:0] node_list;

  assign node_valid[0] = sorted_valid;
  assign node_index[0] = sorted_index;
  assign node_last[0]  = sorted_last;

  always_comb begin
    node_list[0]                    = '0;
    node_list[0][LANE_CHANNELS-1:0] = sorted_list;
  end

  for (genvar level = 0; level < TREE_LEVELS; level++) begin : g_level
    sae_top_merge #(
        .ENTRY_W(ENTRY_W),
        .WIDTH  (NODE_WIDTH),
        .KEEP   (TOP_COUNT)
    ) u_merge (
        .clk      (top_clk),
        .rst_n    (rst_n),
        .en       (clk_en),
        .in_valid (node_valid[level]),
        .in_index (node_index[level]),
        .in_last  (node_last[level]),
        .in_list  (node_list[level]),
        .out_valid(node_valid[level+1]),
        .out_index(node_index[level+1]),
        .out_last (node_last[level+1]),
        .out_list (node_list[level+1]),
        .busy     (merge_busy[level])
    );
  end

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
      top_payload[k]                       = node_list[TREE_LEVELS][k][CHANNEL_W+:ENERGY_W];
      top_channels[CHANNEL_W*k+:CHANNEL_W] = ~node_list[TREE_LEVELS][k][CHANNEL_W-1:0];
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
      .clk      (unit_clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (1'b1),
      .d        (now_q + time_t'(1)),
      .q        (now_q),
      .upset    (tmr_upset[0])
  );

  sae_tmr_reg #(
      .T(flight_table_t)
  ) u_flight (
      .clk      (unit_clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (flight_d != flight_q),
      .d        (flight_d),
      .q        (flight_q),
      .upset    (tmr_upset[1])
  );

  sae_tmr_reg #(
      .T(emit_ctl_t)
  ) u_emit (
      .clk      (unit_clk),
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
      .clk  (unit_clk),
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

  // Unit clock. The booking runs on its own time base, which may stop while no
  // result is booked, so only the clock enable and pending results keep it open.
  logic unit_en;
  logic booked;

  always_comb begin
    booked = emit_q.deferred.valid || emit_q.result.valid;
    for (int s = 0; s < SLOTS; s++) booked |= flight_q[s].pending;
  end

  sae_unit_gate u_unit_gate (
      .clk   (clk),
      .rst_n (rst_n),
      .active(clk_en || booked),
      .upset (upset),
      .en    (unit_en),
      .gclk  (unit_clk)
  );

  // The tree root keeps only its top entries, and their occupied bits are set
  logic unused_tree;
  always_comb begin
    unused_tree = ^{node_index[TREE_LEVELS], node_list[TREE_LEVELS][NODE_WIDTH-1:TOP_COUNT]};
    for (int k = 0; k < TOP_COUNT; k++) unused_tree ^= node_list[TREE_LEVELS][k][ENTRY_W-1];
  end

`ifndef SYNTHESIS
  initial begin
    assert (TOP_READY < (1 << TIME_W) && N_BEATS >= 2 && N_BEATS <= MAX_LANES)
    else $fatal(1, "bypass pipeline does not fit its booking");
  end

  // Beats of a crossing come in lane order on consecutive cycles
  a_beat_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept && !byp_beat.first |-> beat_valid && byp_beat.index == beat_index + 3'd1);
  a_first_index :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept && byp_beat.first |-> byp_beat.index == '0);

  // A crossing never books over one still in flight
  a_flight_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept && byp_beat.first |-> !flight_q[byp_beat.seq].pending);

  // The booking and the datapath agree on when the top-12 list is ready
  a_top_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    top_emit |-> node_valid[TREE_LEVELS] && node_last[TREE_LEVELS]);
  a_one_due :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(top_due) && $onehot0(zs_due));
  a_defer_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
    emit_q.deferred.valid |-> !top_emit && !(|zs_due));

  // Gated groups hold while their gate is shut, and no beat enters a shut group
  a_input_held :
  assert property (@(posedge clk) disable iff (!rst_n) !input_active |=> $stable(
      {beat_valid, beat_top, beat_index, beat_energy}
  ));
  a_top_held :
  assert property (@(posedge clk) disable iff (!rst_n) !top_active |=> $stable(
      {sorted_valid, sorted_list, node_valid, node_list}
  ));
  a_zero_sup_held :
  assert property (@(posedge clk) disable iff (!rst_n) !zs_active |=> $stable(
      {zs_energy, zs_map, zs_count}
  ));

  // Gate tree
  a_tree_input :
  assert property (@(posedge clk) disable iff (!rst_n) input_active |-> unit_en);
  a_tree_zero_sup :
  assert property (@(posedge clk) disable iff (!rst_n) zs_active |-> unit_en);
  a_tree_top :
  assert property (@(posedge clk) disable iff (!rst_n) top_active |-> unit_en);
  a_tree_result :
  assert property (@(posedge clk) disable iff (!rst_n) top_emit || zs_emit |-> unit_en);
`endif

endmodule
