// Encoder array of Sigtuna-AE. The sequencer issues layer one of a crossing on
// its act beats and its layer two in cycles 8 and 9 of the next period, and it
// sends the bias reads of both layers for requantization. The array multiplies
// and accumulates, and the final sums leave as acc beats. Hidden values return
// from requantization into one buffer in time for layer two. Everything but
// the period counter runs on one unit clock that opens with the encoder clock
// enable or while work is left.
module sae_encoder
  import sae_pkg::*;
  import sae_encoder_pkg::*;
#(
    parameter sae_cfg_t CFG = SAE_CFG_DEFAULT
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic          [          2:0]             rst_tmr_n,
    input  logic                                      clk_en,
    input  sae_act_beat_t                             act_beat,
    input  sae_act_beat_t                             act_next,
    input  sae_q_beat_t                               hidden_beat,
    output sae_wt_rd_t                                wt_rd,
    input  logic          [WT_SLICES-1:0][DATA_W-1:0] wt_data,
    input  logic                                      wt_ded,
    output sae_bias_rd_t                              bias_rd,
    output sae_acc_beat_t                             acc_beat,
    output logic                                      upset
);

  // Unit clock
  logic unit_en;
  logic unit_clk;
  logic seq_busy;
  logic array_busy;
  logic out_busy;
  logic seq_upset;
  logic array_upset;
  logic out_upset;

  sae_unit_gate u_unit_gate (
      .clk   (clk),
      .rst_n (rst_n),
      .active(clk_en || seq_busy || array_busy || out_busy),
      .upset (seq_upset || array_upset || out_upset),
      .en    (unit_en),
      .gclk  (unit_clk)
  );

  // Period tracking
  logic         [CYCLE_W-1:0] cycle_next;
  sae_pending_t               xing_now;
  sae_pending_t               xing_next;
  logic                       period_upset;

  sae_encoder_period #(
      .CFG(CFG)
  ) u_period (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_tmr_n (rst_tmr_n),
      .act_beat  (act_beat),
      .act_next  (act_next),
      .cycle_next(cycle_next),
      .xing_now  (xing_now),
      .xing_next (xing_next),
      .upset     (period_upset)
  );

  // Hidden buffer
  logic                       hidden_read;
  logic                       hidden_cycle;
  logic [ROWS-1:0]            hidden_next_low_nonzero;
  logic [ROWS-1:0]            hidden_next_high_nonzero;
  logic [ROWS-1:0][ACT_W-1:0] hidden_low;
  logic [ROWS-1:0][ACT_W-1:0] hidden_high;
  logic [ROWS-1:0]            hidden_low_nonzero;
  logic [ROWS-1:0]            hidden_high_nonzero;
  logic                       hidden_ded;

  sae_encoder_hidden u_hidden (
      .clk              (unit_clk),
      .rst_n            (rst_n),
      .clk_en           (clk_en),
      .hidden_beat      (hidden_beat),
      .rd_en            (hidden_read),
      .rd_cycle         (hidden_cycle),
      .next_low_nonzero (hidden_next_low_nonzero),
      .next_high_nonzero(hidden_next_high_nonzero),
      .rd_low           (hidden_low),
      .rd_high          (hidden_high),
      .rd_low_nonzero   (hidden_low_nonzero),
      .rd_high_nonzero  (hidden_high_nonzero),
      .rd_ded           (hidden_ded)
  );

  // Sequencer
  sae_mac_tag_t  issue_tag;
  sae_operands_t issue_operands;
  logic          issue_ded;

  sae_encoder_seq #(
      .CFG(CFG)
  ) u_seq (
      .clk                     (unit_clk),
      .rst_n                   (rst_n),
      .rst_tmr_n               (rst_tmr_n),
      .clk_en                  (clk_en),
      .act_beat                (act_beat),
      .act_next                (act_next),
      .cycle_next              (cycle_next),
      .xing_now                (xing_now),
      .xing_next               (xing_next),
      .hidden_read             (hidden_read),
      .hidden_cycle            (hidden_cycle),
      .hidden_next_low_nonzero (hidden_next_low_nonzero),
      .hidden_next_high_nonzero(hidden_next_high_nonzero),
      .hidden_low              (hidden_low),
      .hidden_high             (hidden_high),
      .hidden_low_nonzero      (hidden_low_nonzero),
      .hidden_high_nonzero     (hidden_high_nonzero),
      .hidden_ded              (hidden_ded),
      .wt_rd                   (wt_rd),
      .bias_rd                 (bias_rd),
      .issue_tag               (issue_tag),
      .issue_operands          (issue_operands),
      .issue_ded               (issue_ded),
      .busy                    (seq_busy),
      .upset                   (seq_upset)
  );

  // MAC array
  logic                               final_valid;
  logic                               final_layer2;
  seq_t                               final_seq;
  logic [COLS-1:0][CFG.acc_width-1:0] total;
  logic                               total_ded;

  sae_encoder_array #(
      .CFG(CFG)
  ) u_array (
      .clk           (unit_clk),
      .rst_n         (rst_n),
      .rst_tmr_n     (rst_tmr_n),
      .clk_en        (clk_en),
      .issue_tag     (issue_tag),
      .issue_operands(issue_operands),
      .issue_ded     (issue_ded),
      .wt_data       (wt_data),
      .wt_ded        (wt_ded),
      .final_valid   (final_valid),
      .final_layer2  (final_layer2),
      .final_seq     (final_seq),
      .total         (total),
      .total_ded     (total_ded),
      .busy          (array_busy),
      .upset         (array_upset)
  );

  // Acc beats
  sae_encoder_out #(
      .CFG(CFG)
  ) u_out (
      .clk         (unit_clk),
      .rst_n       (rst_n),
      .rst_tmr_n   (rst_tmr_n),
      .clk_en      (clk_en),
      .final_valid (final_valid),
      .final_layer2(final_layer2),
      .final_seq   (final_seq),
      .total       (total),
      .total_ded   (total_ded),
      .acc_beat    (acc_beat),
      .busy        (out_busy),
      .upset       (out_upset)
  );

  assign upset = period_upset || seq_upset || array_upset || out_upset;

