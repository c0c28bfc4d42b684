// Timing unit. It runs the crossing schedule (phase, BX, sequence and slot
// numbers, orbit counter), applies fast commands at the next full period start
// and moves the schedule when the link asks for it. A later schedule stretches
// the gap by up to nine cycles, and an earlier one gives the crossings that no
// longer fit two-cycle short periods until it has caught up. It also arms bank
// swaps and fires the cutoff at a natural orbit wrap. All state is triplicated.
module sae_timing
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

    input logic               fc_valid,
    input logic [        1:0] fc_cmd,
    input logic               align_req,
    input bx_t                align_bx,
    input logic [PHASE_W-1:0] align_phase,
    input logic               swap_req,

    output sae_sched_t sched,
    output logic       link_reset,
    output logic       resync,
    output logic       swap_pending,
    output logic       swap_cutoff,
    output logic       swap_go,
    output seq_t       swap_seq,
    output logic       upset
);

  localparam logic [PHASE_W-1:0] LAST_PHASE = PHASE_W'(PERIOD - 1);
  localparam bx_t LAST_BX = BX_W'(CFG.orbit_len - 1);
  localparam logic [BX_W:0] ORBIT_LEN = (BX_W + 1)'(CFG.orbit_len);
  localparam logic [PHASE_W-1:0] SHORT_FIRST_PHASE = LAST_PHASE - 1'b1;
  localparam bx_t SHORT_REACH = BX_W'(WINDOW);

  typedef logic [ORBIT_W-1:0] orbit_t;

  typedef struct packed {
    logic               run;
    logic [PHASE_W-1:0] phase;
    bx_t                bx;
    seq_t               seq;
    seq_t               slot;
    logic               short_period;
    logic               counted;       // reached by counting, not by a move or orbit-zero
    logic               realign;
  } state_t;

  typedef struct packed {
    logic               pending;
    bx_t                bx;
    logic [PHASE_W-1:0] phase;
  } target_t;

  typedef struct packed {
    logic orbit_zero;
    logic resync;
    logic link_reset;
    logic bank_swap;
  } commands_t;

  typedef struct packed {
    logic resync;
    logic link_reset;
  } pulses_t;

  typedef struct packed {
    logic armed;
    logic committed;
  } swap_t;

  typedef struct packed {
    logic orbit_zero_miss;
    logic align;
    bx_t  skip;
  } events_t;

  localparam state_t STATE_RESET = '{
      run: 1'b1,
      phase: '0,
      bx: '0,
      seq: '0,
      slot: '0,
      short_period: 1'b0,
      counted: 1'b1,
      realign: 1'b0
  };

  function automatic bx_t bx_increment(bx_t bx);
    return (bx == LAST_BX) ? '0 : bx + 1'b1;
  endfunction

  function automatic bx_t bx_distance(bx_t to_bx, bx_t from_bx);
    logic [BX_W:0] distance;
    distance = {1'b0, to_bx} - {1'b0, from_bx};
    if (to_bx < from_bx) distance = distance + ORBIT_LEN;
    return BX_W'(distance);
  endfunction

  // Crossings between two BX values, modulo the orbit
  function automatic bx_t skipped(bx_t next_bx, bx_t previous_bx);
    bx_t distance;
    distance = bx_distance(next_bx, previous_bx);
    return (distance >= 2) ? distance - 1'b1 : '0;
  endfunction

  state_t                  state;
  state_t                  state_next;
  logic                    state_we;
  target_t                 target;
  target_t                 target_next;
  commands_t               pending;
  commands_t               pending_next;
  commands_t               command;
  pulses_t                 pulses;
  pulses_t                 pulses_next;
  swap_t                   swap;
  swap_t                   swap_next;
  events_t                 events;
  events_t                 events_next;
  orbit_t                  orbit;
  orbit_t                  orbit_next;
  logic                    orbit_we;

  logic      [        6:0] tmr_upset;

  // ---------------------------------------------------------------------------
  // Schedule decision
  // ---------------------------------------------------------------------------

  logic                    last;
  logic                    short_end;
  logic                    period_end;
  logic                    boundary;
  logic                    request_valid;
  bx_t                     request_bx;
  logic      [PHASE_W-1:0] request_phase;
  logic                    request_at_end;
  logic                    identical;
  logic                    move_due;
  bx_t                     ahead;
  logic                    catch_up;
  logic                    start;
  logic                    moving;
  bx_t                     counted_bx;
  bx_t                     base_bx;
  bx_t                     new_bx;
  logic                    sequence_changed;
  logic                    clear_command;

  assign last = state.run && state.phase == LAST_PHASE && !state.short_period;
  assign short_end = state.run && state.phase == LAST_PHASE && state.short_period;
  assign period_end = last || short_end;
  assign boundary = period_end || !state.run;

  // Fresh request wins over one being tracked
  assign request_valid = align_req || target.pending;
  assign request_bx = align_req ? align_bx : target.bx;
  assign request_phase = align_req ? align_phase : target.phase;
  assign request_at_end = request_phase == LAST_PHASE;

  // A request that matches the running schedule is not a move
  assign identical = last && request_at_end && request_bx == state.bx;
  assign move_due = request_valid && !identical;

  // A short period follows when the requested schedule, one cycle on, stands 0
  // to 4 crossings past the next one and not at its phase 0. Added cycles never
  // lead to a short period, so short frames always follow the frame before.
  assign ahead = bx_distance(request_bx, state.bx);
  assign catch_up = move_due && period_end && ahead != '0 &&
                    ahead <= (request_at_end ? SHORT_REACH : SHORT_REACH + 1'b1);

  assign start = boundary && (!move_due || request_at_end) && !catch_up;
  assign moving = start && move_due;

  // Commands of this cycle join the pending ones
  always_comb begin
    command = pending;
    if (fc_valid) begin
      unique case (sae_fc_e'(fc_cmd))
        FC_ORBIT_ZERO: command.orbit_zero = 1'b1;
        FC_RESYNC:     command.resync = 1'b1;
        FC_LINK_RESET: command.link_reset = 1'b1;
        FC_BANK_SWAP:  command.bank_swap = 1'b1;
      endcase
    end
  end

  assign counted_bx = bx_increment(state.bx);
  assign base_bx = moving ? bx_increment(request_bx) : counted_bx;
  assign new_bx = command.orbit_zero ? '0 : base_bx;
  assign sequence_changed = (moving && base_bx != counted_bx) ||
                            (command.orbit_zero && base_bx != '0);

  // ---------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------

  always_comb begin
    state_next = state;
    state_we   = 1'b1;
    if (start) begin
      state_next.run          = 1'b1;
      state_next.phase        = '0;
      state_next.bx           = new_bx;
      state_next.seq          = state.seq + 1'b1;
      state_next.slot         = state.slot + 1'b1;
      state_next.short_period = 1'b0;
      state_next.counted      = !moving && !command.orbit_zero;
      state_next.realign      = sequence_changed;
    end else if (catch_up) begin
      // The datapath and the formatter never see a short period, so seq stays
      state_next.run          = 1'b1;
      state_next.phase        = SHORT_FIRST_PHASE;
      state_next.bx           = counted_bx;
      state_next.slot         = state.slot + 1'b1;
      state_next.short_period = 1'b1;
      state_next.counted      = 1'b0;
      state_next.realign      = 1'b0;
    end else if (boundary) begin
      // We hold phase 9 in the added cycles, with run and last low
      state_next.run          = 1'b0;
      state_next.short_period = 1'b0;
      state_we                = state.run;
    end else begin
      state_next.phase = state.phase + 1'b1;
    end
  end

  // Requested schedule, advanced every cycle until it is applied
  always_comb begin
    target_next = target;
    if (start) begin
      target_next.pending = 1'b0;
    end else if (align_req || boundary) begin
      target_next.pending = request_valid;
      target_next.bx      = request_at_end ? bx_increment(request_bx) : request_bx;
      target_next.phase   = request_at_end ? '0 : request_phase + 1'b1;
    end else if (target.pending) begin
      target_next.bx    = request_at_end ? bx_increment(target.bx) : target.bx;
      target_next.phase = request_at_end ? '0 : target.phase + 1'b1;
    end
  end

  assign pending_next = start ? '0 : command;

  // Short periods count orbits too, but only full periods apply commands
  always_comb begin
    orbit_next = orbit;
    if (start && (command.resync || command.link_reset)) orbit_next = '0;
    else if (start && new_bx == '0) orbit_next = orbit + 1'b1;
    else if (catch_up && counted_bx == '0) orbit_next = orbit + 1'b1;
  end

  assign orbit_we = orbit_next != orbit;

  // A link-reset includes the resync, so the deskew buffer is cleared as well
  assign pulses_next.resync = start && (command.resync || command.link_reset);
  assign pulses_next.link_reset = start && command.link_reset;

  assign events_next.orbit_zero_miss = start && command.orbit_zero && base_bx != '0;
  assign events_next.align = moving;
  assign events_next.skip = moving ? skipped(base_bx, state.bx) : '0;

  // ---------------------------------------------------------------------------
  // Bank swap
  // ---------------------------------------------------------------------------

  // Only a natural wrap is an orbit boundary for the swap. An orbit-zero in the
  // cutoff's period finds the counter at 0 anyway, so only a resync or a
  // link-reset blocks the cutoff. A bank-swap command that arrives up to the
  // cutoff would take effect right after it, so we fold it into that swap.
  assign clear_command = command.resync || command.link_reset;

  assign swap_cutoff = last && state.bx == LAST_BX && state.counted &&
                       (swap.armed || command.bank_swap) && !clear_command && !move_due;
  assign swap_go = last && swap.committed;

  assign swap_next.armed     = (swap.armed && !swap_cutoff) || swap_req ||
                               (start && command.bank_swap && !swap_cutoff);
  assign swap_next.committed = (swap.committed && !swap_go) || swap_cutoff;

  // ---------------------------------------------------------------------------
  // Triplicated state
  // ---------------------------------------------------------------------------

  sae_tmr_reg #(
      .T    (state_t),
      .RESET(STATE_RESET)
  ) u_state (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (state_we),
      .d        (state_next),
      .q        (state),
      .upset    (tmr_upset[0])
  );

  sae_tmr_reg #(
      .T    (target_t),
      .RESET('0)
  ) u_target (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (target.pending || align_req),
      .d        (target_next),
      .q        (target),
      .upset    (tmr_upset[1])
  );

  sae_tmr_reg #(
      .T    (commands_t),
      .RESET('0)
  ) u_pending (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (fc_valid || start),
      .d        (pending_next),
      .q        (pending),
      .upset    (tmr_upset[2])
  );

  sae_tmr_reg #(
      .T    (orbit_t),
      .RESET('0)
  ) u_orbit (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (orbit_we),
      .d        (orbit_next),
      .q        (orbit),
      .upset    (tmr_upset[3])
  );

  sae_tmr_reg #(
      .T    (pulses_t),
      .RESET('0)
  ) u_pulses (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (pulses_next != pulses),
      .d        (pulses_next),
      .q        (pulses),
      .upset    (tmr_upset[4])
  );

  sae_tmr_reg #(
      .T    (swap_t),
      .RESET('0)
  ) u_swap (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (swap_next != swap),
      .d        (swap_next),
      .q        (swap),
      .upset    (tmr_upset[5])
  );

  sae_tmr_reg #(
      .T    (events_t),
      .RESET('0)
  ) u_events (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (events_next != events),
      .d        (events_next),
      .q        (events),
      .upset    (tmr_upset[6])
  );

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  assign sched.run          = state.run;
  assign sched.phase        = state.phase;
  assign sched.last         = last;
  assign sched.realign      = last && state.realign;
  assign sched.bx           = state.bx;
  assign sched.seq          = state.seq;
  assign sched.orbit        = orbit;
  assign sched.slot         = state.slot;
  assign sched.short_end    = short_end;
  assign sched.short_period = state.run && state.short_period;

  assign resync             = pulses.resync;
  assign link_reset         = pulses.link_reset;
  assign swap_pending       = swap.armed;
  assign swap_seq           = state.seq;

  // ---------------------------------------------------------------------------
  // Registers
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

  logic            oz_miss_clear;
  logic            aligns_clear;
  logic            skips_clear;
  csr_data_t       oz_miss_count;
  csr_data_t       aligns_count;
  csr_data_t       skips_count;
  logic      [2:0] counter_upset;
  logic            file_en;
  logic            file_clk;

  // The schedule counts every cycle and stays on the free clock. The slave and
  // the event counters only move on an access or an event.
  sae_unit_gate u_file_gate (
      .clk(clk),
      .rst_n(rst_n),
      .active (rd_req_valid || wr_req_valid || rd_rsp_valid || wr_rsp_valid ||
             events.orbit_zero_miss || events.align || events.skip != '0),
      .upset(csr_upset || (|counter_upset)),
      .en(file_en),
      .gclk(file_clk)
  );

  sae_csr_slave #(
      .rd_req_t(rd_req_t),
      .rd_rsp_t(rd_rsp_t),
      .wr_req_t(wr_req_t),
      .wr_rsp_t(wr_rsp_t)
  ) u_csr (
      .clk         (file_clk),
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

  // Read
  always_comb begin
    reg_rd_data = '0;
    reg_rd_resp = RESP_OKAY;
    case (reg_rd_addr)
      REGION_TIMING + REG_TM_BX:      reg_rd_data = CSR_DATA_W'(state.bx);
      REGION_TIMING + REG_TM_ORBIT:   reg_rd_data = orbit;
      REGION_TIMING + REG_TM_STATUS:  reg_rd_data = CSR_DATA_W'({swap_pending, state.phase});
      REGION_TIMING + REG_TM_OZ_MISS: reg_rd_data = oz_miss_count;
      REGION_TIMING + REG_TM_ALIGNS:  reg_rd_data = aligns_count;
      REGION_TIMING + REG_TM_SKIPS:   reg_rd_data = skips_count;
      default:                        reg_rd_resp = RESP_DECERR;
    endcase
  end

  // Write
  always_comb begin
    oz_miss_clear = 1'b0;
    aligns_clear  = 1'b0;
    skips_clear   = 1'b0;
    reg_wr_resp   = RESP_OKAY;
    case (reg_wr_addr)
      REGION_TIMING + REG_TM_BX, REGION_TIMING + REG_TM_ORBIT, REGION_TIMING + REG_TM_STATUS:
      reg_wr_resp = RESP_SLVERR;
      REGION_TIMING + REG_TM_OZ_MISS: oz_miss_clear = reg_wr_en;
      REGION_TIMING + REG_TM_ALIGNS: aligns_clear = reg_wr_en;
      REGION_TIMING + REG_TM_SKIPS: skips_clear = reg_wr_en;
      default: reg_wr_resp = RESP_DECERR;
    endcase
  end

  sae_control_counter #(
      .STEP_W(1)
  ) u_oz_miss (
      .clk      (file_clk),
      .rst_tmr_n(rst_tmr_n),
      .clear    (oz_miss_clear),
      .step     (events.orbit_zero_miss),
      .value    (oz_miss_count),
      .upset    (counter_upset[0])
  );

  sae_control_counter #(
      .STEP_W(1)
  ) u_aligns (
      .clk      (file_clk),
      .rst_tmr_n(rst_tmr_n),
      .clear    (aligns_clear),
      .step     (events.align),
      .value    (aligns_count),
      .upset    (counter_upset[1])
  );

  sae_control_counter #(
      .STEP_W(BX_W)
  ) u_skips (
      .clk      (file_clk),
      .rst_tmr_n(rst_tmr_n),
      .clear    (skips_clear),
      .step     (events.skip),
      .value    (skips_count),
      .upset    (counter_upset[2])
  );

  assign upset = |tmr_upset || |counter_upset || csr_upset;

  // Unused fields
  logic unused_csr;
  assign unused_csr = ^{reg_rd_en, reg_wr_data, reg_wr_strb};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_phase_range :
  assert property (@(posedge clk) disable iff (!rst_n) state.phase <= LAST_PHASE);
  a_bx_range :
  assert property (@(posedge clk) disable iff (!rst_n) state.bx <= LAST_BX);
  a_align_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
    align_req |-> align_phase <= LAST_PHASE && align_bx <= LAST_BX);
  a_stretch_only_after_period :
  assert property (@(posedge clk) disable iff (!rst_n) !state.run |-> $past(
      period_end
  ) || !$past(
      state.run
  ));
  a_short_has_target :
  assert property (@(posedge clk) disable iff (!rst_n)
    state.run && state.short_period |-> target.pending);
  a_short_after_period :
  assert property (@(posedge clk) disable iff (!rst_n) catch_up |-> period_end && !start);
  a_short_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
    state.run && state.short_period |-> state.phase >= SHORT_FIRST_PHASE);
  a_stretch_has_target :
  assert property (@(posedge clk) disable iff (!rst_n) !state.run |-> target.pending);
  a_run_after_stretch :
  assert property (@(posedge clk) disable iff (!rst_n) state.run && !$past(
      state.run
  ) |-> state.phase == '0);
  a_cutoff_single :
  assert property (@(posedge clk) disable iff (!rst_n) swap_cutoff |-> !swap.committed);
  a_cutoff_takes_commands :
  assert property (@(posedge clk) disable iff (!rst_n) swap_cutoff |=> !swap.armed || $past(
      swap_req
  ));
  a_go_commits :
  assert property (@(posedge clk) disable iff (!rst_n) swap_go |-> !swap_cutoff);
  a_pulse_resync :
  assert property (@(posedge clk) disable iff (!rst_n) resync |=> !resync);

  // Gate tree
  a_tree_file :
  assert property (@(posedge clk) disable iff (!rst_n)
    reg_rd_en || reg_wr_en || events.orbit_zero_miss || events.align || events.skip != '0 |-> file_en);
`endif

endmodule
