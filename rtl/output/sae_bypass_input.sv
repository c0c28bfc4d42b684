// Input registers of the bypass, which take the beats of a bypass mode behind
// their own gate
module sae_bypass_input
  import sae_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clk_en,

    input sae_energy_beat_t byp_beat,

    output logic                                   accept,
    output logic                                   beat_valid,
    output logic                                   beat_top,
    output logic                                   beat_first,
    output logic [              2:0]               beat_index,
    output logic [LANE_CHANNELS-1:0][ENERGY_W-1:0] beat_energy
);

  logic input_active;
  logic input_clk;

  assign accept = clk_en && byp_beat.valid &&
                  (byp_beat.mode == MODE_ZERO_SUP || byp_beat.mode == MODE_TOP12);

  assign input_active = accept || (clk_en && beat_valid);

  sae_clock_gate u_gate_input (
      .clk (clk),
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

  // The booking takes the crossing number
  logic unused_seq;

  assign unused_seq = ^byp_beat.seq;

endmodule
