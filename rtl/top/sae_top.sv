// Sigtuna-AE top level. Every crossing flows from the input lanes through
// calibration, deskew and quantization into the encoder array, then through
// requantization and the trigger into the output formatter, on a schedule set
// by the timing unit. Slow control reaches each unit's register file through
// the ordered-response AXI4-Lite decoder.
module sae_top
  import sae_pkg::*;
#(
    parameter  int unsigned CHANNELS = 64,
    parameter  int unsigned LATENT   = 16,
    localparam sae_cfg_t    CFG      = sae_build(CHANNELS, LATENT),
    localparam int unsigned N_LANES  = CHANNELS / 8
) (
    input logic clk,
    input logic rst_n,

    // Input lanes
    input logic [N_LANES-1:0][15:0] lane_data,
    input logic [N_LANES-1:0]       lane_valid,

    // Fast commands
    input logic       fc_valid,
    input logic [1:0] fc_cmd,

    // Slow control
    input  logic        s_axi_awvalid,
    output logic        s_axi_awready,
    input  logic [31:0] s_axi_awaddr,
    input  logic [ 2:0] s_axi_awprot,
    input  logic        s_axi_wvalid,
    output logic        s_axi_wready,
    input  logic [31:0] s_axi_wdata,
    input  logic [ 3:0] s_axi_wstrb,
    output logic        s_axi_bvalid,
    input  logic        s_axi_bready,
    output logic [ 1:0] s_axi_bresp,
    input  logic        s_axi_arvalid,
    output logic        s_axi_arready,
    input  logic [31:0] s_axi_araddr,
    input  logic [ 2:0] s_axi_arprot,
    output logic        s_axi_rvalid,
    input  logic        s_axi_rready,
    output logic [31:0] s_axi_rdata,
    output logic [ 1:0] s_axi_rresp,

    // Output lanes
    output logic [OUT_LANES-1:0][15:0] out_data,
    output logic [OUT_LANES-1:0]       out_valid,
    output logic                       out_sof,
    output logic                       out_eof,

    // Trigger port
    output logic            trig_valid,
    output logic [     1:0] trig_bits,
    output logic [BX_W-1:0] trig_bx
);

  // ---------------------------------------------------------------------------
  // Resets
  // ---------------------------------------------------------------------------

  logic [2:0] rst_first_stages;
  logic [2:0] rst_tmr_n;
  logic       rst_core_n;

  // Cross-voted synchronizers
  for (genvar i = 0; i < 3; i++) begin : g_reset
    sae_reset_sync u_reset_sync (
        .clk         (clk),
        .rst_n       (rst_n),
        .first_stages(rst_first_stages),
        .first_stage (rst_first_stages[i]),
        .rst_sync_n  (rst_tmr_n[i])
    );
  end

  assign rst_core_n = (rst_tmr_n[0] & rst_tmr_n[1]) | (rst_tmr_n[0] & rst_tmr_n[2]) |
                      (rst_tmr_n[1] & rst_tmr_n[2]);

  // ---------------------------------------------------------------------------
  // Slow-control children
  // ---------------------------------------------------------------------------

  logic             [ N_CHILDREN-1:0]             child_rd_req_valid;
  logic             [ N_CHILDREN-1:0]             child_rd_req_ready;
  sae_rd_req_t                                    child_rd_req;
  logic             [ N_CHILDREN-1:0]             child_rd_rsp_valid;
  logic             [ N_CHILDREN-1:0]             child_rd_rsp_ready;
  sae_rd_rsp_t                                    child_rd_rsp       [N_CHILDREN];
  logic             [ N_CHILDREN-1:0]             child_wr_req_valid;
  logic             [ N_CHILDREN-1:0]             child_wr_req_ready;
  sae_wr_req_t                                    child_wr_req;
  logic             [ N_CHILDREN-1:0]             child_wr_rsp_valid;
  logic             [ N_CHILDREN-1:0]             child_wr_rsp_ready;
  sae_wr_rsp_t                                    child_wr_rsp       [N_CHILDREN];

  // ---------------------------------------------------------------------------
  // Unit connections
  // ---------------------------------------------------------------------------

  logic             [    N_UNITS-1:0]             unit_upset;

  sae_sched_t                                     sched;
  logic                                           link_reset;
  logic                                           resync;
  logic                                           align_req;
  bx_t                                            align_bx;
  logic             [    PHASE_W-1:0]             align_phase;
  logic                                           aligned;
  logic                                           swap_req;
  logic                                           swap_pending;
  logic                                           swap_cutoff;
  logic                                           swap_go;
  seq_t                                           swap_seq;

  sae_mode_e                                      cfg_mode;
  logic             [            2:0]             cfg_out_lanes;
  logic             [  MAX_LANES-1:0]             cfg_lane_en;
  sae_clk_en_t                                    clk_en;

  sae_lane_beat_t   [    N_LANES-1:0]             raw_beat;
  sae_lane_beat_t   [    N_LANES-1:0]             cal_beat;
  logic             [     QOFF_W-1:0]             q_offset;

  sae_xing_start_t                                xing_start;
  sae_energy_beat_t                               energy_beat;
  sae_act_beat_t                                  act_beat;
  sae_act_beat_t                                  act_next;
  sae_xing_info_t                                 xing_info;
  sae_energy_beat_t                               byp_beat;

  sae_wt_rd_t                                     wt_rd;
  logic             [  WT_SLICES-1:0][DATA_W-1:0] wt_data;
  logic                                           wt_ded;
  sae_bias_rd_t                                   bias_rd;
  logic             [BIAS_SLICES-1:0][DATA_W-1:0] bias_data;
  logic                                           bias_ded;
  logic                                           init_done;
  logic                                           active_bank;

  sae_acc_beat_t                                  acc_beat;
  sae_q_beat_t                                    q_beat;
  sae_enc_result_t                                enc_result;
  logic             [   ENERGY_W-1:0]             zs_threshold;
  sae_byp_result_t                                byp_result;

  // ---------------------------------------------------------------------------
  // Slow-control decoder
  // ---------------------------------------------------------------------------

  sae_axil_decoder #(
      .CFG     (CFG),
      .rd_req_t(sae_rd_req_t),
      .rd_rsp_t(sae_rd_rsp_t),
      .wr_req_t(sae_wr_req_t),
      .wr_rsp_t(sae_wr_rsp_t)
  ) u_axil_decoder (
      .clk               (clk),
      .rst_n             (rst_core_n),
      .rst_tmr_n         (rst_tmr_n),
      .s_axi_awvalid     (s_axi_awvalid),
      .s_axi_awready     (s_axi_awready),
      .s_axi_awaddr      (s_axi_awaddr),
      .s_axi_awprot      (s_axi_awprot),
      .s_axi_wvalid      (s_axi_wvalid),
      .s_axi_wready      (s_axi_wready),
      .s_axi_wdata       (s_axi_wdata),
      .s_axi_wstrb       (s_axi_wstrb),
      .s_axi_bvalid      (s_axi_bvalid),
      .s_axi_bready      (s_axi_bready),
      .s_axi_bresp       (s_axi_bresp),
      .s_axi_arvalid     (s_axi_arvalid),
      .s_axi_arready     (s_axi_arready),
      .s_axi_araddr      (s_axi_araddr),
      .s_axi_arprot      (s_axi_arprot),
      .s_axi_rvalid      (s_axi_rvalid),
      .s_axi_rready      (s_axi_rready),
      .s_axi_rdata       (s_axi_rdata),
      .s_axi_rresp       (s_axi_rresp),
      .child_rd_req_valid(child_rd_req_valid),
      .child_rd_req_ready(child_rd_req_ready),
      .child_rd_req      (child_rd_req),
      .child_rd_rsp_valid(child_rd_rsp_valid),
      .child_rd_rsp_ready(child_rd_rsp_ready),
      .child_rd_rsp      (child_rd_rsp),
      .child_wr_req_valid(child_wr_req_valid),
      .child_wr_req_ready(child_wr_req_ready),
      .child_wr_req      (child_wr_req),
      .child_wr_rsp_valid(child_wr_rsp_valid),
      .child_wr_rsp_ready(child_wr_rsp_ready),
      .child_wr_rsp      (child_wr_rsp),
      .upset             (unit_upset[UNIT_DECODER])
  );

  // ---------------------------------------------------------------------------
  // Global registers, upset counters and clock enables
  // ---------------------------------------------------------------------------

  sae_clock_ctrl #(
      .CFG     (CFG),
      .rd_req_t(sae_rd_req_t),
      .rd_rsp_t(sae_rd_rsp_t),
      .wr_req_t(sae_wr_req_t),
      .wr_rsp_t(sae_wr_rsp_t)
  ) u_clock_ctrl (
      .clk          (clk),
      .rst_n        (rst_core_n),
      .rst_tmr_n    (rst_tmr_n),
      .rd_req_valid (child_rd_req_valid[CHILD_GLOBAL]),
      .rd_req_ready (child_rd_req_ready[CHILD_GLOBAL]),
      .rd_req       (child_rd_req),
      .rd_rsp_valid (child_rd_rsp_valid[CHILD_GLOBAL]),
      .rd_rsp_ready (child_rd_rsp_ready[CHILD_GLOBAL]),
      .rd_rsp       (child_rd_rsp[CHILD_GLOBAL]),
      .wr_req_valid (child_wr_req_valid[CHILD_GLOBAL]),
      .wr_req_ready (child_wr_req_ready[CHILD_GLOBAL]),
      .wr_req       (child_wr_req),
      .wr_rsp_valid (child_wr_rsp_valid[CHILD_GLOBAL]),
      .wr_rsp_ready (child_wr_rsp_ready[CHILD_GLOBAL]),
      .wr_rsp       (child_wr_rsp[CHILD_GLOBAL]),
      .unit_upset   (unit_upset),
      .init_done    (init_done),
      .aligned      (aligned),
      .swap_pending (swap_pending),
      .active_bank  (active_bank),
      .sched        (sched),
      .cfg_mode     (cfg_mode),
      .cfg_out_lanes(cfg_out_lanes),
      .cfg_lane_en  (cfg_lane_en),
      .swap_req     (swap_req),
      .clk_en       (clk_en),
      .upset        (unit_upset[UNIT_GLOBAL])
  );

  // ---------------------------------------------------------------------------
  // Timing and fast commands
  // ---------------------------------------------------------------------------

  sae_timing #(
      .CFG     (CFG),
      .rd_req_t(sae_rd_req_t),
      .rd_rsp_t(sae_rd_rsp_t),
      .wr_req_t(sae_wr_req_t),
      .wr_rsp_t(sae_wr_rsp_t)
  ) u_timing (
      .clk         (clk),
      .rst_n       (rst_core_n),
      .rst_tmr_n   (rst_tmr_n),
      .rd_req_valid(child_rd_req_valid[CHILD_TIMING]),
      .rd_req_ready(child_rd_req_ready[CHILD_TIMING]),
      .rd_req      (child_rd_req),
      .rd_rsp_valid(child_rd_rsp_valid[CHILD_TIMING]),
      .rd_rsp_ready(child_rd_rsp_ready[CHILD_TIMING]),
      .rd_rsp      (child_rd_rsp[CHILD_TIMING]),
      .wr_req_valid(child_wr_req_valid[CHILD_TIMING]),
      .wr_req_ready(child_wr_req_ready[CHILD_TIMING]),
      .wr_req      (child_wr_req),
      .wr_rsp_valid(child_wr_rsp_valid[CHILD_TIMING]),
      .wr_rsp_ready(child_wr_rsp_ready[CHILD_TIMING]),
      .wr_rsp      (child_wr_rsp[CHILD_TIMING]),
      .fc_valid    (fc_valid),
      .fc_cmd      (fc_cmd),
      .align_req   (align_req),
      .align_bx    (align_bx),
      .align_phase (align_phase),
      .swap_req    (swap_req),
      .sched       (sched),
      .link_reset  (link_reset),
      .resync      (resync),
      .swap_pending(swap_pending),
      .swap_cutoff (swap_cutoff),
      .swap_go     (swap_go),
      .swap_seq    (swap_seq),
      .upset       (unit_upset[UNIT_TIMING])
  );

  // ---------------------------------------------------------------------------
  // Input link
  // ---------------------------------------------------------------------------

  sae_link_rx #(
      .CFG     (CFG),
      .rd_req_t(sae_rd_req_t),
      .rd_rsp_t(sae_rd_rsp_t),
      .wr_req_t(sae_wr_req_t),
      .wr_rsp_t(sae_wr_rsp_t)
  ) u_link_rx (
      .clk         (clk),
      .rst_n       (rst_core_n),
      .rst_tmr_n   (rst_tmr_n),
      .rd_req_valid(child_rd_req_valid[CHILD_LINK]),
      .rd_req_ready(child_rd_req_ready[CHILD_LINK]),
      .rd_req      (child_rd_req),
      .rd_rsp_valid(child_rd_rsp_valid[CHILD_LINK]),
      .rd_rsp_ready(child_rd_rsp_ready[CHILD_LINK]),
      .rd_rsp      (child_rd_rsp[CHILD_LINK]),
      .wr_req_valid(child_wr_req_valid[CHILD_LINK]),
      .wr_req_ready(child_wr_req_ready[CHILD_LINK]),
      .wr_req      (child_wr_req),
      .wr_rsp_valid(child_wr_rsp_valid[CHILD_LINK]),
      .wr_rsp_ready(child_wr_rsp_ready[CHILD_LINK]),
      .wr_rsp      (child_wr_rsp[CHILD_LINK]),
      .lane_data   (lane_data),
      .lane_valid  (lane_valid),
      .sched       (sched),
      .link_reset  (link_reset),
      .resync      (resync),
      .cfg_lane_en (cfg_lane_en),
      .lane_beat   (raw_beat),
      .align_req   (align_req),
      .align_bx    (align_bx),
      .align_phase (align_phase),
      .aligned     (aligned),
      .upset       (unit_upset[UNIT_LINK])
  );

  // ---------------------------------------------------------------------------
  // Calibration, deskew and quantization
  // ---------------------------------------------------------------------------

  sae_calib #(
      .CFG     (CFG),
      .rd_req_t(sae_rd_req_t),
      .rd_rsp_t(sae_rd_rsp_t),
      .wr_req_t(sae_wr_req_t),
      .wr_rsp_t(sae_wr_rsp_t)
  ) u_calib (
      .clk         (clk),
      .rst_n       (rst_core_n),
      .rst_tmr_n   (rst_tmr_n),
      .rd_req_valid(child_rd_req_valid[CHILD_CALIB]),
      .rd_req_ready(child_rd_req_ready[CHILD_CALIB]),
      .rd_req      (child_rd_req),
      .rd_rsp_valid(child_rd_rsp_valid[CHILD_CALIB]),
      .rd_rsp_ready(child_rd_rsp_ready[CHILD_CALIB]),
      .rd_rsp      (child_rd_rsp[CHILD_CALIB]),
      .wr_req_valid(child_wr_req_valid[CHILD_CALIB]),
      .wr_req_ready(child_wr_req_ready[CHILD_CALIB]),
      .wr_req      (child_wr_req),
      .wr_rsp_valid(child_wr_rsp_valid[CHILD_CALIB]),
      .wr_rsp_ready(child_wr_rsp_ready[CHILD_CALIB]),
      .wr_rsp      (child_wr_rsp[CHILD_CALIB]),
      .clk_en      (clk_en.calib),
      .beat_in     (raw_beat),
      .beat_out    (cal_beat),
      .q_offset    (q_offset),
      .upset       (unit_upset[UNIT_CALIB])
  );

  sae_deskew #(
      .CFG(CFG)
  ) u_deskew (
      .clk          (clk),
      .rst_n        (rst_core_n),
      .rst_tmr_n    (rst_tmr_n),
      .clk_en       (clk_en.deskew),
      .beat_in      (cal_beat),
      .sched        (sched),
      .resync       (resync),
      .cfg_lane_en  (cfg_lane_en),
      .cfg_mode     (cfg_mode),
      .cfg_out_lanes(cfg_out_lanes),
      .xing_start   (xing_start),
      .energy_beat  (energy_beat),
      .upset        (unit_upset[UNIT_DESKEW])
  );

  sae_quant #(
      .CFG(CFG)
  ) u_quant (
      .clk        (clk),
      .rst_n      (rst_core_n),
      .rst_tmr_n  (rst_tmr_n),
      .xing_start (xing_start),
      .energy_beat(energy_beat),
      .q_offset   (q_offset),
      .act_beat   (act_beat),
      .act_next   (act_next),
      .xing_info  (xing_info),
      .byp_beat   (byp_beat),
      .upset      (unit_upset[UNIT_QUANT])
  );

  // ---------------------------------------------------------------------------
  // Encoder array, weight store and requantization
  // ---------------------------------------------------------------------------

  sae_encoder #(
      .CFG(CFG)
  ) u_encoder (
      .clk        (clk),
      .rst_n      (rst_core_n),
      .rst_tmr_n  (rst_tmr_n),
      .clk_en     (clk_en.encoder),
      .act_beat   (act_beat),
      .act_next   (act_next),
      .hidden_beat(q_beat),
      .wt_rd      (wt_rd),
      .wt_data    (wt_data),
      .wt_ded     (wt_ded),
      .bias_rd    (bias_rd),
      .acc_beat   (acc_beat),
      .upset      (unit_upset[UNIT_ENCODER])
  );

  sae_weight_store #(
      .CFG     (CFG),
      .rd_req_t(sae_rd_req_t),
      .rd_rsp_t(sae_rd_rsp_t),
      .wr_req_t(sae_wr_req_t),
      .wr_rsp_t(sae_wr_rsp_t)
  ) u_weight_store (
      .clk         (clk),
      .rst_n       (rst_core_n),
      .rst_tmr_n   (rst_tmr_n),
      .rd_req_valid(child_rd_req_valid[CHILD_WEIGHT]),
      .rd_req_ready(child_rd_req_ready[CHILD_WEIGHT]),
      .rd_req      (child_rd_req),
      .rd_rsp_valid(child_rd_rsp_valid[CHILD_WEIGHT]),
      .rd_rsp_ready(child_rd_rsp_ready[CHILD_WEIGHT]),
      .rd_rsp      (child_rd_rsp[CHILD_WEIGHT]),
      .wr_req_valid(child_wr_req_valid[CHILD_WEIGHT]),
      .wr_req_ready(child_wr_req_ready[CHILD_WEIGHT]),
      .wr_req      (child_wr_req),
      .wr_rsp_valid(child_wr_rsp_valid[CHILD_WEIGHT]),
      .wr_rsp_ready(child_wr_rsp_ready[CHILD_WEIGHT]),
      .wr_rsp      (child_wr_rsp[CHILD_WEIGHT]),
      .array_en    (clk_en.encoder),
      .wt_rd       (wt_rd),
      .wt_data     (wt_data),
      .wt_ded      (wt_ded),
      .bias_rd     (bias_rd),
      .bias_data   (bias_data),
      .bias_ded    (bias_ded),
      .swap_cutoff (swap_cutoff),
      .swap_go     (swap_go),
      .swap_seq    (swap_seq),
      .swap_armed  (swap_pending),
      .full_cycle  (sched.run && !sched.short_period),
      .init_done   (init_done),
      .status_bank (active_bank),
      .upset       (unit_upset[UNIT_WEIGHT])
  );

  sae_requant #(
      .CFG(CFG)
  ) u_requant (
      .clk      (clk),
      .rst_n    (rst_core_n),
      .rst_tmr_n(rst_tmr_n),
      .clk_en   (clk_en.encoder),
      .acc_beat (acc_beat),
      .bias_rd  (bias_rd),
      .bias_data(bias_data),
      .bias_ded (bias_ded),
      .q_beat   (q_beat),
      .upset    (unit_upset[UNIT_REQUANT])
  );

  // ---------------------------------------------------------------------------
  // Trigger and bypass formats
  // ---------------------------------------------------------------------------

  sae_trigger #(
      .CFG     (CFG),
      .rd_req_t(sae_rd_req_t),
      .rd_rsp_t(sae_rd_rsp_t),
      .wr_req_t(sae_wr_req_t),
      .wr_rsp_t(sae_wr_rsp_t)
  ) u_trigger (
      .clk         (clk),
      .rst_n       (rst_core_n),
      .rst_tmr_n   (rst_tmr_n),
      .rd_req_valid(child_rd_req_valid[CHILD_TRIG]),
      .rd_req_ready(child_rd_req_ready[CHILD_TRIG]),
      .rd_req      (child_rd_req),
      .rd_rsp_valid(child_rd_rsp_valid[CHILD_TRIG]),
      .rd_rsp_ready(child_rd_rsp_ready[CHILD_TRIG]),
      .rd_rsp      (child_rd_rsp[CHILD_TRIG]),
      .wr_req_valid(child_wr_req_valid[CHILD_TRIG]),
      .wr_req_ready(child_wr_req_ready[CHILD_TRIG]),
      .wr_req      (child_wr_req),
      .wr_rsp_valid(child_wr_rsp_valid[CHILD_TRIG]),
      .wr_rsp_ready(child_wr_rsp_ready[CHILD_TRIG]),
      .wr_rsp      (child_wr_rsp[CHILD_TRIG]),
      .clk_en      (clk_en.trigger),
      .q_beat      (q_beat),
      .enc_result  (enc_result),
      .zs_threshold(zs_threshold),
      .upset       (unit_upset[UNIT_TRIGGER])
  );

  sae_bypass #(
      .CFG(CFG)
  ) u_bypass (
      .clk         (clk),
      .rst_n       (rst_core_n),
      .rst_tmr_n   (rst_tmr_n),
      .clk_en      (clk_en.bypass),
      .byp_beat    (byp_beat),
      .zs_threshold(zs_threshold),
      .byp_result  (byp_result),
      .upset       (unit_upset[UNIT_BYPASS])
  );

  // ---------------------------------------------------------------------------
  // Output formatter
  // ---------------------------------------------------------------------------

  sae_formatter #(
      .CFG(CFG)
  ) u_formatter (
      .clk       (clk),
      .rst_n     (rst_core_n),
      .rst_tmr_n (rst_tmr_n),
      .sched     (sched),
      .xing_info (xing_info),
      .enc_result(enc_result),
      .byp_result(byp_result),
      .out_data  (out_data),
      .out_valid (out_valid),
      .out_sof   (out_sof),
      .out_eof   (out_eof),
      .trig_valid(trig_valid),
      .trig_bits (trig_bits),
      .trig_bx   (trig_bx),
      .upset     (unit_upset[UNIT_FORMAT])
  );

endmodule
