// Array read port. Every cycle each enabled slice reads one word of the bank
// its read class is on, and its own decoder corrects it on the way to the
// array, two cycles after the request. Corrected single errors are written
// back from a codeword register one cycle later and counted. The control
// part holds the read requests, tags and counts, and one slice part per
// slice the decoder and registers.
module sae_weight_array_port
  import sae_pkg::*;
  import sae_weight_pkg::*;
#(
    parameter sae_cfg_t CFG = SAE_CFG_DEFAULT
) (
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] rst_tmr_n,

    input logic                           array_on,
    input sae_wt_rd_t                     wt_rd,
    input sae_bias_rd_t                   bias_rd,
    input logic                           wt_bank,
    input logic                           bias_bank,
    input logic         [  WT_SLICES-1:0] capture_wt,
    input logic         [BIAS_SLICES-1:0] capture_bias,

    // Bank ports
    output logic       [ BANKS-1:0][SLICES-1:0] rd_en,
    output word_t                               rd_wt_word,
    output bias_word_t                          rd_bias_word,
    input  codeword_t  [ BANKS-1:0][SLICES-1:0] rd_data,
    output logic       [ BANKS-1:0][SLICES-1:0] wb_en,
    output word_t                               wb_wt_word,
    output bias_word_t                          wb_bias_word,
    output codeword_t  [SLICES-1:0]             wb_data,

    // To the array and requantization
    output logic [  WT_SLICES-1:0][DATA_W-1:0] wt_data,
    output logic                               wt_ded,
    output logic [BIAS_SLICES-1:0][DATA_W-1:0] bias_data,
    output logic                               bias_ded,

    // Decoded words of the reads of the previous cycle, for captures
    output logic      [SLICES-1:0] slice_valid,
    output dataword_t [SLICES-1:0] slice_data,
    output logic      [SLICES-1:0] slice_ded,

    output logic [BANKS-1:0][INC_W-1:0] corr_inc,
    output logic [BANKS-1:0][INC_W-1:0] ded_inc,

    output logic busy,
    output logic upset
);

  logic                   read_wt_bank;
  logic                   read_bias_bank;
  logic      [SLICES-1:0] slice_used;
  logic      [SLICES-1:0] slice_repeat;
  logic      [SLICES-1:0] wb_load;
  logic      [SLICES-1:0] err_single;
  logic      [SLICES-1:0] err_double;
  dataword_t [SLICES-1:0] data_q;

  sae_weight_port_ctrl #(
      .CFG(CFG)
  ) u_ctrl (
      .clk           (clk),
      .rst_n         (rst_n),
      .rst_tmr_n     (rst_tmr_n),
      .array_on      (array_on),
      .wt_rd         (wt_rd),
      .bias_rd       (bias_rd),
      .wt_bank       (wt_bank),
      .bias_bank     (bias_bank),
      .capture_wt    (capture_wt),
      .capture_bias  (capture_bias),
      .rd_en         (rd_en),
      .rd_wt_word    (rd_wt_word),
      .rd_bias_word  (rd_bias_word),
      .wb_en         (wb_en),
      .wb_wt_word    (wb_wt_word),
      .wb_bias_word  (wb_bias_word),
      .read_wt_bank  (read_wt_bank),
      .read_bias_bank(read_bias_bank),
      .slice_read    (slice_valid),
      .slice_used    (slice_used),
      .slice_repeat  (slice_repeat),
      .wb_load       (wb_load),
      .err_double    (err_double),
      .wt_ded        (wt_ded),
      .bias_ded      (bias_ded),
      .corr_inc      (corr_inc),
      .ded_inc       (ded_inc),
      .busy          (busy),
      .upset         (upset)
  );

  for (genvar s = 0; s < SLICES; s++) begin : g_slice
    codeword_t [BANKS-1:0] code;
    logic                  bank;

    for (genvar b = 0; b < BANKS; b++) begin : g_code
      assign code[b] = rd_data[b][s];
    end

    assign bank = (s < WT_SLICES) ? read_wt_bank : read_bias_bank;

    sae_weight_port_slice u_slice (
        .clk        (clk),
        .rst_n      (rst_n),
        .code       (code),
        .bank       (bank),
        .read       (slice_valid[s]),
        .used       (slice_used[s]),
        .repeat_read(slice_repeat[s]),
        .data       (slice_data[s]),
        .err_single (err_single[s]),
        .err_double (err_double[s]),
        .load       (wb_load[s]),
        .data_q     (data_q[s]),
        .code_q     (wb_data[s])
    );
  end

  assign wt_data   = data_q[WT_SLICES-1:0];
  assign bias_data = data_q[SLICES-1:WT_SLICES];
  assign slice_ded = err_double;

  // The single-error flags are only watched by the coverage points
  logic unused_single;
  assign unused_single = ^err_single;

endmodule
