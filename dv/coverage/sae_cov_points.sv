// Cover points of the test plan, bound into the design
/* verilator lint_off TIMESCALEMOD */

module sae_cov_top
  import sae_pkg::*;
#(
    parameter int unsigned N_LANES = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             fc_valid,
    input logic       [1:0] fc_cmd,
    input sae_mode_e        cfg_mode,
    input logic             resync,
    input logic             weight_write,
    input sae_energy_beat_t energy_beat
);

  // Fast commands in every mode
  c_orbit_zero_encoder : cover property (@(posedge clk) disable iff (!rst_n)
    fc_valid && fc_cmd == FC_ORBIT_ZERO && cfg_mode == MODE_ENCODER);
  c_orbit_zero_zero_sup : cover property (@(posedge clk) disable iff (!rst_n)
    fc_valid && fc_cmd == FC_ORBIT_ZERO && cfg_mode == MODE_ZERO_SUP);
  c_orbit_zero_top12 : cover property (@(posedge clk) disable iff (!rst_n)
    fc_valid && fc_cmd == FC_ORBIT_ZERO && cfg_mode == MODE_TOP12);
  c_resync_encoder : cover property (@(posedge clk) disable iff (!rst_n)
    fc_valid && fc_cmd == FC_RESYNC && cfg_mode == MODE_ENCODER);
  c_resync_zero_sup : cover property (@(posedge clk) disable iff (!rst_n)
    fc_valid && fc_cmd == FC_RESYNC && cfg_mode == MODE_ZERO_SUP);
  c_resync_top12 : cover property (@(posedge clk) disable iff (!rst_n)
    fc_valid && fc_cmd == FC_RESYNC && cfg_mode == MODE_TOP12);
  c_link_reset_encoder : cover property (@(posedge clk) disable iff (!rst_n)
    fc_valid && fc_cmd == FC_LINK_RESET && cfg_mode == MODE_ENCODER);
  c_link_reset_zero_sup : cover property (@(posedge clk) disable iff (!rst_n)
    fc_valid && fc_cmd == FC_LINK_RESET && cfg_mode == MODE_ZERO_SUP);
  c_link_reset_top12 : cover property (@(posedge clk) disable iff (!rst_n)
    fc_valid && fc_cmd == FC_LINK_RESET && cfg_mode == MODE_TOP12);
  c_bank_swap_encoder : cover property (@(posedge clk) disable iff (!rst_n)
    fc_valid && fc_cmd == FC_BANK_SWAP && cfg_mode == MODE_ENCODER);
  c_bank_swap_zero_sup : cover property (@(posedge clk) disable iff (!rst_n)
    fc_valid && fc_cmd == FC_BANK_SWAP && cfg_mode == MODE_ZERO_SUP);
  c_bank_swap_top12 : cover property (@(posedge clk) disable iff (!rst_n)
    fc_valid && fc_cmd == FC_BANK_SWAP && cfg_mode == MODE_TOP12);

  // Every channel of one crossing saturated
  logic all_saturated;
  logic all_saturated_q;

  always_comb begin
    all_saturated = energy_beat.first || all_saturated_q;
    for (int k = 0; k < 8; k++) if (energy_beat.energy[k] != '1) all_saturated = 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) all_saturated_q <= 1'b0;
    else if (energy_beat.valid) all_saturated_q <= all_saturated;
  end

  c_all_saturated : cover property (@(posedge clk) disable iff (!rst_n)
    energy_beat.valid && int'(energy_beat.index) == int'(N_LANES) - 1 && all_saturated);

  // Resync while the shadow bank is written. A reload posts a write at least
  // every few cycles, so a 32-cycle window marks one in progress.
  int unsigned since_write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_write <= 1000;
    else if (weight_write) since_write <= 0;
    else if (since_write < 1000) since_write <= since_write + 1;
  end

  c_resync_reload : cover property (@(posedge clk) disable iff (!rst_n)
    resync && since_write < 32);

endmodule


module sae_cov_frame
  import sae_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       fire,
    input sae_mode_e  mode,
    input logic [2:0] lanes
);

  // Every mode at every output lane count
  c_encoder_2_lanes : cover property (@(posedge clk) disable iff (!rst_n)
    fire && mode == MODE_ENCODER && lanes == 3'd2);
  c_encoder_3_lanes : cover property (@(posedge clk) disable iff (!rst_n)
    fire && mode == MODE_ENCODER && lanes == 3'd3);
  c_encoder_4_lanes : cover property (@(posedge clk) disable iff (!rst_n)
    fire && mode == MODE_ENCODER && lanes == 3'd4);
  c_zero_sup_2_lanes : cover property (@(posedge clk) disable iff (!rst_n)
    fire && mode == MODE_ZERO_SUP && lanes == 3'd2);
  c_zero_sup_3_lanes : cover property (@(posedge clk) disable iff (!rst_n)
    fire && mode == MODE_ZERO_SUP && lanes == 3'd3);
  c_zero_sup_4_lanes : cover property (@(posedge clk) disable iff (!rst_n)
    fire && mode == MODE_ZERO_SUP && lanes == 3'd4);
  c_top12_2_lanes : cover property (@(posedge clk) disable iff (!rst_n)
    fire && mode == MODE_TOP12 && lanes == 3'd2);
  c_top12_3_lanes : cover property (@(posedge clk) disable iff (!rst_n)
    fire && mode == MODE_TOP12 && lanes == 3'd3);
  c_top12_4_lanes : cover property (@(posedge clk) disable iff (!rst_n)
    fire && mode == MODE_TOP12 && lanes == 3'd4);

endmodule


module sae_cov_lane
  import sae_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic locked,
    input logic lock_lost,
    input bx_t  word_bx
);

  // A lane that lost lock away from the orbit wrap and locked again. Reset,
  // not the link-reset, clears the mark, so a relock after a link-reset counts
  // only when the slip came first.
  localparam int unsigned MARGIN = 100;

  logic slipped;
  logic mid_orbit;

  assign mid_orbit = int'(word_bx) > MARGIN && int'(word_bx) < int'(SAE_CFG_DEFAULT.orbit_len) - MARGIN;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) slipped <= 1'b0;
    else if (lock_lost && mid_orbit) slipped <= 1'b1;
    else if (locked) slipped <= 1'b0;
  end

  c_slip_relock : cover property (@(posedge clk) disable iff (!rst_n)
    slipped && !locked ##1 locked && mid_orbit);

endmodule


module sae_cov_decoder
  import sae_pkg::*;
#(
    parameter int unsigned DEPTH = 4
) (
    input logic clk,
    input logic rst_n,
    input logic [$clog2(DEPTH+1)-1:0] rd_outstanding,
    input logic [$clog2(DEPTH+1)-1:0] wr_outstanding,
    input logic rd_stalled_head,
    input logic rd_send_local,
    input logic wr_stalled_head,
    input logic wr_send_local
);

  c_read_queue_full : cover property (@(posedge clk) disable iff (!rst_n)
    int'(rd_outstanding) == int'(DEPTH));
  c_write_queue_full : cover property (@(posedge clk) disable iff (!rst_n)
    int'(wr_outstanding) == int'(DEPTH));

  // A request without a child leaves its queue while the head waits for a child
  c_read_decerr_behind_stall : cover property (@(posedge clk) disable iff (!rst_n)
    rd_stalled_head && rd_send_local);
  c_write_decerr_behind_stall : cover property (@(posedge clk) disable iff (!rst_n)
    wr_stalled_head && wr_send_local);

endmodule


module sae_cov_array
  import sae_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic [SLICES-1:0] read,
    input logic [SLICES-1:0] err_single,
    input logic [SLICES-1:0] err_double
);

  // SECDED outcomes of array reads
  c_array_clean : cover property (@(posedge clk) disable iff (!rst_n)
    read != '0 && (read & (err_single | err_double)) == '0);
  c_array_corrected : cover property (@(posedge clk) disable iff (!rst_n)
    (read & err_single) != '0);
  c_array_uncorrectable : cover property (@(posedge clk) disable iff (!rst_n)
    (read & err_double) != '0);

endmodule


module sae_cov_maintenance
  import sae_weight_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input logic           final_valid,
    input sae_maint_req_t final_req,
    input logic           single_err,
    input logic           double_err,
    input logic           correct_valid,
    input sae_maint_req_t correct_req,
    input logic           read_valid,
    input sae_maint_req_t read_req
);

  logic scrub_done;
  logic read_done;
  logic write_behind;

  assign scrub_done = final_valid && final_req.op == OP_SCRUB;
  assign read_done  = final_valid && final_req.op == OP_READ;

  // SECDED outcomes of scrub and slow-control reads
  c_scrub_clean : cover property (@(posedge clk) disable iff (!rst_n)
    scrub_done && !single_err && !double_err);
  c_scrub_corrected : cover property (@(posedge clk) disable iff (!rst_n)
    scrub_done && single_err);
  c_scrub_uncorrectable : cover property (@(posedge clk) disable iff (!rst_n)
    scrub_done && double_err);
  c_axi_read_clean : cover property (@(posedge clk) disable iff (!rst_n)
    read_done && !single_err && !double_err);
  c_axi_read_corrected : cover property (@(posedge clk) disable iff (!rst_n)
    read_done && single_err);
  c_axi_read_uncorrectable : cover property (@(posedge clk) disable iff (!rst_n)
    read_done && double_err);

  // A scrub correction with a slow-control write to the same word right behind it
  assign write_behind = (correct_valid && correct_req.op == OP_WRITE && correct_req.addr == final_req.addr) ||
                        (read_valid && read_req.op == OP_WRITE && read_req.addr == final_req.addr);

  c_scrub_fix_and_write : cover property (@(posedge clk) disable iff (!rst_n)
    scrub_done && single_err && write_behind);

endmodule


module sae_cov_swap
  import sae_pkg::*;
  import sae_weight_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        swap_go,
    input logic        active_bank,
    input logic        write_valid,
    input sae_wr_req_t write_req
);

  // Bank words sit at 0x8000 and up, and bit 13 selects the bank
  c_swap_with_shadow_write : cover property (@(posedge clk) disable iff (!rst_n)
    swap_go && write_valid && write_req.addr[15] && write_req.addr[BANK_SEL_LSB] != active_bank);

endmodule


bind sae_top sae_cov_top #(
    .N_LANES(N_LANES)
) u_cov_top (
    .clk         (clk),
    .rst_n       (rst_n),
    .fc_valid    (fc_valid),
    .fc_cmd      (fc_cmd),
    .cfg_mode    (cfg_mode),
    .resync      (resync),
    .weight_write(u_weight_store.maint_write_valid),
    .energy_beat (energy_beat)
);

bind sae_formatter sae_cov_frame u_cov_frame (
    .clk  (clk),
    .rst_n(rst_n),
    .fire (fire),
    .mode (records.mode),
    .lanes(lanes)
);

bind sae_link_lane sae_cov_lane u_cov_lane (
    .clk      (clk),
    .rst_n    (rst_n),
    .locked   (locked),
    .lock_lost(lock_lost),
    .word_bx  (word_bx)
);

bind sae_axil_decoder sae_cov_decoder #(
    .DEPTH(CFG.queue_depth)
) u_cov_decoder (
    .clk            (clk),
    .rst_n          (rst_n),
    .rd_outstanding (u_rd_queue.ctrl.outstanding),
    .wr_outstanding (u_wr_queue.ctrl.outstanding),
    .rd_stalled_head(u_rd_queue.head_issued && !u_rd_queue.head_answer),
    .rd_send_local  (u_rd_queue.send_valid && u_rd_queue.send_local),
    .wr_stalled_head(u_wr_queue.head_issued && !u_wr_queue.head_answer),
    .wr_send_local  (u_wr_queue.send_valid && u_wr_queue.send_local)
);

bind sae_weight_array_port sae_cov_array u_cov_array (
    .clk       (clk),
    .rst_n     (rst_n),
    .read      (slice_valid),
    .err_single(err_single),
    .err_double(err_double)
);

bind sae_weight_maintenance sae_cov_maintenance u_cov_maintenance (
    .clk          (clk),
    .rst_n        (rst_n),
    .final_valid  (final_stage.valid),
    .final_req    (final_stage.req),
    .single_err   (final_stage.single_err),
    .double_err   (final_stage.double_err),
    .correct_valid(correct_stage.valid),
    .correct_req  (correct_stage.req),
    .read_valid   (read_stage.valid),
    .read_req     (read_stage.req)
);

bind sae_weight_store sae_cov_swap u_cov_swap (
    .clk        (clk),
    .rst_n      (rst_n),
    .swap_go    (swap_go),
    .active_bank(active_bank),
    .write_valid(wr_req_valid),
    .write_req  (wr_req)
);
