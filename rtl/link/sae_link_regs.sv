// Link register file: lock thresholds, status and the per-lane counters
module sae_link_regs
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

    output logic [3:0] lock_good,
    output logic [3:0] lock_bad,

    input logic [N_LANES-1:0]      lane_locked,
    input logic [N_LANES-1:0]      lane_in_window,
    input logic [N_LANES-1:0][7:0] lane_offset,
    input logic                    aligned,

    input logic [N_LANES-1:0] crc_error,
    input logic [N_LANES-1:0] lock_lost,
    input logic [N_LANES-1:0] align_error,

    output logic upset
);

  localparam int unsigned REGION_BITS = 10;
  localparam int unsigned LANE_SHIFT = $clog2(REG_LK_LANE_STRIDE);
  localparam int unsigned LANE_INDEX_W = N_LANES > 1 ? $clog2(N_LANES) : 1;
  localparam int unsigned COUNTERS = 3;
  localparam int unsigned CNT_CRC = 0;
  localparam int unsigned CNT_LOSS = 1;
  localparam int unsigned CNT_ALIGN = 2;

  localparam csr_addr_t REGION_MASK = ~csr_addr_t'((1 << REGION_BITS) - 1);
  localparam csr_addr_t LANE_END = REG_LK_LANE_BASE + REG_LK_LANE_STRIDE * csr_addr_t'(N_LANES);

  typedef enum logic [3:0] {
    SEL_NONE,
    SEL_LOCK_GOOD,
    SEL_LOCK_BAD,
    SEL_STATUS,
    SEL_L_STATUS,
    SEL_CRC_ERR,
    SEL_LOCK_LOSS,
    SEL_ALIGN_ERR,
    SEL_OFFSET
  } select_e;

  typedef struct packed {
    select_e                 select;
    logic [LANE_INDEX_W-1:0] lane;
  } decode_t;

  typedef logic [CSR_DATA_W-1:0] count_t;

  logic                                    reg_rd_en;
  csr_addr_t                               reg_rd_addr;
  csr_data_t                               reg_rd_data;
  sae_resp_e                               reg_rd_resp;
  logic                                    reg_wr_en;
  csr_addr_t                               reg_wr_addr;
  csr_data_t                               reg_wr_data;
  logic      [          3:0]               reg_wr_strb;
  sae_resp_e                               reg_wr_resp;

  decode_t                                 rd_sel;
  decode_t                                 wr_sel;

  logic      [          3:0]               lock_good_next;
  logic      [          3:0]               lock_bad_next;
  logic                                    lock_good_we;
  logic                                    lock_bad_we;

  logic      [  N_LANES-1:0][COUNTERS-1:0] count_event;
  logic      [  N_LANES-1:0][COUNTERS-1:0] count_clear;
  count_t    [  N_LANES-1:0][COUNTERS-1:0] count;

  logic      [MAX_LANES-1:0]               locked_mask;
  logic      [MAX_LANES-1:0]               window_mask;

  logic                                    slave_upset;
  logic      [          1:0]               config_upset;
  logic      [  N_LANES-1:0][COUNTERS-1:0] count_upset;

  function automatic decode_t decode(csr_addr_t addr);
    decode_t   result;
    csr_addr_t offset;
    csr_addr_t lane_reg;
    result   = '{select: SEL_NONE, lane: '0};
    offset   = addr & ~REGION_MASK;
    lane_reg = (offset - REG_LK_LANE_BASE) & (REG_LK_LANE_STRIDE - 1'b1);
    if ((addr & REGION_MASK) == REGION_LINK) begin
      if (offset == REG_LK_LOCK_GOOD) begin
        result.select = SEL_LOCK_GOOD;
      end else if (offset == REG_LK_LOCK_BAD) begin
        result.select = SEL_LOCK_BAD;
      end else if (offset == REG_LK_STATUS) begin
        result.select = SEL_STATUS;
      end else if (offset >= REG_LK_LANE_BASE && offset < LANE_END) begin
        result.lane = LANE_INDEX_W'((offset - REG_LK_LANE_BASE) >> LANE_SHIFT);
        case (lane_reg)
          REG_LK_L_STATUS:    result.select = SEL_L_STATUS;
          REG_LK_L_CRC_ERR:   result.select = SEL_CRC_ERR;
          REG_LK_L_LOCK_LOSS: result.select = SEL_LOCK_LOSS;
          REG_LK_L_ALIGN_ERR: result.select = SEL_ALIGN_ERR;
          REG_LK_L_OFFSET:    result.select = SEL_OFFSET;
          default:            result.select = SEL_NONE;
        endcase
      end
    end
    return result;
  endfunction

  sae_csr_slave #(
      .rd_req_t(rd_req_t),
      .rd_rsp_t(rd_rsp_t),
      .wr_req_t(wr_req_t),
      .wr_rsp_t(wr_rsp_t)
  ) u_csr_slave (
      .clk         (clk),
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
      .upset       (slave_upset)
  );

  assign rd_sel = decode(reg_rd_addr);
  assign wr_sel = decode(reg_wr_addr);

  // Lock thresholds
  assign lock_good_we   = reg_wr_en && wr_sel.select == SEL_LOCK_GOOD && reg_wr_strb[0];
  assign lock_bad_we    = reg_wr_en && wr_sel.select == SEL_LOCK_BAD && reg_wr_strb[0];
  assign lock_good_next = reg_wr_data[3:0];
  assign lock_bad_next  = reg_wr_data[3:0];

  // The thresholds sit in the lowest byte
  logic unused_write;
  assign unused_write = ^{reg_wr_data[CSR_DATA_W-1:4], reg_wr_strb[3:1]};

  sae_tmr_reg #(
      .T    (logic [3:0]),
      .RESET(4'(CFG.lock_good))
  ) u_lock_good (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (lock_good_we),
      .d        (lock_good_next),
      .q        (lock_good),
      .upset    (config_upset[0])
  );

  sae_tmr_reg #(
      .T    (logic [3:0]),
      .RESET(4'(CFG.lock_bad))
  ) u_lock_bad (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (lock_bad_we),
      .d        (lock_bad_next),
      .q        (lock_bad),
      .upset    (config_upset[1])
  );

  // Lane counters, a clear wins over a count
  for (genvar lane = 0; lane < N_LANES; lane++) begin : g_lane
    assign count_event[lane][CNT_CRC] = crc_error[lane];
    assign count_event[lane][CNT_LOSS] = lock_lost[lane];
    assign count_event[lane][CNT_ALIGN] = align_error[lane];

    assign count_clear[lane][CNT_CRC]   = reg_wr_en && wr_sel.lane == LANE_INDEX_W'(lane) && wr_sel.select == SEL_CRC_ERR;
    assign count_clear[lane][CNT_LOSS]  = reg_wr_en && wr_sel.lane == LANE_INDEX_W'(lane) && wr_sel.select == SEL_LOCK_LOSS;
    assign count_clear[lane][CNT_ALIGN] = reg_wr_en && wr_sel.lane == LANE_INDEX_W'(lane) && wr_sel.select == SEL_ALIGN_ERR;

    for (genvar index = 0; index < COUNTERS; index++) begin : g_count
      logic   count_we;
      count_t count_next;

      assign count_we   = count_clear[lane][index] || (count_event[lane][index] && count[lane][index] != '1);
      assign count_next = count_clear[lane][index] ? '0 : count[lane][index] + 1'b1;

      sae_tmr_reg #(
          .T    (count_t),
          .RESET('0)
      ) u_count (
          .clk      (clk),
          .rst_tmr_n(rst_tmr_n),
          .we       (count_we),
          .d        (count_next),
          .q        (count[lane][index]),
          .upset    (count_upset[lane][index])
      );
    end
  end

  // Read
  assign locked_mask = MAX_LANES'(lane_locked);
  assign window_mask = MAX_LANES'(lane_in_window);

  always_comb begin
    reg_rd_data = '0;
    reg_rd_resp = RESP_OKAY;
    case (rd_sel.select)
      SEL_LOCK_GOOD: reg_rd_data = CSR_DATA_W'(lock_good);
      SEL_LOCK_BAD: reg_rd_data = CSR_DATA_W'(lock_bad);
      SEL_STATUS: reg_rd_data = CSR_DATA_W'({aligned, window_mask, locked_mask});
      SEL_L_STATUS:
      reg_rd_data = CSR_DATA_W'({lane_in_window[rd_sel.lane], lane_locked[rd_sel.lane]});
      SEL_CRC_ERR: reg_rd_data = count[rd_sel.lane][CNT_CRC];
      SEL_LOCK_LOSS: reg_rd_data = count[rd_sel.lane][CNT_LOSS];
      SEL_ALIGN_ERR: reg_rd_data = count[rd_sel.lane][CNT_ALIGN];
      SEL_OFFSET: reg_rd_data = CSR_DATA_W'(lane_offset[rd_sel.lane]);
      default: reg_rd_resp = RESP_DECERR;
    endcase
  end

  // Write
  always_comb begin
    case (wr_sel.select)
      SEL_LOCK_GOOD, SEL_LOCK_BAD, SEL_CRC_ERR, SEL_LOCK_LOSS, SEL_ALIGN_ERR:
      reg_wr_resp = RESP_OKAY;
      SEL_STATUS, SEL_L_STATUS, SEL_OFFSET: reg_wr_resp = RESP_SLVERR;
      default: reg_wr_resp = RESP_DECERR;
    endcase
  end

  assign upset = slave_upset || |config_upset || |count_upset;

`ifndef SYNTHESIS
  a_rd_lane_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    reg_rd_en && rd_sel.select inside {SEL_L_STATUS, SEL_CRC_ERR, SEL_LOCK_LOSS, SEL_ALIGN_ERR, SEL_OFFSET}
    |-> int'(rd_sel.lane) < N_LANES);
  a_wr_lane_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    reg_wr_en && wr_sel.select != SEL_NONE |-> int'(wr_sel.lane) < N_LANES);
`endif

endmodule
