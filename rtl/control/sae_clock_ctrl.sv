// Clock controller and global registers. It holds the mode, output lane count,
// lane enables, clock enables and scratch registers, and the per-unit upset
// counters. The encoder and trigger stay clocked for a drain time after the
// mode leaves encoder, and the bypass unit likewise after a bypass mode, so
// the last crossing of the old mode can finish.
module sae_clock_ctrl
  import sae_pkg::*;
#(
    parameter sae_cfg_t CFG      = SAE_CFG_DEFAULT,
    parameter type      rd_req_t = sae_rd_req_t,
    parameter type      rd_rsp_t = sae_rd_rsp_t,
    parameter type      wr_req_t = sae_wr_req_t,
    parameter type      wr_rsp_t = sae_wr_rsp_t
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

    input logic       [N_UNITS-1:0] unit_upset,
    input logic                     init_done,
    input logic                     aligned,
    input logic                     swap_pending,
    input logic                     active_bank,
    input sae_sched_t               sched,

    output sae_mode_e                   cfg_mode,
    output logic        [          2:0] cfg_out_lanes,
    output logic        [MAX_LANES-1:0] cfg_lane_en,
    output logic                        swap_req,
    output sae_clk_en_t                 clk_en,
    output logic                        upset
);

  localparam int unsigned N_LANES = n_in_lanes(CFG);
  localparam int unsigned DRAIN = CFG.latency + 40;
  localparam int unsigned DRAIN_W = $clog2(DRAIN + 1);
  localparam int unsigned CLK_EN_W = 5;

  localparam logic [2:0] OUT_LANES_MIN = 3'd2;
  localparam logic [2:0] OUT_LANES_MAX = 3'd4;
  localparam logic [2:0] OUT_LANES_RESET = OUT_LANES_MIN;

  localparam logic [MAX_LANES-1:0] LANE_MASK = MAX_LANES'((1 << N_LANES) - 1);

  localparam logic [CLK_EN_W-1:0] CLK_EN_RESET = '1;

  typedef enum int unsigned {
    CLK_EN_CALIB   = 0,
    CLK_EN_DESKEW  = 1,
    CLK_EN_ENCODER = 2,
    CLK_EN_TRIGGER = 3,
    CLK_EN_BYPASS  = 4
  } clk_en_bit_e;

  localparam csr_data_t BUILD_VALUE = {
    SAE_VERSION, 8'(CFG.acc_width), 8'(CFG.n_latent), 8'(CFG.n_channels)
  };

  localparam csr_addr_t UPSET_STRIDE = 16'd4;
  localparam csr_addr_t UPSET_END = REGION_UPSET + UPSET_STRIDE * csr_addr_t'(N_UNITS);

  typedef logic [1:0] mode_bits_t;
  typedef logic [2:0] out_lanes_t;
  typedef logic [MAX_LANES-1:0] lane_en_t;
  typedef logic [CLK_EN_W-1:0] clk_en_reg_t;
  typedef logic [DRAIN_W-1:0] drain_t;

  function automatic csr_data_t merge(csr_data_t current, csr_data_t data, logic [3:0] strb);
    csr_data_t merged;
    for (int b = 0; b < 4; b++) begin
      merged[8*b+:8] = strb[b] ? data[8*b+:8] : current[8*b+:8];
    end
    return merged;
  endfunction

  logic      [7:0] tmr_upset;
  logic            unit_clk;

  // ---------------------------------------------------------------------------
  // Slow-control port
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
  ) u_csr (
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
  // Configuration registers
  // ---------------------------------------------------------------------------

  sae_mode_e   mode;
  mode_bits_t  mode_bits;
  out_lanes_t  out_lanes;
  lane_en_t    lane_en;
  clk_en_reg_t clk_en_reg;
  csr_data_t   scratch;
  logic        mode_we;
  logic        out_lanes_we;
  logic        lane_en_we;
  logic        clk_en_we;
  logic        scratch_we;
  logic        swap_write;
  csr_data_t   write_current;
  csr_data_t   write_value;

  // sae_tmr_reg does not take an enum type, so we keep the mode as plain bits
  sae_tmr_reg #(
      .T    (mode_bits_t),
      .RESET(mode_bits_t'(MODE_ENCODER))
  ) u_mode (
      .clk      (unit_clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (mode_we),
      .d        (write_value[1:0]),
      .q        (mode_bits),
      .upset    (tmr_upset[0])
  );

  assign mode = sae_mode_e'(mode_bits);

  sae_tmr_reg #(
      .T    (out_lanes_t),
      .RESET(OUT_LANES_RESET)
  ) u_out_lanes (
      .clk      (unit_clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (out_lanes_we),
      .d        (write_value[2:0]),
      .q        (out_lanes),
      .upset    (tmr_upset[1])
  );

  sae_tmr_reg #(
      .T    (lane_en_t),
      .RESET(LANE_MASK)
  ) u_lane_en (
      .clk      (unit_clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (lane_en_we),
      .d        (write_value[MAX_LANES-1:0] & LANE_MASK),
      .q        (lane_en),
      .upset    (tmr_upset[2])
  );

  sae_tmr_reg #(
      .T    (clk_en_reg_t),
      .RESET(CLK_EN_RESET)
  ) u_clk_en (
      .clk      (unit_clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (clk_en_we),
      .d        (write_value[CLK_EN_W-1:0]),
      .q        (clk_en_reg),
      .upset    (tmr_upset[3])
  );

  sae_tmr_reg #(
      .T    (csr_data_t),
      .RESET('0)
  ) u_scratch (
      .clk      (unit_clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (scratch_we),
      .d        (write_value),
      .q        (scratch),
      .upset    (tmr_upset[4])
  );

  sae_tmr_reg #(
      .T    (logic),
      .RESET(1'b0)
  ) u_swap_req (
      .clk      (unit_clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (swap_write || swap_req),
      .d        (swap_write),
      .q        (swap_req),
      .upset    (tmr_upset[5])
  );

  assign cfg_mode      = mode;
  assign cfg_out_lanes = out_lanes;
  assign cfg_lane_en   = lane_en;

  // ---------------------------------------------------------------------------
  // Clock enables
  // ---------------------------------------------------------------------------

  drain_t encoder_drain;
  drain_t encoder_drain_next;
  drain_t bypass_drain;
  drain_t bypass_drain_next;
  logic   encoder_mode;
  logic   bypass_mode;
  logic   encoder_on;
  logic   bypass_on;

  assign encoder_mode = mode == MODE_ENCODER;
  assign bypass_mode = mode == MODE_ZERO_SUP || mode == MODE_TOP12;

  // Drain counters, full while their mode is selected
  assign encoder_drain_next = encoder_mode ? drain_t'(DRAIN) :
                              (encoder_drain != '0) ? encoder_drain - 1'b1 : '0;
  assign bypass_drain_next  = bypass_mode ? drain_t'(DRAIN) :
                              (bypass_drain != '0) ? bypass_drain - 1'b1 : '0;

  sae_tmr_reg #(
      .T    (drain_t),
      .RESET(drain_t'(DRAIN))
  ) u_encoder_drain (
      .clk      (unit_clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (encoder_drain_next != encoder_drain),
      .d        (encoder_drain_next),
      .q        (encoder_drain),
      .upset    (tmr_upset[6])
  );

  sae_tmr_reg #(
      .T    (drain_t),
      .RESET('0)
  ) u_bypass_drain (
      .clk      (unit_clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (bypass_drain_next != bypass_drain),
      .d        (bypass_drain_next),
      .q        (bypass_drain),
      .upset    (tmr_upset[7])
  );

  assign encoder_on = encoder_mode || encoder_drain != '0;
  assign bypass_on = bypass_mode || bypass_drain != '0;

  assign clk_en.calib = clk_en_reg[CLK_EN_CALIB];
  assign clk_en.deskew = clk_en_reg[CLK_EN_DESKEW];
  assign clk_en.encoder = clk_en_reg[CLK_EN_ENCODER] && encoder_on;
  assign clk_en.trigger = clk_en_reg[CLK_EN_TRIGGER] && encoder_on;
  assign clk_en.bypass = clk_en_reg[CLK_EN_BYPASS] && bypass_on;

  // ---------------------------------------------------------------------------
  // Upset counters
  // ---------------------------------------------------------------------------

  logic                    rd_upset_hit;
  logic                    wr_upset_hit;
  logic      [        3:0] rd_unit;
  logic      [        3:0] wr_unit;
  logic      [N_UNITS-1:0] upset_clear;
  csr_data_t               upset_count   [N_UNITS];
  logic      [N_UNITS-1:0] counter_upset;

  assign rd_upset_hit = reg_rd_addr >= REGION_UPSET && reg_rd_addr < UPSET_END &&
                        reg_rd_addr[1:0] == 2'b00;
  assign wr_upset_hit = reg_wr_addr >= REGION_UPSET && reg_wr_addr < UPSET_END &&
                        reg_wr_addr[1:0] == 2'b00;
  assign rd_unit = reg_rd_addr[5:2];
  assign wr_unit = reg_wr_addr[5:2];

  for (genvar u = 0; u < N_UNITS; u++) begin : g_upset
    assign upset_clear[u] = reg_wr_en && wr_upset_hit && wr_unit == 4'(u);

    sae_control_counter #(
        .STEP_W(1)
    ) u_counter (
        .clk      (unit_clk),
        .rst_tmr_n(rst_tmr_n),
        .clear    (upset_clear[u]),
        .step     (unit_upset[u]),
        .value    (upset_count[u]),
        .upset    (counter_upset[u])
    );
  end

  // ---------------------------------------------------------------------------
  // Register read
  // ---------------------------------------------------------------------------

  csr_data_t status;

  assign status = CSR_DATA_W'({active_bank, swap_pending, aligned, init_done});

  always_comb begin
    reg_rd_data = '0;
    reg_rd_resp = RESP_OKAY;
    if (rd_upset_hit) begin
      reg_rd_data = upset_count[rd_unit];
    end else begin
      case (reg_rd_addr)
        REGION_GLOBAL + REG_ID:        reg_rd_data = SAE_ID_VALUE;
        REGION_GLOBAL + REG_BUILD:     reg_rd_data = BUILD_VALUE;
        REGION_GLOBAL + REG_MODE:      reg_rd_data = CSR_DATA_W'(mode);
        REGION_GLOBAL + REG_OUT_LANES: reg_rd_data = CSR_DATA_W'(out_lanes);
        REGION_GLOBAL + REG_LANE_EN:   reg_rd_data = CSR_DATA_W'(lane_en);
        REGION_GLOBAL + REG_CLK_EN:    reg_rd_data = CSR_DATA_W'(clk_en_reg);
        REGION_GLOBAL + REG_SWAP:      reg_rd_data = '0;
        REGION_GLOBAL + REG_STATUS:    reg_rd_data = status;
        REGION_GLOBAL + REG_SCRATCH:   reg_rd_data = scratch;
        default:                       reg_rd_resp = RESP_DECERR;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Register write
  // ---------------------------------------------------------------------------

  logic mode_legal;
  logic out_lanes_legal;

  assign write_value     = merge(write_current, reg_wr_data, reg_wr_strb);
  assign mode_legal      = sae_mode_e'(write_value[1:0]) != MODE_RESERVED;
  assign out_lanes_legal = write_value[2:0] >= OUT_LANES_MIN && write_value[2:0] <= OUT_LANES_MAX;

  always_comb begin
    write_current = '0;
    mode_we       = 1'b0;
    out_lanes_we  = 1'b0;
    lane_en_we    = 1'b0;
    clk_en_we     = 1'b0;
    scratch_we    = 1'b0;
    swap_write    = 1'b0;
    reg_wr_resp   = RESP_OKAY;
    if (!wr_upset_hit) begin
      case (reg_wr_addr)
        REGION_GLOBAL + REG_ID, REGION_GLOBAL + REG_BUILD, REGION_GLOBAL + REG_STATUS:
        reg_wr_resp = RESP_SLVERR;
        REGION_GLOBAL + REG_MODE: begin
          write_current = CSR_DATA_W'(mode);
          mode_we       = reg_wr_en && mode_legal;
          if (!mode_legal) reg_wr_resp = RESP_SLVERR;
        end
        REGION_GLOBAL + REG_OUT_LANES: begin
          write_current = CSR_DATA_W'(out_lanes);
          out_lanes_we  = reg_wr_en && out_lanes_legal;
          if (!out_lanes_legal) reg_wr_resp = RESP_SLVERR;
        end
        REGION_GLOBAL + REG_LANE_EN: begin
          write_current = CSR_DATA_W'(lane_en);
          lane_en_we    = reg_wr_en;
        end
        REGION_GLOBAL + REG_CLK_EN: begin
          write_current = CSR_DATA_W'(clk_en_reg);
          clk_en_we     = reg_wr_en;
        end
        REGION_GLOBAL + REG_SWAP: swap_write = reg_wr_en && write_value[0];
        REGION_GLOBAL + REG_SCRATCH: begin
          write_current = scratch;
          scratch_we    = reg_wr_en;
        end
        default: reg_wr_resp = RESP_DECERR;
      endcase
    end
  end

  assign upset = |tmr_upset || |counter_upset || csr_upset;

  // ---------------------------------------------------------------------------
  // Unit clock
  // ---------------------------------------------------------------------------

  // Every register here moves only on an access, a swap request, a drain step
  // or an upset in some unit, so the unit clock shuts in steady running.
  logic unit_en;
  logic port_busy;
  logic draining;

  assign port_busy = rd_req_valid || wr_req_valid || rd_rsp_valid || wr_rsp_valid;
  assign draining  = encoder_drain_next != encoder_drain || bypass_drain_next != bypass_drain;

  sae_unit_gate u_unit_gate (
      .clk   (clk),
      .rst_n (rst_n),
      .active(port_busy || draining || swap_req || (|unit_upset)),
      .upset (upset),
      .en    (unit_en),
      .gclk  (unit_clk)
  );

  // Unused inputs and fields
  logic unused_bits;
  assign unused_bits = ^{sched, reg_rd_en, write_value[CSR_DATA_W-1:MAX_LANES],
                         reg_rd_addr[CSR_ADDR_W-1:6]};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_mode_legal :
  assert property (@(posedge clk) disable iff (!rst_n) mode != MODE_RESERVED);
  a_out_lanes_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_lanes >= OUT_LANES_MIN && out_lanes <= OUT_LANES_MAX);
  a_lane_en_mask :
  assert property (@(posedge clk) disable iff (!rst_n) (lane_en & ~LANE_MASK) == '0);
  a_swap_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) swap_req |=> !swap_req || $past(swap_write));
  a_encoder_drain :
  assert property (@(posedge clk) disable iff (!rst_n) encoder_mode |-> encoder_on);

  // Gate tree
  a_tree_unit :
  assert property (@(posedge clk) disable iff (!rst_n)
    reg_rd_en || reg_wr_en || swap_write || (|unit_upset) || draining |-> unit_en);
`endif

endmodule
