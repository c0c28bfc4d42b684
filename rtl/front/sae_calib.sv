// Per-channel pedestal and gain calibration of the lane beats, one channel per
// lane per cycle as the words arrive. Each lane has a two-stage pipeline: the
// first stage picks the constants of the word's channel and subtracts the
// pedestal, the second multiplies by the gain, rounds and saturates. Commit
// beats and the beat fields travel alongside in triplicated registers, so the
// lane stream leaves in the order it came in. The unit runs on its own gated
// clock, and the pedestal, gain and offset copies sit behind a second gate that
// opens only for a register write or a copy mismatch. A register write is
// decoded at the accept and applied one cycle later from a triplicated stage,
// so a new value is in use from the second cycle after the accept.
module sae_calib
  import sae_pkg::*;
#(
    parameter sae_cfg_t CFG = SAE_CFG_DEFAULT,
    parameter type rd_req_t = sae_rd_req_t,
    parameter type rd_rsp_t = sae_rd_rsp_t,
    parameter type wr_req_t = sae_wr_req_t,
    parameter type wr_rsp_t = sae_wr_rsp_t,
    localparam int unsigned N_LANES = CFG.n_channels / LANE_CHANNELS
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

    input  logic                         clk_en,
    input  sae_lane_beat_t [N_LANES-1:0] beat_in,
    output sae_lane_beat_t [N_LANES-1:0] beat_out,
    output logic           [ QOFF_W-1:0] q_offset,
    output logic                         upset
);

  localparam int unsigned CHANNELS = CFG.n_channels;
  localparam int unsigned MAX_CHAN = MAX_LANES * LANE_CHANNELS;
  localparam int unsigned PROD_W = ENERGY_W + GAIN_W;
  localparam int unsigned FRAC_W = 8;
  localparam int unsigned ROUND_HALF = 1 << (FRAC_W - 1);

  localparam csr_addr_t OFFSET_MASK = 16'h03FF;
  localparam csr_addr_t CHANNEL_FIELD = 16'h00FC;

  typedef logic [PED_W-1:0] ped_t;
  typedef logic [GAIN_W-1:0] gain_t;
  typedef logic [$clog2(MAX_CHAN)-1:0] channel_t;

  // Beat fields that travel with the energy
  typedef struct packed {
    logic       energy_valid;
    logic       zero;
    logic [2:0] word;
    logic       commit;
  } beat_step_t;

  typedef struct packed {
    logic [SEQ_W-1:0] slot;
    bx_t              bx;
  } beat_frame_t;

  typedef struct packed {
    beat_step_t  step;
    beat_frame_t frame;
  } beat_ctrl_t;

  // Clock tree
  logic            unit_en;
  logic            unit_clk;
  logic            cfg_en;
  logic            cfg_clk;
  logic            port_busy;
  logic            in_flight;
  logic            cfg_upset;

  // ---------------------------------------------------------------------------
  // Register file port
  // ---------------------------------------------------------------------------

  logic            reg_rd_en;
  csr_addr_t       reg_rd_addr;
  csr_data_t       reg_rd_data;
  sae_resp_e       reg_rd_resp;
  logic            reg_wr_en;
  csr_addr_t       reg_wr_addr;
  csr_data_t       reg_wr_data;
  logic      [3:0] reg_wr_strb;
  sae_resp_e       reg_wr_resp;
  logic            csr_upset;

  sae_csr_slave #(
      .rd_req_t(rd_req_t),
      .rd_rsp_t(rd_rsp_t),
      .wr_req_t(wr_req_t),
      .wr_rsp_t(wr_rsp_t)
  ) u_csr_slave (
      .clk         (unit_clk),
      .rst_n       (rst_n),
      .rst_tmr_n   (rst_tmr_n),
      .rd_req_valid(rd_req_valid),
      .rd_req_ready(rd_req_ready),
      .rd_req      (rd_req),
      .rd_rsp_valid(rd_rsp_valid),
      .rd_rsp_ready(rd_rsp_ready),
      .rd_rsp      (rd_rsp),
      .wr_req_valid(wr_req_valid),
      .wr_req_ready(wr_req_ready),
      .wr_req      (wr_req),
      .wr_rsp_valid(wr_rsp_valid),
      .wr_rsp_ready(wr_rsp_ready),
      .wr_rsp      (wr_rsp),
      .reg_rd_en   (reg_rd_en),
      .reg_rd_addr (reg_rd_addr),
      .reg_rd_data (reg_rd_data),
      .reg_rd_resp (reg_rd_resp),
      .reg_wr_en   (reg_wr_en),
      .reg_wr_addr (reg_wr_addr),
      .reg_wr_data (reg_wr_data),
      .reg_wr_strb (reg_wr_strb),
      .reg_wr_resp (reg_wr_resp),
      .upset       (csr_upset)
  );

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------

  csr_addr_t wr_offset;
  csr_addr_t rd_offset;
  channel_t  wr_channel;
  channel_t  rd_channel;
  logic      wr_in_range;
  logic      rd_in_range;
  logic      wr_ped_hit;
  logic      wr_gain_hit;
  logic      wr_qoff_hit;
  logic      rd_ped_hit;
  logic      rd_gain_hit;
  logic      rd_qoff_hit;

  // The read mux moves only while a read is offered. The accept is left out of
  // its select because it waits on the late rd_rsp_ready, and the hold register
  // loads only on an accepted read anyway.
  assign wr_offset   = reg_wr_addr & OFFSET_MASK;
  assign rd_offset   = rd_req_valid ? (reg_rd_addr & OFFSET_MASK) : '0;
  assign wr_channel  = channel_t'(wr_offset[7:2]);
  assign rd_channel  = channel_t'(rd_offset[7:2]);
  assign wr_in_range = int'(wr_channel) < CHANNELS;
  assign rd_in_range = int'(rd_channel) < CHANNELS;

  assign wr_ped_hit  = ((wr_offset & ~CHANNEL_FIELD) == REG_CAL_PED_BASE) && wr_in_range;
  assign wr_gain_hit = ((wr_offset & ~CHANNEL_FIELD) == REG_CAL_GAIN_BASE) && wr_in_range;
  assign wr_qoff_hit = wr_offset == REG_CAL_QOFFSET;
  assign rd_ped_hit  = ((rd_offset & ~CHANNEL_FIELD) == REG_CAL_PED_BASE) && rd_in_range;
  assign rd_gain_hit = ((rd_offset & ~CHANNEL_FIELD) == REG_CAL_GAIN_BASE) && rd_in_range;
  assign rd_qoff_hit = rd_offset == REG_CAL_QOFFSET;

  // Reads decode combinationally, and the widest register is 16 bits
  logic unused_csr;
  assign unused_csr  = ^{reg_wr_data[CSR_DATA_W-1:PED_W], reg_wr_strb[3:2]};

  assign reg_wr_resp = (wr_ped_hit || wr_gain_hit || wr_qoff_hit) ? RESP_OKAY : RESP_DECERR;
  assign reg_rd_resp = (rd_ped_hit || rd_gain_hit || rd_qoff_hit) ? RESP_OKAY : RESP_DECERR;

  // ---------------------------------------------------------------------------
  // Staged write
  // ---------------------------------------------------------------------------

  // The copy gates sit on the configuration clock, which arrives well after
  // the port's, and a path from the write request straight into their enable
  // latches cannot be held. We decode the accepted write into a triplicated
  // stage on the unit clock and apply it from there in the next cycle. The
  // response still leaves from the accept.
  typedef struct packed {
    logic       valid;
    logic       ped;
    logic       gain;
    logic       qoff;
    channel_t   channel;
    ped_t       data;
    logic [1:0] strb;
  } cal_write_t;

  cal_write_t stage_d;
  cal_write_t stage;
  logic       staged;
  logic       stage_upset;

  // Loaded at each accept, and the valid flag alone is cleared in the cycle
  // after, so the flag is set for exactly the cycle after each accept
  always_comb begin
    stage_d       = stage;
    stage_d.valid = 1'b0;
    if (reg_wr_en) begin
      stage_d.valid   = 1'b1;
      stage_d.ped     = wr_ped_hit;
      stage_d.gain    = wr_gain_hit;
      stage_d.qoff    = wr_qoff_hit;
      stage_d.channel = wr_channel;
      stage_d.data    = reg_wr_data[PED_W-1:0];
      stage_d.strb    = reg_wr_strb[1:0];
    end
  end

  sae_tmr_reg #(
      .T    (cal_write_t),
      .RESET('0)
  ) u_stage (
      .clk      (unit_clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (reg_wr_en || staged),
      .d        (stage_d),
      .q        (stage),
      .upset    (stage_upset)
  );

  assign staged = stage.valid;

  // ---------------------------------------------------------------------------
  // Pedestals, gains and exponent offset
  // ---------------------------------------------------------------------------

  ped_t  [CHANNELS-1:0] ped;
  gain_t [CHANNELS-1:0] gain;
  logic  [CHANNELS-1:0] ped_upset;
  logic  [CHANNELS-1:0] gain_upset;
  logic                 qoff_upset;

  // Configuration clock
  assign cfg_upset = (|ped_upset) || (|gain_upset) || qoff_upset;

  sae_unit_gate u_cfg_gate (
      .clk   (unit_clk),
      .rst_n (rst_n),
      .active(staged),
      .upset (cfg_upset),
      .en    (cfg_en),
      .gclk  (cfg_clk)
  );

  for (genvar ch = 0; ch < CHANNELS; ch++) begin : g_channel
    logic  ped_we;
    logic  gain_we;
    ped_t  ped_d;
    gain_t gain_d;

    assign ped_we = staged && stage.ped && (int'(stage.channel) == ch);
    assign gain_we = staged && stage.gain && (int'(stage.channel) == ch);

    // Byte strobes, merged with the value at the apply, so that a write in the
    // cycle after another to the same register keeps the first one's bytes
    assign ped_d[7:0] = stage.strb[0] ? stage.data[7:0] : ped[ch][7:0];
    assign ped_d[15:8] = stage.strb[1] ? stage.data[15:8] : ped[ch][15:8];
    assign gain_d[7:0] = stage.strb[0] ? stage.data[7:0] : gain[ch][7:0];
    assign gain_d[11:8] = stage.strb[1] ? stage.data[11:8] : gain[ch][11:8];

    sae_tmr_reg #(
        .T    (ped_t),
        .RESET('0)
    ) u_ped (
        .clk      (cfg_clk),
        .rst_tmr_n(rst_tmr_n),
        .we       (ped_we),
        .d        (ped_d),
        .q        (ped[ch]),
        .upset    (ped_upset[ch])
    );

    sae_tmr_reg #(
        .T    (gain_t),
        .RESET(GAIN_UNITY)
    ) u_gain (
        .clk      (cfg_clk),
        .rst_tmr_n(rst_tmr_n),
        .we       (gain_we),
        .d        (gain_d),
        .q        (gain[ch]),
        .upset    (gain_upset[ch])
    );
  end

  logic              qoff_we;
  logic [QOFF_W-1:0] qoff_d;

  assign qoff_we = staged && stage.qoff && stage.strb[0];
  assign qoff_d  = stage.data[QOFF_W-1:0];

  sae_tmr_reg #(
      .T    (logic [QOFF_W-1:0]),
      .RESET('0)
  ) u_q_offset (
      .clk      (cfg_clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (qoff_we),
      .d        (qoff_d),
      .q        (q_offset),
      .upset    (qoff_upset)
  );

  // Read data
  always_comb begin
    reg_rd_data = '0;
    if (rd_ped_hit) reg_rd_data = csr_data_t'(ped[rd_channel]);
    if (rd_gain_hit) reg_rd_data = csr_data_t'(gain[rd_channel]);
    if (rd_qoff_hit) reg_rd_data = csr_data_t'(q_offset);
  end

  // ---------------------------------------------------------------------------
  // Lane pipelines
  // ---------------------------------------------------------------------------

  logic [N_LANES-1:0][1:0] stage1_upset;
  logic [N_LANES-1:0][1:0] stage2_upset;
  logic [N_LANES-1:0] lane_busy;

  for (genvar lane = 0; lane < N_LANES; lane++) begin : g_lane
    beat_ctrl_t              in_ctrl;
    beat_ctrl_t              stage1_ctrl_d;
    beat_ctrl_t              stage1_ctrl;
    beat_ctrl_t              stage2_ctrl;
    logic                    stage1_we;
    logic                    stage2_we;
    logic       [ENERGY_W:0] difference;
    ped_t                    lane_ped;
    gain_t                   lane_gain;
    energy_t                 stage1_energy;
    gain_t                   stage1_gain;
    logic       [PROD_W-1:0] product;
    energy_t                 stage2_energy;
    logic                    stage1_clk;
    logic                    stage2_clk;

    // A commit beat keeps the zero flag of the last word, so the energy bus
    // towards the deskew register files holds still through it
    assign in_ctrl.step.energy_valid = beat_in[lane].energy_valid && clk_en;
    assign in_ctrl.step.zero = in_ctrl.step.energy_valid ?
        difference[ENERGY_W] || (difference[ENERGY_W-1:0] == '0) : stage1_ctrl.step.zero;
    assign in_ctrl.step.word = beat_in[lane].word;
    assign in_ctrl.step.commit = beat_in[lane].commit && clk_en;
    assign in_ctrl.frame.slot = beat_in[lane].slot;
    assign in_ctrl.frame.bx = beat_in[lane].bx;

    // Control copies load only while a beat is moving. Between beats the
    // fields hold, to keep the slot and word decode of the deskew still.
    always_comb begin
      stage1_ctrl_d = in_ctrl;
      if (!in_ctrl.step.energy_valid && !in_ctrl.step.commit) begin
        stage1_ctrl_d                   = stage1_ctrl;
        stage1_ctrl_d.step.energy_valid = 1'b0;
        stage1_ctrl_d.step.commit       = 1'b0;
      end
    end
    assign stage1_we     = in_ctrl.step.energy_valid || in_ctrl.step.commit ||
                           stage1_ctrl.step.energy_valid || stage1_ctrl.step.commit;
    assign stage2_we     = stage1_ctrl.step.energy_valid || stage1_ctrl.step.commit ||
                           stage2_ctrl.step.energy_valid || stage2_ctrl.step.commit;
    assign lane_busy[lane] = stage2_we;

    sae_tmr_reg #(
        .T    (beat_step_t),
        .RESET('0)
    ) u_stage1_step (
        .clk      (unit_clk),
        .rst_tmr_n(rst_tmr_n),
        .we       (stage1_we),
        .d        (stage1_ctrl_d.step),
        .q        (stage1_ctrl.step),
        .upset    (stage1_upset[lane][0])
    );

    // The slot and BX stay the same through a frame, so their copies load only
    // when the value changes and skip the edge of every word
    sae_tmr_reg #(
        .T    (beat_frame_t),
        .RESET('0)
    ) u_stage1_frame (
        .clk      (unit_clk),
        .rst_tmr_n(rst_tmr_n),
        .we       (stage1_ctrl_d.frame != stage1_ctrl.frame),
        .d        (stage1_ctrl_d.frame),
        .q        (stage1_ctrl.frame),
        .upset    (stage1_upset[lane][1])
    );

    sae_tmr_reg #(
        .T    (beat_step_t),
        .RESET('0)
    ) u_stage2_step (
        .clk      (unit_clk),
        .rst_tmr_n(rst_tmr_n),
        .we       (stage2_we),
        .d        (stage1_ctrl.step),
        .q        (stage2_ctrl.step),
        .upset    (stage2_upset[lane][0])
    );

    sae_tmr_reg #(
        .T    (beat_frame_t),
        .RESET('0)
    ) u_stage2_frame (
        .clk      (unit_clk),
        .rst_tmr_n(rst_tmr_n),
        .we       (stage1_ctrl.frame != stage2_ctrl.frame),
        .d        (stage1_ctrl.frame),
        .q        (stage2_ctrl.frame),
        .upset    (stage2_upset[lane][1])
    );

    // Pedestal subtraction
    assign lane_ped   = ped[lane*LANE_CHANNELS+int'(beat_in[lane].word)];
    assign lane_gain  = gain[lane*LANE_CHANNELS+int'(beat_in[lane].word)];
    assign difference = {1'b0, beat_in[lane].energy} - {1'b0, lane_ped};

    // Words at or below the pedestal only set the zero flag and leave the
    // datapath registers unclocked
    sae_clock_gate u_stage1_gate (
        .clk (unit_clk),
        .en  (in_ctrl.step.energy_valid && !in_ctrl.step.zero),
        .gclk(stage1_clk)
    );

    always_ff @(posedge stage1_clk) begin
      stage1_energy <= difference[ENERGY_W-1:0];
      stage1_gain   <= lane_gain;
    end

    // Gain, rounding and saturation
    assign product = stage1_energy * stage1_gain + PROD_W'(ROUND_HALF);

    sae_clock_gate u_stage2_gate (
        .clk (unit_clk),
        .en  (stage1_ctrl.step.energy_valid && !stage1_ctrl.step.zero),
        .gclk(stage2_clk)
    );

    logic unused_fraction;
    assign unused_fraction = ^product[FRAC_W-1:0];

    always_ff @(posedge stage2_clk) begin
      stage2_energy <= (|product[PROD_W-1:ENERGY_W+FRAC_W]) ? '1 :
                       product[ENERGY_W+FRAC_W-1:FRAC_W];
    end

    assign beat_out[lane].energy_valid = stage2_ctrl.step.energy_valid;
    assign beat_out[lane].word         = stage2_ctrl.step.word;
    assign beat_out[lane].energy       = stage2_ctrl.step.zero ? '0 : stage2_energy;
    assign beat_out[lane].slot         = stage2_ctrl.frame.slot;
    assign beat_out[lane].commit       = stage2_ctrl.step.commit;
    assign beat_out[lane].bx           = stage2_ctrl.frame.bx;
  end

  logic copy_upset;

  assign copy_upset = csr_upset || stage_upset || qoff_upset ||
                      (|ped_upset) || (|gain_upset) || (|stage1_upset) || (|stage2_upset);

  // Upset report
  // The configuration copies sit two gates deep, and their mismatch tree is
  // too slow to reach the counters in the same cycle once the clock tree is
  // in. The report is registered on the free clock, so each mismatch cycle is
  // still counted once, one cycle later. It loads only on a change, because a
  // flip lands just before an edge in the upset runs and must not meet a write
  // in the same cycle. The unit gate takes the mismatch directly.
  logic report_q;
  logic report_upset;

  sae_tmr_reg #(
      .T    (logic),
      .RESET(1'b0)
  ) u_upset_report (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (copy_upset != report_q),
      .d        (copy_upset),
      .q        (report_q),
      .upset    (report_upset)
  );

  assign upset = report_q || report_upset;

  // ---------------------------------------------------------------------------
  // Unit clock
  // ---------------------------------------------------------------------------

  // Beats only enter with clk_en, so after it drops the gate stays open just
  // until the two pipeline stages have drained
  assign port_busy = rd_req_valid || wr_req_valid || rd_rsp_valid || wr_rsp_valid;
  assign in_flight = |lane_busy;

  // The configuration gate keeps its hold flop on the unit clock. Its enable
  // opens the root as well, so that flop is clocked again and clears even
  // after an upset of its own while the unit is idle.
  sae_unit_gate u_unit_gate (
      .clk   (clk),
      .rst_n (rst_n),
      .active(clk_en || in_flight || port_busy || cfg_en),
      .upset (copy_upset),
      .en    (unit_en),
      .gclk  (unit_clk)
  );

`ifndef SYNTHESIS
  for (genvar lane = 0; lane < N_LANES; lane++) begin : g_check
    a_word_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      beat_in[lane].energy_valid |-> int'(beat_in[lane].word) < LANE_CHANNELS);
    a_order :
    assert property (@(posedge clk) disable iff (!rst_n)
      clk_en && (beat_in[lane].energy_valid || beat_in[lane].commit) |=> ##1
      beat_out[lane].energy_valid == $past(
        beat_in[lane].energy_valid, 2
    ) && beat_out[lane].commit == $past(
        beat_in[lane].commit, 2
    ) && beat_out[lane].slot == $past(
        beat_in[lane].slot, 2
    ));
  end

  a_tree_cfg :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_en |-> unit_en);
  a_tree_port :
  assert property (@(posedge clk) disable iff (!rst_n) reg_rd_en || reg_wr_en |-> unit_en);
  a_tree_stage :
  assert property (@(posedge clk) disable iff (!rst_n) staged |-> unit_en && cfg_en);

  // The staged write is applied exactly one cycle after the accept, with the
  // write decoded at the accept, and never without an accept
  a_stage_apply :
  assert property (@(posedge clk) disable iff (!rst_n) reg_wr_en |=> staged && stage == $past(
      stage_d
  ));
  a_stage_once :
  assert property (@(posedge clk) disable iff (!rst_n) staged |-> $past(reg_wr_en));
`endif

endmodule
