// Bank roles. Each read class of the array (layer-one weights, layer-two
// weights, layer-one bias, layer-two bias) has its own triplicated bank bit,
// and after swap_go a class moves to the new bank at its first read of
// crossing swap_seq or a later one, so one crossing never mixes banks. We
// release the old bank at the 43rd full-period cycle after the cutoff and move
// any class that is still on it. Only full-period cycles count, because the
// added cycles and short periods of a schedule move delay the last old reads
// as well.
module sae_weight_swap
  import sae_pkg::*;
  import sae_weight_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] rst_tmr_n,

    input logic array_en,
    input logic wt_first,
    input logic wt_layer2,
    input seq_t wt_seq,
    input logic bias_first,
    input logic bias_layer2,
    input seq_t bias_seq,
    input logic swap_cutoff,
    input logic swap_go,
    input seq_t swap_seq,
    input logic full_cycle,

    // Banks of this cycle's array reads
    output logic wt_bank,
    output logic bias_bank,

    output logic             active_bank,
    output logic             status_bank,
    output logic             draining,
    output logic             array_quiet,
    output logic             write_issue_ok,
    output logic [BANKS-1:0] write_ok,
    output logic [BANKS-1:0] kill_bank,

    output logic busy,
    output logic upset
);

  localparam int unsigned QUIET_CYCLES = 2;  // array write-back lands two cycles after the read

  // Draining cycles after the cutoff, full periods only. The last old read is
  // word 5 of the layer-two bias of swap_seq-1 at C+30, and we keep the 13
  // cycles behind it that the release had before. Its write-back and the
  // six-cycle guard below need only part of them.
  localparam int unsigned DRAIN_CYCLES = 43;
  localparam int unsigned TIMER_W = $clog2(DRAIN_CYCLES);

  // Crossings before swap_seq whose first read of a class can come after
  // swap_go, which is always C+10. A crossing's period starts eleven cycles
  // after its phase 9, with its layer-one weights from cycle 0 and bias words
  // 0 to 3 in cycles 2 to 5. Its layer-two weights and bias follow in cycles 8
  // and 9 of the next period. Counted from C, the oldest crossing that still
  // starts a class after swap_go is swap_seq-1 for the layer-one weights
  // (C+11) and bias (C+13), and swap_seq-2 for both layer-two classes (C+19).
  // swap_seq-3 starts its layer two at C+9, still before swap_go.
  localparam logic [N_CLASSES-1:0][2:0] OLD_CROSSINGS = {3'd2, 3'd1, 3'd2, 3'd1};

  // Cycles either side of the release in which reads are checked
  localparam int unsigned LATE_CYCLES = 6;

  typedef enum logic [1:0] {
    SWAP_IDLE   = 2'd0,
    SWAP_CUTOFF = 2'd1,
    SWAP_SWITCH = 2'd2
  } swap_state_e;

  typedef struct packed {
    swap_state_e             state;
    logic                    new_bank;
    seq_t                    seq;
    logic [N_CLASSES-1:0]    class_bank;
    logic [TIMER_W-1:0]      timer;
    logic [QUIET_CYCLES-1:0] array_history;
  } swap_regs_t;

  // The reset and the release both leave new_bank on the other bank, so the
  // idle state never rewrites it and an idle swap needs no clock
  localparam swap_regs_t REGS_RESET = '{state: SWAP_IDLE, new_bank: 1'b1, default: '0};

  swap_regs_t                 regs;
  swap_regs_t                 regs_next;
  logic                       regs_we;
  logic       [N_CLASSES-1:0] class_first;
  seq_t       [N_CLASSES-1:0] class_seq;
  logic       [N_CLASSES-1:0] switch_now;
  logic       [N_CLASSES-1:0] bank_now;
  logic                       idle;
  logic                       release_now;

  function automatic logic old_crossing(seq_t read_seq, seq_t first_new, int unsigned count);
    seq_t distance;
    distance = read_seq - first_new;
    return distance >= seq_t'(2 ** SEQ_W - count);
  endfunction

  // First reads per class
  assign class_first[CLASS_L1_WEIGHT] = wt_first && !wt_layer2;
  assign class_first[CLASS_L2_WEIGHT] = wt_first && wt_layer2;
  assign class_first[CLASS_L1_BIAS] = bias_first && !bias_layer2;
  assign class_first[CLASS_L2_BIAS] = bias_first && bias_layer2;
  assign class_seq[CLASS_L1_WEIGHT] = wt_seq;
  assign class_seq[CLASS_L2_WEIGHT] = wt_seq;
  assign class_seq[CLASS_L1_BIAS] = bias_seq;
  assign class_seq[CLASS_L2_BIAS] = bias_seq;

  // A class moves at its first read of a crossing that is not one of its
  // OLD_CROSSINGS before swap_seq. We do not use the sign of the 3-bit
  // distance, because bypass crossings after swap_seq read nothing and the
  // first one that does can be four or more crossings later. First reads come
  // with the encoder clock off as well, so a crossing that starts reading
  // before the clock returns still keeps to one bank.
  assign release_now = !idle && (regs.state != SWAP_CUTOFF) && (regs.timer == '0) && full_cycle;

  always_comb begin
    for (int c = 0; c < N_CLASSES; c++) begin
      switch_now[c] = (regs.state == SWAP_SWITCH) && (regs.class_bank[c] != regs.new_bank) &&
                      class_first[c] &&
                      !old_crossing(class_seq[c], regs.seq, int'(OLD_CROSSINGS[c]));
      bank_now[c] = switch_now[c] ? regs.new_bank : regs.class_bank[c];
    end
  end

  assign wt_bank   = wt_layer2 ? bank_now[CLASS_L2_WEIGHT] : bank_now[CLASS_L1_WEIGHT];
  assign bias_bank = bias_layer2 ? bank_now[CLASS_L2_BIAS] : bank_now[CLASS_L1_BIAS];

  // State
  always_comb begin
    regs_next               = regs;
    regs_next.class_bank    = bank_now;
    regs_next.array_history = {regs.array_history[QUIET_CYCLES-2:0], array_en};

    // The timer holds in added cycles and short periods
    case (regs.state)
      SWAP_IDLE: begin
        regs_next.new_bank = !regs.class_bank[CLASS_L1_WEIGHT];
        if (swap_cutoff) begin
          regs_next.state = SWAP_CUTOFF;
          regs_next.timer = TIMER_W'(DRAIN_CYCLES - 1);
        end
      end
      SWAP_CUTOFF: begin
        if (full_cycle) regs_next.timer = regs.timer - 1'b1;
        if (swap_go) begin
          regs_next.state = SWAP_SWITCH;
          regs_next.seq   = swap_seq;
        end
      end
      default: begin
        if (release_now) begin
          regs_next.state      = SWAP_IDLE;
          regs_next.class_bank = {N_CLASSES{regs.new_bank}};
          regs_next.new_bank   = !regs.new_bank;
        end else if (full_cycle) begin
          regs_next.timer = regs.timer - 1'b1;
        end
      end
    endcase
  end

  sae_tmr_reg #(
      .T    (swap_regs_t),
      .RESET(REGS_RESET)
  ) u_regs (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (regs_we),
      .d        (regs_next),
      .q        (regs),
      .upset    (upset)
  );

  assign regs_we = regs_next != regs;

  // Clock request from registered state and the cutoff port only. Outside a
  // swap the registers change only with the array history.
  assign busy = !idle || swap_cutoff || array_en || (regs.array_history != '0);

  // Roles. Outside a swap, maintenance reads and scrubs may use the shadow bank
  // at any time and the active bank while the array is quiet, that is neither
  // reading it nor writing back to it. The users apply this rule from
  // draining, the active bank and array_quiet, and take array_quiet last, as
  // it follows array_en in the same cycle.
  assign idle = regs.state == SWAP_IDLE;
  assign active_bank = regs.class_bank[CLASS_L1_WEIGHT];
  assign array_quiet = !array_en && (regs.array_history == '0);

  // STATUS shows the new bank from the cycle after the cutoff, about two
  // periods before the array reads move to it, and the old bank as draining
  // until it is released. The cutoff only comes in SWAP_IDLE, where new_bank
  // follows the other bank.
  assign status_bank = idle ? active_bank : regs.new_bank;
  assign draining    = !idle;

  // Slow-control writes accepted before the cutoff may still issue until
  // swap_go. The first read of the new bank comes at least nine cycles later,
  // which is more than the pipeline depth.
  assign write_issue_ok = idle || (regs.state == SWAP_CUTOFF);

  for (genvar b = 0; b < BANKS; b++) begin : g_role
    assign write_ok[b]  = idle && !swap_cutoff && !swap_go && (active_bank != 1'(b));
    assign kill_bank[b] = (active_bank == 1'(b)) && !array_quiet;
  end

`ifndef SYNTHESIS
  a_busy_covers_writes :
  assert property (@(posedge clk) disable iff (!rst_n) regs_we |-> busy);
  a_idle_new_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    idle |-> regs.new_bank != regs.class_bank[CLASS_L1_WEIGHT]);
  a_go_after_cutoff :
  assert property (@(posedge clk) disable iff (!rst_n) swap_cutoff |-> regs.state == SWAP_IDLE);
  a_classes_agree :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs.state inside {SWAP_IDLE, SWAP_CUTOFF} |->
      regs.class_bank == {N_CLASSES{regs.class_bank[0]}});
  a_go_before_release :
  assert property (@(posedge clk) disable iff (!rst_n)
    swap_go |-> regs.state == SWAP_CUTOFF && regs.timer != '0);
  a_status_at_cutoff :
  assert property (@(posedge clk) disable iff (!rst_n) swap_cutoff |=> status_bank != $past(
      active_bank
  ));

  // No crossing reads the old bank just before the release, so the last
  // write-backs have landed, and no old crossing reads just after it
  int unsigned since_release;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_release <= LATE_CYCLES;
    else if (release_now) since_release <= 0;
    else if (since_release < LATE_CYCLES) since_release <= since_release + 1;
  end

  for (genvar c = 0; c < N_CLASSES; c++) begin : g_late_read
    a_no_late_old_read :
    assert property (@(posedge clk) disable iff (!rst_n)
      array_en && class_first[c] && regs.state == SWAP_SWITCH && regs.timer < TIMER_W'(LATE_CYCLES) |->
        bank_now[c] == regs.new_bank);
    a_no_old_read_after_release :
    assert property (@(posedge clk) disable iff (!rst_n)
      array_en && class_first[c] && idle && since_release < LATE_CYCLES |->
        !old_crossing(
        class_seq[c], regs.seq, int'(OLD_CROSSINGS[c])
    ));
  end

  // Full-period cycles since the cutoff, counted apart from the timer
  int unsigned drain_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) drain_count <= 0;
    else if (swap_cutoff) drain_count <= 0;
    else if (!idle && full_cycle) drain_count <= drain_count + 1;
  end

  a_release_at_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
    !idle |-> release_now == (full_cycle && drain_count == DRAIN_CYCLES - 1));

  // Schedule moves that start between the cutoff and the release. A second
  // one cannot come, since a resync takes effect only at a full period and
  // its request follows more than 50 cycles later, so no run can cover it
  // and we check that none appears.
  int unsigned drain_moves;
  logic        full_cycle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_moves  <= 0;
      full_cycle_q <= 1'b1;
    end else begin
      full_cycle_q <= full_cycle;
      if (swap_cutoff) drain_moves <= 0;
      else if (!idle && full_cycle_q && !full_cycle) drain_moves <= drain_moves + 1;
    end
  end

  a_one_move_in_drain :
  assert property (@(posedge clk) disable iff (!rst_n) drain_moves <= 1);

  // Crossings of the schedule since the cutoff, unwrapped from swap_seq. This
  // takes swap_seq as the schedule's sequence number in every cycle, as the
  // timing unit drives it, and the store clock runs in every cycle of a swap.
  // No read lags the schedule by eight crossings, so the crossing of a read is
  // the latest one with its sequence number, and we can tell old from new
  // without the window.
  seq_t                        seen_seq;
  int unsigned                 seen_crossings;
  int unsigned                 schedule_crossings;
  logic        [N_CLASSES-1:0] crossing_old;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_seq       <= '0;
      seen_crossings <= 0;
    end else if (swap_cutoff || !idle) begin
      seen_seq       <= swap_seq;
      seen_crossings <= swap_cutoff ? 0 : schedule_crossings;
    end
  end

  assign schedule_crossings = seen_crossings + int'(seq_t'(swap_seq - seen_seq));

  always_comb begin
    for (int c = 0; c < N_CLASSES; c++) begin
      crossing_old[c] = int'(seq_t'(swap_seq - class_seq[c])) >= schedule_crossings;
    end
  end

  // Every first read of a swap goes to the bank of its own crossing, and the
  // window classes every first read after swap_go as its crossing is
  for (genvar c = 0; c < N_CLASSES; c++) begin : g_crossing_bank
    a_old_crossing_old_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
      !idle && class_first[c] && crossing_old[c] |-> bank_now[c] != regs.new_bank);
    a_new_crossing_new_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
      !idle && class_first[c] && !crossing_old[c] |-> bank_now[c] == regs.new_bank);
    a_window_holds :
    assert property (@(posedge clk) disable iff (!rst_n)
      regs.state == SWAP_SWITCH && class_first[c] |->
        old_crossing(
        class_seq[c], regs.seq, int'(OLD_CROSSINGS[c])
    ) == crossing_old[c]);
  end
`endif

endmodule
