// Input link receiver. Each lane unit locks to its word stream, checks every
// frame and sends the energies of accepted frames on towards calibration and
// the deskew buffer. The alignment unit times the lanes after a reset, a
// link-reset or a resync and asks the timing unit to move the schedule.
module sae_link_rx
  import sae_pkg::*;
#(
    parameter  sae_cfg_t    CFG      = SAE_CFG_DEFAULT,
    parameter  type         rd_req_t = sae_rd_req_t,
    parameter  type         rd_rsp_t = sae_rd_rsp_t,
    parameter  type         wr_req_t = sae_wr_req_t,
    parameter  type         wr_rsp_t = sae_wr_rsp_t,
    localparam int unsigned N_LANES  = CFG.n_channels / LANE_CHANNELS
) (
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] rst_tmr_n,

    input  logic    rd_req_valid,
    output logic    rd_req_ready,
    input  rd_req_t rd_req,
    output logic    rd_rsp_valid,
    input  logic    rd_rsp_ready,
    output rd_rsp_t rd_rsp,
    input  logic    wr_req_valid,
    output logic    wr_req_ready,
    input  wr_req_t wr_req,
    output logic    wr_rsp_valid,
    input  logic    wr_rsp_ready,
    output wr_rsp_t wr_rsp,

    input logic       [  N_LANES-1:0][15:0] lane_data,
    input logic       [  N_LANES-1:0]       lane_valid,
    input sae_sched_t                       sched,
    input logic                             link_reset,
    input logic                             resync,
    input logic       [MAX_LANES-1:0]       cfg_lane_en,

    output sae_lane_beat_t [N_LANES-1:0] lane_beat,
    output logic                         align_req,
    output bx_t                          align_bx,
    output logic           [PHASE_W-1:0] align_phase,
    output logic                         aligned,

    output logic upset
);

  typedef struct packed {
    bx_t  bx;
    seq_t slot;
  } crossing_t;

  crossing_t                    word_crossing;
  crossing_t                    input_crossing;

  logic      [        3:0]      lock_good;
  logic      [        3:0]      lock_bad;
  logic      [N_LANES-1:0]      lane_locked;
  logic      [N_LANES-1:0]      frame_done;
  logic      [N_LANES-1:0]      frame_intact;
  logic      [N_LANES-1:0]      frame_locked;
  bx_t       [N_LANES-1:0]      frame_bx;
  logic      [N_LANES-1:0]      crc_error;
  logic      [N_LANES-1:0]      lock_lost;
  logic      [N_LANES-1:0]      align_error;
  logic      [N_LANES-1:0][7:0] lane_offset;
  logic      [N_LANES-1:0]      lane_in_window;
  logic      [N_LANES-1:0]      lane_upset;
  logic                         crossing_upset;
  logic                         align_upset;
  logic                         regs_upset;

  // Crossing of the cycle in which the stage A words were at the inputs. The
  // slot number, not seq, counts short periods, so lead plus slot stays right
  // across a move.
  assign input_crossing = '{bx: sched.bx, slot: sched.slot};

  sae_tmr_reg #(
      .T    (crossing_t),
      .RESET('0),
      .GATED(1'b0)
  ) u_word_crossing (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (1'b1),
      .d        (input_crossing),
      .q        (word_crossing),
      .upset    (crossing_upset)
  );

  // Lanes
  for (genvar lane = 0; lane < N_LANES; lane++) begin : g_lane
    sae_link_lane #(
        .CFG(CFG)
    ) u_lane (
        .clk         (clk),
        .rst_n       (rst_n),
        .rst_tmr_n   (rst_tmr_n),
        .lane_data   (lane_data[lane]),
        .lane_valid  (lane_valid[lane]),
        .word_bx     (word_crossing.bx),
        .word_seq    (word_crossing.slot),
        .link_reset  (link_reset),
        .lock_good   (lock_good),
        .lock_bad    (lock_bad),
        .lane_beat   (lane_beat[lane]),
        .locked      (lane_locked[lane]),
        .frame_done  (frame_done[lane]),
        .frame_intact(frame_intact[lane]),
        .frame_locked(frame_locked[lane]),
        .frame_bx    (frame_bx[lane]),
        .crc_error   (crc_error[lane]),
        .lock_lost   (lock_lost[lane]),
        .align_error (align_error[lane]),
        .upset       (lane_upset[lane])
    );
  end

  // Alignment
  sae_link_align #(
      .CFG(CFG)
  ) u_align (
      .clk           (clk),
      .rst_n         (rst_n),
      .rst_tmr_n     (rst_tmr_n),
      .link_reset    (link_reset),
      .resync        (resync),
      .lane_en       (cfg_lane_en[N_LANES-1:0]),
      .lane_locked   (lane_locked),
      .frame_done    (frame_done),
      .frame_intact  (frame_intact),
      .frame_locked  (frame_locked),
      .frame_bx      (frame_bx),
      .align_req     (align_req),
      .align_bx      (align_bx),
      .align_phase   (align_phase),
      .aligned       (aligned),
      .lane_offset   (lane_offset),
      .lane_in_window(lane_in_window),
      .upset         (align_upset)
  );

  // Registers
  sae_link_regs #(
      .CFG     (CFG),
      .rd_req_t(rd_req_t),
      .rd_rsp_t(rd_rsp_t),
      .wr_req_t(wr_req_t),
      .wr_rsp_t(wr_rsp_t)
  ) u_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .rst_tmr_n     (rst_tmr_n),
      .rd_req_valid  (rd_req_valid),
      .rd_req_ready  (rd_req_ready),
      .rd_req        (rd_req),
      .rd_rsp_valid  (rd_rsp_valid),
      .rd_rsp_ready  (rd_rsp_ready),
      .rd_rsp        (rd_rsp),
      .wr_req_valid  (wr_req_valid),
      .wr_req_ready  (wr_req_ready),
      .wr_req        (wr_req),
      .wr_rsp_valid  (wr_rsp_valid),
      .wr_rsp_ready  (wr_rsp_ready),
      .wr_rsp        (wr_rsp),
      .lock_good     (lock_good),
      .lock_bad      (lock_bad),
      .lane_locked   (lane_locked),
      .lane_in_window(lane_in_window),
      .lane_offset   (lane_offset),
      .aligned       (aligned),
      .crc_error     (crc_error),
      .lock_lost     (lock_lost),
      .align_error   (align_error),
      .upset         (regs_upset)
  );

  // Only the crossing and slot numbers of the schedule matter here
  logic unused_inputs;
  assign unused_inputs = ^{sched.run, sched.phase, sched.last, sched.realign, sched.orbit,
                          sched.seq, sched.short_end, sched.short_period, cfg_lane_en};

  assign upset = |lane_upset || crossing_upset || align_upset || regs_upset;

`ifndef SYNTHESIS
  // Answers hold while the decoder is not ready
  logic    rd_waiting;
  logic    wr_waiting;
  rd_rsp_t rd_rsp_held;
  wr_rsp_t wr_rsp_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_waiting <= 1'b0;
      wr_waiting <= 1'b0;
    end else begin
      rd_waiting <= rd_rsp_valid && !rd_rsp_ready;
      wr_waiting <= wr_rsp_valid && !wr_rsp_ready;
    end
  end

  always_ff @(posedge clk) begin
    rd_rsp_held <= rd_rsp;
    wr_rsp_held <= wr_rsp;
  end

  a_rd_rsp_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_waiting |-> rd_rsp_valid && rd_rsp == rd_rsp_held);
  a_wr_rsp_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_waiting |-> wr_rsp_valid && wr_rsp == wr_rsp_held);
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !rd_req_ready && !wr_req_ready && !align_req);

  for (genvar lane = 0; lane < N_LANES; lane++) begin : g_check
    a_beat_kind :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(lane_beat[lane].energy_valid && lane_beat[lane].commit));
  end
`endif

endmodule
