// Zero suppression of one crossing. Each beat's hits are compacted within the
// beat, then written into the hit list at the running count of the beats
// before it. Hits past the list length are dropped here, and the formatter
// cuts the list again to the capacity of the frame. The threshold is taken at
// the crossing's first beat and held for its later beats.
module sae_zero_sup
  import sae_pkg::*;
#(
    parameter int unsigned LIST_LEN = 32
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                                             en,
    input  logic                                             in_valid,
    input  logic                                             in_first,
    input  logic [                        2:0]               in_index,
    input  logic [          LANE_CHANNELS-1:0][ENERGY_W-1:0] in_energy,
    input  logic [               ENERGY_W-1:0]               threshold,
    output logic [               LIST_LEN-1:0][ENERGY_W-1:0] hit_energy,
    output logic [MAX_LANES*LANE_CHANNELS-1:0]               hit_map,
    output logic [                        6:0]               hit_count,
    output logic                                             busy
);

  localparam int unsigned CH = LANE_CHANNELS;

  typedef logic [CH-1:0][ENERGY_W-1:0] beat_t;

  // Stage 1: threshold
  logic  [ENERGY_W-1:0] threshold_q;
  logic  [ENERGY_W-1:0] compare_threshold;
  logic                 hit_valid;
  logic                 hit_first;
  logic  [         2:0] hit_index;
  logic  [      CH-1:0] hit;
  beat_t                hit_beat;

  // Stage 2: compaction within the beat
  logic                 packed_valid;
  logic                 packed_first;
  logic  [         2:0] packed_index;
  logic  [      CH-1:0] packed_hit;
  beat_t                packed_energy;
  logic  [         3:0] packed_count;

  beat_t                compact;
  logic  [         3:0] compact_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_valid    <= 1'b0;
      packed_valid <= 1'b0;
    end else if (en) begin
      hit_valid    <= in_valid;
      packed_valid <= hit_valid;
    end
  end

  // Held threshold. The select comes from the input register, so the voted
  // register value passes one 2:1 mux before the comparators.
  always_ff @(posedge clk) begin
    if (en && in_valid && in_first) threshold_q <= threshold;
  end

  assign compare_threshold = in_first ? threshold : threshold_q;

  always_ff @(posedge clk) begin
    if (en && in_valid) begin
      hit_first <= in_first;
      hit_index <= in_index;
      hit_beat  <= in_energy;
      for (int k = 0; k < CH; k++) hit[k] <= in_energy[k] > compare_threshold;
    end
  end

  always_comb begin
    automatic logic [3:0] position = '0;
    compact = '0;
    for (int k = 0; k < CH; k++) begin
      for (int m = 0; m < CH; m++) begin
        if (hit[k] && int'(position) == m) compact[m] |= hit_beat[k];
      end
      position += 4'(hit[k]);
    end
    compact_count = position;
  end

  always_ff @(posedge clk) begin
    if (en && hit_valid) begin
      packed_first  <= hit_first;
      packed_index  <= hit_index;
      packed_hit    <= hit;
      packed_energy <= compact;
      packed_count  <= compact_count;
    end
  end

  // Pipeline occupied
  assign busy = hit_valid || packed_valid;

  // Stage 3: placement at the running count
  logic [6:0] base;

  assign base = packed_first ? '0 : hit_count;

  always_ff @(posedge clk) begin
    if (en && packed_valid) begin
      for (int j = 0; j < LIST_LEN; j++) begin
        automatic int offset = j - int'(base);
        if (offset >= 0 && offset < int'(packed_count)) hit_energy[j] <= packed_energy[offset[2:0]];
        else if (packed_first) hit_energy[j] <= '0;
      end

      if (packed_first) hit_map <= '0;
      hit_map[packed_index*CH+:CH] <= packed_hit;

      hit_count <= base + 7'(packed_count);
    end
  end

`ifndef SYNTHESIS
  // Threshold at the crossing's first beat, taken apart from threshold_q
  logic [ENERGY_W-1:0] first_threshold;
  logic [      CH-1:0] first_hit;

  always_ff @(posedge clk) begin
    if (en && in_valid && in_first) first_threshold <= threshold;
  end

  always_comb begin
    for (int k = 0; k < CH; k++) first_hit[k] = hit_beat[k] > first_threshold;
  end

  a_threshold_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    en && in_valid && !in_first |-> compare_threshold == first_threshold);
  a_threshold_hits :
  assert property (@(posedge clk) disable iff (!rst_n)
    hit_valid && !hit_first |-> hit == first_hit);
`endif

endmodule
