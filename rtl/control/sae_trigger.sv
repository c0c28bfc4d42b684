// Trigger unit. It takes the layer-two beat of each encoder crossing, squares
// and sums the latent values into the score and compares it with the high and
// low thresholds. Passes of the low threshold are prescaled by a
// data-independent selection counter. The result leaves three cycles after the
// beat, and two rate counters count the passing crossings.
module sae_trigger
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

    input  logic                           clk_en,
    input  sae_q_beat_t                    q_beat,
    output sae_enc_result_t                enc_result,
    output logic            [ENERGY_W-1:0] zs_threshold,
    output logic                           upset
);

  localparam int unsigned HALF = MAX_LATENT / 2;
  localparam int unsigned SQUARE_W = 2 * ACT_W;
  localparam int unsigned PARTIAL_W = SQUARE_W + 3;
  localparam int unsigned PRESCALE_W = 16;

  localparam logic [SCORE_W-1:0] THR_RESET = '1;
  localparam logic [PRESCALE_W-1:0] PRESCALE_RESET = PRESCALE_W'(1);

  typedef logic [SCORE_W-1:0] score_t;
  typedef logic [PRESCALE_W-1:0] prescale_t;
  typedef logic [ENERGY_W-1:0] zs_t;
  typedef logic [PARTIAL_W-1:0] partial_t;
  typedef logic [MAX_LATENT-1:0][ACT_W-1:0] latent_t;

  // Control tag of the pipeline stages
  typedef struct packed {
    logic valid;
    seq_t seq;
  } stage_tag_t;

  // Data of the pipeline stages
  typedef struct packed {
    latent_t                             value;
    logic [MAX_LATENT-1:0][SQUARE_W-1:0] square;
    logic                                ded;
  } square_data_t;

  typedef struct packed {
    latent_t        value;
    logic           ded;
    partial_t [1:0] partial;
  } sum_data_t;

  typedef struct packed {
    score_t  score;
    logic    hi;
    logic    lo_pass;
    logic    lo;
    latent_t value;
    logic    ded;
  } result_data_t;

  // Values at or above the latent count are forced to zero
  function automatic latent_t latent_mask();
    latent_t mask;
    for (int l = 0; l < MAX_LATENT; l++) mask[l] = (l < CFG.n_latent) ? '1 : '0;
    return mask;
  endfunction

  localparam latent_t LATENT_MASK = latent_mask();

  function automatic logic [SQUARE_W-1:0] square_of(logic [ACT_W-1:0] value);
    logic signed [2*ACT_W-1:0] product;
    product = $signed(value) * $signed(value);
    return product;
  endfunction

  function automatic csr_data_t merge(csr_data_t current, csr_data_t data, logic [3:0] strb);
    csr_data_t merged;
    for (int b = 0; b < 4; b++) begin
      merged[8*b+:8] = strb[b] ? data[8*b+:8] : current[8*b+:8];
    end
    return merged;
  endfunction

  logic      [8:0] tmr_upset;
  logic            unit_clk;
  logic            cfg_clk;

  // ---------------------------------------------------------------------------
  // Configuration registers
  // ---------------------------------------------------------------------------

  score_t          thr_hi;
  score_t          thr_lo;
  prescale_t       prescale;
  zs_t             zs_thr;
  logic            thr_hi_we;
  logic            thr_lo_we;
  logic            prescale_we;
  logic            zs_thr_we;
  csr_data_t       write_value;

  sae_tmr_reg #(
      .T    (score_t),
      .RESET(THR_RESET)
  ) u_thr_hi (
      .clk      (cfg_clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (thr_hi_we),
      .d        (SCORE_W'(write_value)),
      .q        (thr_hi),
      .upset    (tmr_upset[0])
  );

  sae_tmr_reg #(
      .T    (score_t),
      .RESET(THR_RESET)
  ) u_thr_lo (
      .clk      (cfg_clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (thr_lo_we),
      .d        (SCORE_W'(write_value)),
      .q        (thr_lo),
      .upset    (tmr_upset[1])
  );

  sae_tmr_reg #(
      .T    (prescale_t),
      .RESET(PRESCALE_RESET)
  ) u_prescale (
      .clk      (cfg_clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (prescale_we),
      .d        (PRESCALE_W'(write_value)),
      .q        (prescale),
      .upset    (tmr_upset[2])
  );

  sae_tmr_reg #(
      .T    (zs_t),
      .RESET('0)
  ) u_zs_thr (
      .clk      (cfg_clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (zs_thr_we),
      .d        (ENERGY_W'(write_value)),
      .q        (zs_thr),
      .upset    (tmr_upset[3])
  );

  assign zs_threshold = zs_thr;

  // ---------------------------------------------------------------------------
  // Square stage
  // ---------------------------------------------------------------------------

  logic         accept;
  stage_tag_t   square_tag;
  stage_tag_t   square_tag_next;
  square_data_t square_next;
  square_data_t square_q;

  assign accept = clk_en && q_beat.valid && q_beat.encode && q_beat.layer2;

  assign square_tag_next.valid = accept;
  assign square_tag_next.seq = q_beat.seq;

  sae_tmr_reg #(
      .T    (stage_tag_t),
      .RESET('0)
  ) u_square_tag (
      .clk      (unit_clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (accept || square_tag.valid),
      .d        (square_tag_next),
      .q        (square_tag),
      .upset    (tmr_upset[4])
  );

  always_comb begin
    for (int l = 0; l < MAX_LATENT; l++) begin
      square_next.value[l]  = q_beat.value[l] & LATENT_MASK[l];
      square_next.square[l] = (LATENT_MASK[l] == '0) ? '0 : square_of(q_beat.value[l]);
    end
    square_next.ded = q_beat.ded;
  end

  sae_gated_reg #(
      .T        (square_data_t),
      .HAS_RESET(1'b0)
  ) u_square (
      .clk  (unit_clk),
      .rst_n(rst_n),
      .en   (accept),
      .d    (square_next),
      .q    (square_q)
  );

  // ---------------------------------------------------------------------------
  // Sum stage
  // ---------------------------------------------------------------------------

  // Two sums of eight squares, so that the stage keeps its adder depth
  stage_tag_t sum_tag;
  sum_data_t sum_next;
  sum_data_t sum_q;
  partial_t [1:0] square_sum;

  always_comb begin
    square_sum = '0;
    for (int l = 0; l < MAX_LATENT; l++) begin
      square_sum[l/HALF] = square_sum[l/HALF] + PARTIAL_W'(square_q.square[l]);
    end
  end

  assign sum_next = '{value: square_q.value, ded: square_q.ded, partial: square_sum};

  sae_tmr_reg #(
      .T    (stage_tag_t),
      .RESET('0)
  ) u_sum_tag (
      .clk      (unit_clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (square_tag.valid || sum_tag.valid),
      .d        (square_tag),
      .q        (sum_tag),
      .upset    (tmr_upset[5])
  );

  sae_gated_reg #(
      .T        (sum_data_t),
      .HAS_RESET(1'b0)
  ) u_sum (
      .clk  (unit_clk),
      .rst_n(rst_n),
      .en   (clk_en && square_tag.valid),
      .d    (sum_next),
      .q    (sum_q)
  );

  // ---------------------------------------------------------------------------
  // Score, thresholds and selection
  // ---------------------------------------------------------------------------

  logic         complete;
  stage_tag_t   result_tag;
  stage_tag_t   result_tag_next;
  score_t       score;
  prescale_t    select_count;
  prescale_t    select_next;
  prescale_t    select_step;
  logic         selected;
  result_data_t result_next;
  result_data_t result_q;

  assign complete = sum_tag.valid;
  assign score = SCORE_W'(sum_q.partial[0]) + SCORE_W'(sum_q.partial[1]);

  assign result_tag_next.valid = complete;
  assign result_tag_next.seq = sum_tag.seq;

  sae_tmr_reg #(
      .T    (stage_tag_t),
      .RESET('0)
  ) u_result_tag (
      .clk      (unit_clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (complete || result_tag.valid),
      .d        (result_tag_next),
      .q        (result_tag),
      .upset    (tmr_upset[6])
  );

  // Prescale 0 and 1 both keep the counter at 0
  assign selected    = select_count == '0;
  assign select_step = select_count + 1'b1;
  assign select_next = (select_step >= prescale) ? '0 : select_step;

  sae_tmr_reg #(
      .T    (prescale_t),
      .RESET('0)
  ) u_select (
      .clk      (unit_clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (complete),
      .d        (select_next),
      .q        (select_count),
      .upset    (tmr_upset[7])
  );

  assign result_next.score   = score;
  assign result_next.hi      = score >= thr_hi;
  assign result_next.lo_pass = score >= thr_lo;
  assign result_next.lo      = score >= thr_lo && selected;
  assign result_next.value   = sum_q.value;
  assign result_next.ded     = sum_q.ded;

  sae_gated_reg #(
      .T        (result_data_t),
      .HAS_RESET(1'b0)
  ) u_result (
      .clk  (unit_clk),
      .rst_n(rst_n),
      .en   (clk_en && complete),
      .d    (result_next),
      .q    (result_q)
  );

  assign enc_result.valid  = result_tag.valid;
  assign enc_result.seq    = result_tag.seq;
  assign enc_result.latent = result_q.value;
  assign enc_result.score  = result_q.score;
  assign enc_result.trig   = {result_q.hi, result_q.lo};
  assign enc_result.ded    = result_q.ded;

  // ---------------------------------------------------------------------------
  // Register file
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
  logic            cnt_hi_clear;
  logic            cnt_lo_clear;
  csr_data_t       cnt_hi;
  csr_data_t       cnt_lo;
  csr_data_t       write_current;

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

  always_comb begin
    reg_rd_data = '0;
    reg_rd_resp = RESP_OKAY;
    case (reg_rd_addr)
      REGION_TRIG + REG_TR_THR_HI:   reg_rd_data = CSR_DATA_W'(thr_hi);
      REGION_TRIG + REG_TR_THR_LO:   reg_rd_data = CSR_DATA_W'(thr_lo);
      REGION_TRIG + REG_TR_PRESCALE: reg_rd_data = CSR_DATA_W'(prescale);
      REGION_TRIG + REG_TR_CNT_HI:   reg_rd_data = cnt_hi;
      REGION_TRIG + REG_TR_CNT_LO:   reg_rd_data = cnt_lo;
      REGION_TRIG + REG_TR_ZS_THR:   reg_rd_data = CSR_DATA_W'(zs_thr);
      default:                       reg_rd_resp = RESP_DECERR;
    endcase
  end

  always_comb begin
    write_current = '0;
    thr_hi_we     = 1'b0;
    thr_lo_we     = 1'b0;
    prescale_we   = 1'b0;
    zs_thr_we     = 1'b0;
    cnt_hi_clear  = 1'b0;
    cnt_lo_clear  = 1'b0;
    reg_wr_resp   = RESP_OKAY;
    case (reg_wr_addr)
      REGION_TRIG + REG_TR_THR_HI: begin
        write_current = CSR_DATA_W'(thr_hi);
        thr_hi_we     = reg_wr_en;
      end
      REGION_TRIG + REG_TR_THR_LO: begin
        write_current = CSR_DATA_W'(thr_lo);
        thr_lo_we     = reg_wr_en;
      end
      REGION_TRIG + REG_TR_PRESCALE: begin
        write_current = CSR_DATA_W'(prescale);
        prescale_we   = reg_wr_en;
      end
      REGION_TRIG + REG_TR_ZS_THR: begin
        write_current = CSR_DATA_W'(zs_thr);
        zs_thr_we     = reg_wr_en;
      end
      REGION_TRIG + REG_TR_CNT_HI: cnt_hi_clear = reg_wr_en;
      REGION_TRIG + REG_TR_CNT_LO: cnt_lo_clear = reg_wr_en;
      default:                     reg_wr_resp = RESP_DECERR;
    endcase
  end

  assign write_value = merge(write_current, reg_wr_data, reg_wr_strb);

  // Rate counters follow the registered result
  sae_control_counter #(
      .STEP_W(1)
  ) u_cnt_hi (
      .clk      (unit_clk),
      .rst_tmr_n(rst_tmr_n),
      .clear    (cnt_hi_clear),
      .step     (result_tag.valid && result_q.hi),
      .value    (cnt_hi),
      .upset    (tmr_upset[8])
  );

  logic cnt_lo_upset;

  sae_control_counter #(
      .STEP_W(1)
  ) u_cnt_lo (
      .clk      (unit_clk),
      .rst_tmr_n(rst_tmr_n),
      .clear    (cnt_lo_clear),
      .step     (result_tag.valid && result_q.lo_pass),
      .value    (cnt_lo),
      .upset    (cnt_lo_upset)
  );

  assign upset = |tmr_upset || cnt_lo_upset || csr_upset;

  // ---------------------------------------------------------------------------
  // Clock tree
  // ---------------------------------------------------------------------------

  logic unit_en;
  logic cfg_en;
  logic in_flight;
  logic port_busy;

  assign in_flight = square_tag.valid || sum_tag.valid || result_tag.valid;
  assign port_busy = rd_req_valid || wr_req_valid || rd_rsp_valid || wr_rsp_valid;

  sae_unit_gate u_unit_gate (
      .clk   (clk),
      .rst_n (rst_n),
      .active(clk_en || in_flight || port_busy),
      .upset (upset),
      .en    (unit_en),
      .gclk  (unit_clk)
  );

  // Thresholds, prescale and the zero-suppression threshold change only on a write
  sae_unit_gate u_cfg_gate (
      .clk   (unit_clk),
      .rst_n (rst_n),
      .active(thr_hi_we || thr_lo_we || prescale_we || zs_thr_we),
      .upset (|tmr_upset[3:0]),
      .en    (cfg_en),
      .gclk  (cfg_clk)
  );

  // Unused fields
  logic unused_bits;
  assign unused_bits = ^{reg_rd_en, q_beat.first, q_beat.index, write_value[CSR_DATA_W-1:SCORE_W]};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_result_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) enc_result.valid |=> !enc_result.valid);
  a_beat_index :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> !q_beat.index);
  a_select_all :
  assert property (@(posedge clk) disable iff (!rst_n)
    complete && prescale <= 1 |=> select_count == '0);

  // Gate tree
  a_tree_cfg :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_en |-> unit_en);
  a_tree_unit :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept || complete || reg_rd_en || reg_wr_en |-> unit_en);
`endif

endmodule