`ifndef SYNTHESIS
  initial begin
    assert (CFG.acc_width == $bits(acc_beat.acc[0]))
    else $fatal(1, "acc_width must match the acc beat");
  end

  // Crossing checks
  // The crossings after the encoder clock comes on are not defined until one
  // has run through with the clock on, so the hidden checks wait for enough
  // enabled cycles to cover a crossing from its act beats to its layer two.
  localparam int unsigned SETTLE = 4 * PERIOD;

  logic              period_start;
  logic              l1_issue;
  logic              l2_issue;
  logic              hidden_write;
  int unsigned       enabled_cycles;
  logic        [7:0] owed;
  int unsigned       owed_periods   [8];
  seq_t        [1:0] half_seq;
  logic        [1:0] half_written;

  assign period_start = act_beat.valid && act_beat.first;
  assign l1_issue     = wt_rd.first && !wt_rd.layer2;
  assign l2_issue     = wt_rd.first && wt_rd.layer2;
  assign hidden_write = clk_en && hidden_beat.valid && hidden_beat.encode && !hidden_beat.layer2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enabled_cycles <= 0;
      owed           <= '0;
      owed_periods   <= '{default: 0};
      half_seq       <= '0;
      half_written   <= '0;
    end else begin
      if (!clk_en) enabled_cycles <= 0;
      else if (enabled_cycles < SETTLE) enabled_cycles <= enabled_cycles + 1;

      for (int s = 0; s < 8; s++) begin
        if (period_start && owed[s]) owed_periods[s] <= owed_periods[s] + 1;
      end
      if (l2_issue) owed[wt_rd.seq] <= 1'b0;
      if (l1_issue) begin
        owed[wt_rd.seq]         <= 1'b1;
        owed_periods[wt_rd.seq] <= 0;
      end

      if (hidden_write) begin
        half_seq[hidden_beat.index]     <= hidden_beat.seq;
        half_written[hidden_beat.index] <= 1'b1;
      end
    end
  end

  // Layer two of a crossing issues in the period right after its own
  a_layer_two_period :
  assert property (@(posedge clk) disable iff (!rst_n)
    l2_issue |-> owed[wt_rd.seq] && owed_periods[wt_rd.seq] == 1);

  for (genvar s = 0; s < 8; s++) begin : g_owed_check
    a_layer_two_missed :
    assert property (@(posedge clk) disable iff (!rst_n)
      period_start && owed[s] |-> owed_periods[s] == 0);
  end

  // Layer two reads only hidden values of its own crossing
  a_hidden_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
    hidden_read && enabled_cycles == SETTLE
    |-> half_written[hidden_cycle] && half_seq[hidden_cycle] == xing_next.seq);

  // Registers loaded a cycle ahead see an open unit clock
  a_read_ahead_clock :
  assert property (@(posedge clk) disable iff (!rst_n) hidden_read |-> unit_en);

  // Weight flags only come with a read
  a_ded_read :
  assert property (@(posedge clk) disable iff (!rst_n) wt_ded |-> u_array.mul_tag.valid);

  // Gate tree
  a_operand_array :
  assert property (@(posedge clk) disable iff (!rst_n) u_array.u_operands.operand_load != '0 |-> unit_en);

  a_tree_array :
  assert property (@(posedge clk) disable iff (!rst_n) u_array.tree_en |-> unit_en);

  for (genvar j = 0; j < COLS; j++) begin : g_column_check
    a_acc_tree :
    assert property (@(posedge clk) disable iff (!rst_n)
      u_array.g_col[j].u_column.acc_load |-> u_array.tree_en);

    for (genvar p = 0; p < ROWS / 2; p++) begin : g_pair_check
      a_pair_tree :
      assert property (@(posedge clk) disable iff (!rst_n)
        u_array.g_col[j].u_column.u_tree.g_pair[p].u_pair_gate.en |-> u_array.tree_en);
    end

    a_closed_tree_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
      clk_en && !u_array.tree_en
      |-> !u_array.g_col[j].u_column.tree_busy && u_array.g_col[j].active == '0);

    // A nonzero product is added into the accumulator in the next enabled
    // cycle, and the total leaves with the operation one cycle later
    a_product_lands :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        clk_en && |u_array.g_col[j].active, 2
    ) && $past(
        clk_en
    ) |-> $past(
        u_array.g_col[j].u_column.acc_load
    ) && u_array.sum_tag.valid);
  end
`endif

endmodule
