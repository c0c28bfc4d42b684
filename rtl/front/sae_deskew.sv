// Deskew buffer. Every lane has eight slots, indexed by the slot number that
// comes with each beat, and keeps them with their BX, partial sums and zero
// flags in a lane part of its own (sae_deskew_lane). The control part
// (sae_deskew_control) checks the lanes' slots a fixed number of cycles after
// sched.last, sends the crossing start and streams the energies out one lane
// per cycle. This module holds only the unit clock gate and the wiring.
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

  // Unit clock
  logic unit_en;
  logic unit_clk;
  logic control_busy;
  logic control_upset;

  sae_unit_gate u_unit_gate (
      .clk   (clk),
      .rst_n (rst_n),
      .active(clk_en || control_busy),
      .upset (upset),
      .en    (unit_en),
      .gclk  (unit_clk)
  );

  // Control
  logic                                                     check_full;
  logic [       SEQ_W-1:0]                                  check_slot;
  bx_t                                                      check_bx;
  logic                                                     drop_valid;
  logic [       SEQ_W-1:0]                                  drop_slot;
  logic                                                     clear;
  logic                                                     clear_pending;
  logic [DESKEW_SLOTS-1:0]                                  closed;
  logic [       SEQ_W-1:0]                                  read_slot;
  logic [     N_LANES-1:0]                                  lane_read;
  logic [     N_LANES-1:0]                                  lane_found;
  logic [     N_LANES-1:0][       PSUM_W-1:0]               lane_check_psum;
  logic [     N_LANES-1:0][LANE_CHANNELS-1:0]               lane_read_zero;
  logic [     N_LANES-1:0][LANE_CHANNELS-1:0][ENERGY_W-1:0] lane_read_data;
  logic [     N_LANES-1:0]                                  lane_upset;

  sae_deskew_control #(
      .CFG(CFG)
  ) u_control (
      .clk            (clk),
      .unit_gclk      (unit_clk),
      .rst_n          (rst_n),
      .rst_tmr_n      (rst_tmr_n),
      .clk_en         (clk_en),
      .sched          (sched),
      .resync         (resync),
      .cfg_lane_en    (cfg_lane_en),
      .cfg_mode       (cfg_mode),
      .cfg_out_lanes  (cfg_out_lanes),
      .check_full     (check_full),
      .check_slot     (check_slot),
      .check_bx       (check_bx),
      .drop_valid     (drop_valid),
      .drop_slot      (drop_slot),
      .clear          (clear),
      .clear_pending  (clear_pending),
      .closed         (closed),
      .read_slot      (read_slot),
      .lane_read      (lane_read),
      .lane_found     (lane_found),
      .lane_check_psum(lane_check_psum),
      .lane_read_zero (lane_read_zero),
      .lane_read_data (lane_read_data),
      .xing_start     (xing_start),
      .energy_beat    (energy_beat),
      .busy           (control_busy),
      .upset          (control_upset)
  );

  // Lanes
  for (genvar lane = 0; lane < N_LANES; lane++) begin : g_lane
    sae_deskew_lane u_lane (
        .clk          (clk),
        .unit_gclk    (unit_clk),
        .rst_n        (rst_n),
        .rst_tmr_n    (rst_tmr_n),
        .clk_en       (clk_en),
        .beat         (beat_in[lane]),
        .check_full   (check_full),
        .check_slot   (check_slot),
        .check_bx     (check_bx),
        .drop_valid   (drop_valid),
        .drop_slot    (drop_slot),
        .clear        (clear),
        .clear_pending(clear_pending),
        .closed       (closed),
        .read_slot    (read_slot),
        .read_turn    (lane_read[lane]),
        .check_found  (lane_found[lane]),
        .check_psum   (lane_check_psum[lane]),
        .read_zero    (lane_read_zero[lane]),
        .read_data    (lane_read_data[lane]),
        .upset        (lane_upset[lane])
    );
  end

  assign upset = control_upset || (|lane_upset);

`ifndef SYNTHESIS
  // Every load of the unit lands on an open unit clock
  a_tree_slots :
  assert property (@(posedge clk) disable iff (!rst_n)
    check_full || clear || u_control.stream_we || u_control.stream_read || (|lane_read)
    |-> unit_en);
`endif

endmodule
