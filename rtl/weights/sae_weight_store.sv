// Weight store: two banks of SECDED weight and bias words. The array reads
// the bank that the swap state assigns to each read class and gets corrected
// words two cycles later, with write-back of corrected errors. A maintenance
// pipeline scrubs the shadow bank and serves slow-control reads and writes,
// and an init engine clears both banks after reset. Everything but the scrub
// pacing runs behind one root clock gate, which opens in encoder mode and
// otherwise only while some part of the store has work.
module sae_weight_store
  import sae_pkg::*;
  import sae_weight_pkg::*;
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

    // Slow control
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

    // Array and requantization
    input  logic                                       array_en,
    input  sae_wt_rd_t                                 wt_rd,
    output logic         [  WT_SLICES-1:0][DATA_W-1:0] wt_data,
    output logic                                       wt_ded,
    input  sae_bias_rd_t                               bias_rd,
    output logic         [BIAS_SLICES-1:0][DATA_W-1:0] bias_data,
    output logic                                       bias_ded,

    // Swap
    input logic swap_cutoff,
    input logic swap_go,
    input seq_t swap_seq,
    input logic swap_armed,
    input logic full_cycle,

    output logic init_done,
    output logic status_bank,
    output logic upset
);

  // ---------------------------------------------------------------------------
  // Connections
  // ---------------------------------------------------------------------------

  logic                                          init_en;
  word_t                                         init_word;

  logic                                          wt_bank;
  logic                                          bias_bank;
  logic                                          active_bank;
  logic                                          draining;
  logic                                          array_quiet;
  logic                                          write_issue_ok;
  logic           [      BANKS-1:0]              write_ok;
  logic           [      BANKS-1:0]              kill_bank;
  logic                                          array_on;

  logic           [  WT_SLICES-1:0]              capture_wt;
  logic           [BIAS_SLICES-1:0]              capture_bias;
  logic           [      BANKS-1:0][ SLICES-1:0] array_rd_en;
  word_t                                         array_rd_wt_word;
  bias_word_t                                    array_rd_bias_word;
  logic           [      BANKS-1:0][ SLICES-1:0] array_wb_en;
  word_t                                         array_wb_wt_word;
  bias_word_t                                    array_wb_bias_word;
  codeword_t      [     SLICES-1:0]              array_wb_data;
  logic           [     SLICES-1:0]              slice_valid;
  dataword_t      [     SLICES-1:0]              slice_data;
  logic           [     SLICES-1:0]              slice_ded;
  logic           [      BANKS-1:0][  INC_W-1:0] array_corr;
  logic           [      BANKS-1:0][  INC_W-1:0] array_ded;

  codeword_t      [      BANKS-1:0][ SLICES-1:0] bank_rd_data;
  slice_t                                        maint_rd_pick;
  codeword_t      [      BANKS-1:0]              maint_rd_data;

  logic                                          maint_read_valid;
  sae_maint_req_t                                maint_read_req;
  logic                                          maint_read_grant;
  logic                                          maint_write_valid;
  sae_maint_req_t                                maint_write_req;
  logic                                          maint_write_grant;
  logic                                          scrub_valid;
  sae_word_addr_t                                scrub_addr;
  logic                                          scrub_grant;
  logic           [      BANKS-1:0]              maint_rd_en;
  slice_t                                        maint_rd_slice;
  word_t                                         maint_rd_word;
  logic           [      BANKS-1:0]              maint_wr_en;
  logic           [      BANKS-1:0]              maint_wr_sel;
  slice_t                                        maint_wr_slice;
  word_t                                         maint_wr_word;
  codeword_t                                     maint_wr_data;
  logic                                          read_done;
  logic           [            1:0]              read_done_entry;
  half_t                                         read_done_data;
  sae_resp_e                                     read_done_resp;
  logic                                          write_done;
  logic           [            1:0]              write_done_entry;
  sae_resp_e                                     write_done_resp;
  logic           [      BANKS-1:0]              maint_corr;
  logic           [      BANKS-1:0]              maint_ded;

  logic           [    SCRUB_W-1:0]              scrub_interval;
  logic           [      BANKS-1:0][COUNT_W-1:0] corr;
  logic           [      BANKS-1:0][COUNT_W-1:0] ded;
  logic           [      BANKS-1:0]              clear_corr;
  logic           [      BANKS-1:0]              clear_ded;

  logic                                          init_upset;
  logic                                          swap_upset;
  logic                                          array_upset;
  logic                                          maint_upset;
  logic                                          scrub_upset;
  logic                                          counter_upset;
  logic                                          csr_upset;

  logic                                          store_en;
  logic                                          store_clk;
  logic           [      BANKS-1:0]              bank_write_en;
  logic                                          scrub_due;
  logic                                          pacing_upset;
  logic                                          swap_busy;
  logic                                          array_busy;
  logic                                          maint_busy;
  logic                                          csr_busy;

  assign array_on = array_en && init_done;

  // ---------------------------------------------------------------------------
  // Root clock gate
  // ---------------------------------------------------------------------------

  // Every term is a port valid, array_en or a few gates after a flop. The
  // counters ask for no clock of their own, because their increments come
  // from registered events of busy children and their clears from a write
  // request. Scrub requests are covered by the due flag, which only stays up
  // without a grant while init or a swap keeps the gate open anyway.
  sae_unit_gate u_gate_store (
      .clk(clk),
      .rst_n(rst_n),
      .active(array_en || init_en || swap_busy || array_busy || maint_busy || scrub_due ||
              csr_busy),
      .upset(upset),
      .en(store_en),
      .gclk(store_clk)
  );

  // ---------------------------------------------------------------------------
  // Scrub pacing
  // ---------------------------------------------------------------------------

  sae_weight_scrub_pacing u_scrub_pacing (
      .clk           (clk),
      .rst_tmr_n     (rst_tmr_n),
      .scrub_interval(scrub_interval),
      .scrub_grant   (scrub_grant),
      .scrub_due     (scrub_due),
      .upset         (pacing_upset)
  );

  // ---------------------------------------------------------------------------
  // Init engine and swap state
  // ---------------------------------------------------------------------------

  sae_weight_init u_init (
      .clk      (store_clk),
      .rst_n    (rst_n),
      .rst_tmr_n(rst_tmr_n),
      .init_en  (init_en),
      .init_word(init_word),
      .init_done(init_done),
      .upset    (init_upset)
  );

  sae_weight_swap u_swap (
      .clk           (store_clk),
      .rst_n         (rst_n),
      .rst_tmr_n     (rst_tmr_n),
      .array_en      (array_en),
      .wt_first      (wt_rd.first),
      .wt_layer2     (wt_rd.layer2),
      .wt_seq        (wt_rd.seq),
      .bias_first    (bias_rd.first),
      .bias_layer2   (bias_rd.layer2),
      .bias_seq      (bias_rd.seq),
      .swap_cutoff   (swap_cutoff),
      .swap_go       (swap_go),
      .swap_seq      (swap_seq),
      .full_cycle    (full_cycle),
      .wt_bank       (wt_bank),
      .bias_bank     (bias_bank),
      .active_bank   (active_bank),
      .status_bank   (status_bank),
      .draining      (draining),
      .array_quiet   (array_quiet),
      .write_issue_ok(write_issue_ok),
      .write_ok      (write_ok),
      .kill_bank     (kill_bank),
      .busy          (swap_busy),
      .upset         (swap_upset)
  );

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    assign bank_write_en[b] = init_en || (array_wb_en[b] != '0) || maint_wr_en[b];

    sae_weight_bank u_bank (
        .clk               (store_clk),
        .rst_n             (rst_n),
        .write_en          (bank_write_en[b]),
        .init_en           (init_en),
        .init_word         (init_word),
        .array_rd_en       (array_rd_en[b]),
        .array_wt_word     (array_rd_wt_word),
        .array_bias_word   (array_rd_bias_word),
        .array_wb_en       (array_wb_en[b]),
        .array_wb_wt_word  (array_wb_wt_word),
        .array_wb_bias_word(array_wb_bias_word),
        .array_wb_data     (array_wb_data),
        .maint_rd_en       (maint_rd_en[b]),
        .maint_rd_slice    (maint_rd_slice),
        .maint_rd_word     (maint_rd_word),
        .maint_rd_pick     (maint_rd_pick),
        .maint_rd_data     (maint_rd_data[b]),
        .maint_wr_en       (maint_wr_en[b]),
        .maint_wr_sel      (maint_wr_sel[b]),
        .maint_wr_slice    (maint_wr_slice),
        .maint_wr_word     (maint_wr_word),
        .maint_wr_data     (maint_wr_data),
        .rd_data           (bank_rd_data[b])
    );
  end

  // ---------------------------------------------------------------------------
  // Array port
  // ---------------------------------------------------------------------------

  sae_weight_array_port #(
      .CFG(CFG)
  ) u_array_port (
      .clk         (store_clk),
      .rst_n       (rst_n),
      .rst_tmr_n   (rst_tmr_n),
      .array_on    (array_on),
      .wt_rd       (wt_rd),
      .bias_rd     (bias_rd),
      .wt_bank     (wt_bank),
      .bias_bank   (bias_bank),
      .capture_wt  (capture_wt),
      .capture_bias(capture_bias),
      .rd_en       (array_rd_en),
      .rd_wt_word  (array_rd_wt_word),
      .rd_bias_word(array_rd_bias_word),
      .rd_data     (bank_rd_data),
      .wb_en       (array_wb_en),
      .wb_wt_word  (array_wb_wt_word),
      .wb_bias_word(array_wb_bias_word),
      .wb_data     (array_wb_data),
      .wt_data     (wt_data),
      .wt_ded      (wt_ded),
      .bias_data   (bias_data),
      .bias_ded    (bias_ded),
      .slice_valid (slice_valid),
      .slice_data  (slice_data),
      .slice_ded   (slice_ded),
      .corr_inc    (array_corr),
      .ded_inc     (array_ded),
      .busy        (array_busy),
      .upset       (array_upset)
  );

  // ---------------------------------------------------------------------------
  // Maintenance pipeline and scrubber
  // ---------------------------------------------------------------------------

  sae_weight_scrubber u_scrubber (
      .clk        (store_clk),
      .rst_n      (rst_n),
      .rst_tmr_n  (rst_tmr_n),
      .due        (scrub_due),
      .init_done  (init_done),
      .active_bank(active_bank),
      .draining   (draining),
      .array_quiet(array_quiet),
      .req_valid  (scrub_valid),
      .req_addr   (scrub_addr),
      .req_grant  (scrub_grant),
      .upset      (scrub_upset)
  );

  sae_weight_maintenance u_maintenance (
      .clk             (store_clk),
      .rst_n           (rst_n),
      .rst_tmr_n       (rst_tmr_n),
      .read_valid      (maint_read_valid),
      .read_req        (maint_read_req),
      .read_grant      (maint_read_grant),
      .write_valid     (maint_write_valid),
      .write_req       (maint_write_req),
      .write_grant     (maint_write_grant),
      .scrub_valid     (scrub_valid),
      .scrub_addr      (scrub_addr),
      .scrub_grant     (scrub_grant),
      .kill_bank       (kill_bank),
      .bank_rd_en      (maint_rd_en),
      .bank_rd_slice   (maint_rd_slice),
      .bank_rd_word    (maint_rd_word),
      .bank_rd_pick    (maint_rd_pick),
      .bank_rd_data    (maint_rd_data),
      .bank_wr_en      (maint_wr_en),
      .bank_wr_sel     (maint_wr_sel),
      .bank_wr_slice   (maint_wr_slice),
      .bank_wr_word    (maint_wr_word),
      .bank_wr_data    (maint_wr_data),
      .read_done       (read_done),
      .read_done_entry (read_done_entry),
      .read_done_data  (read_done_data),
      .read_done_resp  (read_done_resp),
      .write_done      (write_done),
      .write_done_entry(write_done_entry),
      .write_done_resp (write_done_resp),
      .corr_event      (maint_corr),
      .ded_event       (maint_ded),
      .busy            (maint_busy),
      .upset           (maint_upset)
  );

  // ---------------------------------------------------------------------------
  // Counters and slow control
  // ---------------------------------------------------------------------------

  sae_weight_counters u_counters (
      .clk       (store_clk),
      .rst_n     (rst_n),
      .rst_tmr_n (rst_tmr_n),
      .array_corr(array_corr),
      .array_ded (array_ded),
      .maint_corr(maint_corr),
      .maint_ded (maint_ded),
      .clear_corr(clear_corr),
      .clear_ded (clear_ded),
      .corr      (corr),
      .ded       (ded),
      .upset     (counter_upset)
  );

  sae_weight_csr #(
      .CFG     (CFG),
      .rd_req_t(rd_req_t),
      .rd_rsp_t(rd_rsp_t),
      .wr_req_t(wr_req_t),
      .wr_rsp_t(wr_rsp_t)
  ) u_csr (
      .clk              (store_clk),
      .rst_n            (rst_n),
      .rst_tmr_n        (rst_tmr_n),
      .rd_req_valid     (rd_req_valid),
      .rd_req_ready     (rd_req_ready),
      .rd_req           (rd_req),
      .rd_rsp_valid     (rd_rsp_valid),
      .rd_rsp_ready     (rd_rsp_ready),
      .rd_rsp           (rd_rsp),
      .wr_req_valid     (wr_req_valid),
      .wr_req_ready     (wr_req_ready),
      .wr_req           (wr_req),
      .wr_rsp_valid     (wr_rsp_valid),
      .wr_rsp_ready     (wr_rsp_ready),
      .wr_rsp           (wr_rsp),
      .init_done        (init_done),
      .active_bank      (status_bank),
      .swap_pending     (swap_armed),
      .draining         (draining),
      .write_ok         (write_ok),
      .write_issue_ok   (write_issue_ok),
      .array_quiet      (array_quiet),
      .scrub_interval   (scrub_interval),
      .corr             (corr),
      .ded              (ded),
      .clear_corr       (clear_corr),
      .clear_ded        (clear_ded),
      .array_on         (array_on),
      .wt_word          (wt_rd.word),
      .wt_layer2        (wt_rd.layer2),
      .wt_bank          (wt_bank),
      .bias_word        (word_t'(bias_rd.word)),
      .bias_layer2      (bias_rd.layer2),
      .bias_bank        (bias_bank),
      .capture_wt       (capture_wt),
      .capture_bias     (capture_bias),
      .slice_valid      (slice_valid),
      .slice_data       (slice_data),
      .slice_ded        (slice_ded),
      .maint_read_valid (maint_read_valid),
      .maint_read_req   (maint_read_req),
      .maint_read_grant (maint_read_grant),
      .maint_write_valid(maint_write_valid),
      .maint_write_req  (maint_write_req),
      .maint_write_grant(maint_write_grant),
      .read_done        (read_done),
      .read_done_entry  (read_done_entry),
      .read_done_data   (read_done_data),
      .read_done_resp   (read_done_resp),
      .write_done       (write_done),
      .write_done_entry (write_done_entry),
      .write_done_resp  (write_done_resp),
      .busy             (csr_busy),
      .upset            (csr_upset)
  );

  assign upset = init_upset || swap_upset || array_upset || maint_upset || scrub_upset ||
                 pacing_upset || counter_upset || csr_upset;

`ifndef SYNTHESIS
  // Nothing of the maintenance pipeline touches a bank that the array reads
  a_maint_off_array :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((maint_rd_en[0] && array_rd_en[0] != '0) || (maint_rd_en[1] && array_rd_en[1] != '0)) == 1'b0);
  a_no_access_in_init :
  assert property (@(posedge clk) disable iff (!rst_n)
    !init_done |-> maint_rd_en == '0 && array_rd_en == '0);
  a_ded_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({wt_ded, bias_ded}));

  // Gate tree: every enable below the root implies the root's
  a_tree_bank_write :
  assert property (@(posedge clk) disable iff (!rst_n) bank_write_en != '0 |-> store_en);
  a_tree_bank_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    (array_rd_en != '0 || maint_rd_en != '0) |-> store_en);
  a_tree_scrub :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_grant |-> store_en);

  // Exact register writes below the root, each of which needs the root open
  logic maint_writes;
  logic counter_writes;

  assign maint_writes = u_maintenance.issue.valid || u_maintenance.read_stage.valid ||
                        u_maintenance.correct_stage.valid || u_maintenance.final_stage.valid ||
                        u_maintenance.staging_we || u_maintenance.history_we;
  assign counter_writes = u_counters.count_we != '0;

  a_root_covers_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
    (init_en || u_swap.regs_we || u_array_port.u_ctrl.register_writes || maint_writes || scrub_valid || counter_writes ||
     csr_busy) |-> store_en);

  // Maintenance never issues on a bank that the array may read, so an array
  // read and a scrub correction cannot meet on one word
  a_maint_not_on_array_bank :
  assert property (@(posedge clk) disable iff (!rst_n) maint_rd_en[active_bank] |-> !array_en);
`endif

endmodule
