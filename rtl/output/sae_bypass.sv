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
  localparam int unsigned TIME_W = 6;

  // Pipeline depths, counted from the beat on the port
  localparam int unsigned INPUT_STAGES = 1;
  localparam int unsigned SORT_STAGES = 6;
  localparam int unsigned MERGE_STAGES = $clog2(NODE_WIDTH) + 1;
  localparam int unsigned ZS_STAGES = 3;
  localparam int unsigned TOP_READY    = INPUT_STAGES + SORT_STAGES + N_BEATS - 1 +
                                         MERGE_STAGES * TREE_LEVELS;
  localparam int unsigned ZS_READY = INPUT_STAGES + ZS_STAGES + N_BEATS - 1;

  logic                                   unit_clk;

  // Input stage
  logic                                   accept;
  logic                                   beat_valid;
  logic                                   beat_top;
  logic                                   beat_first;
  logic [              2:0]               beat_index;
  logic [LANE_CHANNELS-1:0][ENERGY_W-1:0] beat_energy;
  logic [LANE_CHANNELS-1:0][ ENTRY_W-1:0] beat_entry;

  sae_bypass_input u_input (
      .clk        (unit_clk),
      .rst_n      (rst_n),
      .clk_en     (clk_en),
      .byp_beat   (byp_beat),
      .accept     (accept),
      .beat_valid (beat_valid),
      .beat_top   (beat_top),
      .beat_first (beat_first),
      .beat_index (beat_index),
      .beat_energy(beat_energy)
  );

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

  // Result booking and payload
  logic booked;

  sae_bypass_booking #(
      .TOP_READY(TOP_READY),
      .ZS_READY (ZS_READY),
      .TIME_W   (TIME_W),
      .CHANNEL_W(CHANNEL_W),
      .TOP_COUNT(TOP_COUNT)
  ) u_booking (
      .clk       (unit_clk),
      .rst_n     (rst_n),
      .rst_tmr_n (rst_tmr_n),
      .accept    (accept),
      .byp_beat  (byp_beat),
      .zs_energy (zs_energy),
      .zs_map    (zs_map),
      .zs_count  (zs_count),
      .top_list  (node_list[TREE_LEVELS][TOP_COUNT-1:0]),
      .byp_result(byp_result),
      .booked    (booked),
      .upset     (upset)
  );

  // Unit clock. The booking runs on its own time base, which may stop while no
  // result is booked, so only the clock enable and pending results keep it open.
  logic unit_en;

  sae_unit_gate u_unit_gate (
      .clk   (clk),
      .rst_n (rst_n),
      .active(clk_en || booked),
      .upset (upset),
      .en    (unit_en),
      .gclk  (unit_clk)
  );

  // The tree root keeps only its top entries
  logic unused_tree;

  assign unused_tree = ^{node_index[TREE_LEVELS], node_list[TREE_LEVELS][NODE_WIDTH-1:TOP_COUNT]};

`ifndef SYNTHESIS
  initial begin
    assert (TOP_READY < (1 << TIME_W) && N_BEATS >= 2 && N_BEATS <= MAX_LANES)
    else $fatal(1, "bypass pipeline does not fit its booking");
  end

  // Beats of a crossing come in lane order on consecutive cycles
  a_beat_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept && !byp_beat.first |->
      u_input.beat_valid && byp_beat.index == u_input.beat_index + 3'd1);
  a_first_index :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept && byp_beat.first |-> byp_beat.index == '0);

  // A crossing never books over one still in flight
  a_flight_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept && byp_beat.first |-> !u_booking.flight_q[byp_beat.seq].pending);

  a_one_due :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      u_booking.top_due
  ) && $onehot0(
      u_booking.zs_due
  ));
  a_defer_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
    u_booking.emit_q.deferred.valid |-> !u_booking.top_emit && !(|u_booking.zs_due));

  // The booking and the datapath agree on when the top-12 list is ready
  a_top_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    u_booking.top_emit |-> node_valid[TREE_LEVELS] && node_last[TREE_LEVELS]);

  // Gated groups hold while their gate is shut, and no beat enters a shut group
  a_input_held :
  assert property (@(posedge clk) disable iff (!rst_n) !u_input.input_active |=> $stable(
      {u_input.beat_valid, u_input.beat_top, u_input.beat_index, u_input.beat_energy}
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
  assert property (@(posedge clk) disable iff (!rst_n) u_input.input_active |-> unit_en);
  a_tree_zero_sup :
  assert property (@(posedge clk) disable iff (!rst_n) zs_active |-> unit_en);
  a_tree_top :
  assert property (@(posedge clk) disable iff (!rst_n) top_active |-> unit_en);
  a_tree_result :
  assert property (@(posedge clk) disable iff (!rst_n)
    u_booking.top_emit || u_booking.zs_emit |-> unit_en);
`endif

endmodule
