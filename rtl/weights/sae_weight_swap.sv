// Bank roles. Each read class of the array (layer-one weights, layer-two
// weights, layer-one bias, layer-two bias) has its own triplicated bank bit.
// After swap_go a class moves to the new bank at its first read of the crossing
// numbered swap_seq, so one crossing never mixes banks. The old bank drains
// until the layer-two bias class has moved and its last write-backs landed.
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

    // Banks of this cycle's array reads
    output logic wt_bank,
    output logic bias_bank,

    output logic             active_bank,
    output logic             status_bank,
    output logic             draining,
    output logic [BANKS-1:0] read_maint_ok,
    output logic [BANKS-1:0] scrub_ok,
    output logic             write_issue_ok,
    output logic [BANKS-1:0] write_ok,
    output logic [BANKS-1:0] kill_bank,

    output logic busy,
    output logic upset
);

  localparam int unsigned QUIET_CYCLES = 2;  // array write-back lands two cycles after the read
  localparam int unsigned DRAIN_CYCLES = 4;
  localparam int unsigned TIMER_W = 3;

  typedef enum logic [1:0] {
    SWAP_IDLE   = 2'd0,
    SWAP_CUTOFF = 2'd1,
    SWAP_SWITCH = 2'd2,
    SWAP_DRAIN  = 2'd3
  } swap_state_e;

  typedef struct packed {
    swap_state_e             state;
    logic                    new_bank;
    seq_t                    seq;
    logic [N_CLASSES-1:0]    class_bank;
    logic [TIMER_W-1:0]      timer;
    logic [QUIET_CYCLES-1:0] array_history;
  } swap_regs_t;

  swap_regs_t                 regs;
  swap_regs_t                 regs_next;
  logic       [N_CLASSES-1:0] class_first;
  seq_t       [N_CLASSES-1:0] class_seq;
  logic       [N_CLASSES-1:0] switch_now;
  logic       [N_CLASSES-1:0] bank_now;
  logic                       idle;
  logic                       array_quiet;

  // First reads per class
  assign class_first[CLASS_L1_WEIGHT] = wt_first && !wt_layer2;
  assign class_first[CLASS_L2_WEIGHT] = wt_first && wt_layer2;
  assign class_first[CLASS_L1_BIAS]   = bias_first && !bias_layer2;
  assign class_first[CLASS_L2_BIAS]   = bias_first && bias_layer2;
  assign class_seq[CLASS_L1_WEIGHT]   = wt_seq;
  assign class_seq[CLASS_L2_WEIGHT]   = wt_seq;
  assign class_seq[CLASS_L1_BIAS]     = bias_seq;
  assign class_seq[CLASS_L2_BIAS]     = bias_seq;

  // A class moves at the first read of crossing swap_seq or a later one. The
  // later ones cover a schedule move that skipped swap_seq. A gated array
  // reads nothing, so its classes move at once.
  always_comb begin
    for (int c = 0; c < N_CLASSES; c++) begin
      seq_t distance;
      distance = class_seq[c] - regs.seq;
      switch_now[c] = (regs.state == SWAP_SWITCH) && (regs.class_bank[c] != regs.new_bank) &&
                      (!array_en || (class_first[c] && !distance[SEQ_W-1]));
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

    case (regs.state)
      SWAP_IDLE: begin
        regs_next.new_bank = !regs.class_bank[CLASS_L1_WEIGHT];
        if (swap_go) begin
          regs_next.state = SWAP_SWITCH;
          regs_next.seq   = swap_seq;
        end else if (swap_cutoff) begin
          regs_next.state = SWAP_CUTOFF;
        end
      end
      SWAP_CUTOFF: begin
        if (swap_go) begin
          regs_next.state = SWAP_SWITCH;
          regs_next.seq   = swap_seq;
        end
      end
      SWAP_SWITCH: begin
        if (bank_now == {N_CLASSES{regs.new_bank}}) begin
          regs_next.state = SWAP_DRAIN;
          regs_next.timer = TIMER_W'(DRAIN_CYCLES - 1);
        end
      end
      default: begin
        regs_next.timer = regs.timer - 1'b1;
        if (regs.timer == '0) regs_next.state = SWAP_IDLE;
      end
    endcase
  end

  sae_tmr_reg #(
      .T    (swap_regs_t),
      .RESET(swap_regs_t'(0))
  ) u_regs (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (busy),
      .d        (regs_next),
      .q        (regs),
      .upset    (upset)
  );

  assign busy = regs_next != regs;

  // Roles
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
    assign write_ok[b]      = idle && !swap_cutoff && !swap_go && (active_bank != 1'(b));
    assign read_maint_ok[b] = idle && ((active_bank != 1'(b)) || array_quiet);
    assign scrub_ok[b]      = read_maint_ok[b];
    assign kill_bank[b]     = (active_bank == 1'(b)) && !array_quiet;
  end

`ifndef SYNTHESIS
  a_go_after_cutoff :
  assert property (@(posedge clk) disable iff (!rst_n) swap_cutoff |-> regs.state == SWAP_IDLE);
  a_classes_agree :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs.state inside {SWAP_IDLE, SWAP_CUTOFF} |->
      regs.class_bank == {N_CLASSES{regs.class_bank[0]}});
  a_no_swap_in_swap :
  assert property (@(posedge clk) disable iff (!rst_n)
    swap_go |-> regs.state inside {SWAP_IDLE, SWAP_CUTOFF});
  a_status_at_cutoff :
  assert property (@(posedge clk) disable iff (!rst_n) swap_cutoff |=> status_bank != $past(active_bank));
`endif

endmodule
