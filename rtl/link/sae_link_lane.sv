// Receiver of one input lane. We count word positions against a candidate
// header position, check the pattern, the CRC and the BX sequence of every
// frame, and keep the lane's word lock. Energy words of a locked frame that
// fell inside the window leave three cycles after they arrived, tagged with
// the deskew slot chosen at the header, and a good frame ends in a commit beat.
module sae_link_lane
  import sae_pkg::*;
#(
    parameter sae_cfg_t CFG = SAE_CFG_DEFAULT
) (
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] rst_tmr_n,

    input logic [15:0] lane_data,
    input logic        lane_valid,
    input bx_t         word_bx,
    input seq_t        word_seq,
    input logic        link_reset,
    input logic [ 3:0] lock_good,
    input logic [ 3:0] lock_bad,

    output sae_lane_beat_t lane_beat,
    output logic           locked,

    output logic frame_done,
    output logic frame_intact,
    output logic frame_locked,
    output bx_t  frame_bx,

    output logic crc_error,
    output logic lock_lost,
    output logic align_error,

    output logic upset
);

  localparam int unsigned POS_W = 4;
  localparam int unsigned RUN_W = 4;
  localparam int unsigned LEAD_W = BX_W + 1;
  localparam int unsigned HDR_POS = 0;
  localparam int unsigned FIRST_POS = 1;
  localparam int unsigned CRC_POS = LANE_WORDS - 1;
  localparam bx_t BX_LAST = bx_t'(CFG.orbit_len - 1);

  typedef logic [POS_W-1:0] pos_t;

  // Frame being received, from its header on
  typedef struct packed {
    logic pattern_ok;
    logic lost;
    bx_t  bx;
    bx_t  cross_bx;
    seq_t cross_seq;
    logic locked;
    logic accept;
    seq_t slot;
  } frame_t;

  // Word in stage B
  typedef struct packed {
    logic       done;
    logic       pattern_ok;
    logic       crc_bad;
    logic       energy;
    logic [2:0] word;
  } stage_t;

  typedef struct packed {
    logic             locked;
    logic             fresh;
    logic [RUN_W-1:0] run;
    bx_t              prev_bx;
  } lock_t;

  typedef struct packed {
    logic       energy_valid;
    logic [2:0] word;
    seq_t       slot;
    logic       commit;
    bx_t        bx;
  } beat_ctrl_t;

  localparam lock_t LOCK_RESET = '{locked: 1'b0, fresh: 1'b1, run: '0, prev_bx: '0};

  logic       [      15:0] a_data;
  logic                    a_valid;
  logic                    a_live;
  pos_t                    a_pos;
  pos_t                    a_pos_next;
  logic       [      15:0] crc_acc;
  frame_t                  frame;
  frame_t                  frame_next;
  stage_t                  b_stage;
  stage_t                  b_stage_next;
  logic       [      15:0] b_data;
  lock_t                   lock;
  lock_t                   lock_next;
  beat_ctrl_t              beat_ctrl;
  beat_ctrl_t              beat_ctrl_next;
  energy_t                 beat_energy;
  logic                    shift;
  logic                    frame_we;
  logic                    beat_we;

  logic       [LEAD_W-1:0] lead_raw;
  logic       [LEAD_W-1:0] lead;
  logic                    in_window;
  logic                    crc_match;
  bx_t                     bx_expected;
  logic                    seq_ok;
  logic                    intact;
  logic                    good;
  logic       [   RUN_W:0] run_inc;
  logic       [   RUN_W:0] good_needed;
  logic       [   RUN_W:0] bad_needed;

  logic                    reset_lock;
  logic       [       6:0] tmr_upset;

  // Input register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_data  <= '0;
      a_valid <= 1'b0;
    end else begin
      a_data  <= lane_data;
      a_valid <= lane_valid;
    end
  end

  // Stage A holds no word in the first cycle after reset
  sae_tmr_reg #(
      .T    (logic),
      .RESET(1'b0)
  ) u_live (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (!a_live),
      .d        (1'b1),
      .q        (a_live),
      .upset    (tmr_upset[0])
  );

  // Word position
  always_comb begin
    if (shift || a_pos == pos_t'(CRC_POS)) a_pos_next = pos_t'(HDR_POS);
    else a_pos_next = a_pos + 1'b1;
  end

  sae_tmr_reg #(
      .T    (pos_t),
      .RESET(pos_t'(CRC_POS)),
      .GATED(1'b0)
  ) u_pos (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (1'b1),
      .d        (a_pos_next),
      .q        (a_pos),
      .upset    (tmr_upset[1])
  );

  // CRC, one word per cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_acc <= CRC_INIT;
    end else if (a_pos == pos_t'(HDR_POS)) begin
      crc_acc <= crc16_word(CRC_INIT, a_data);
    end else if (a_pos != pos_t'(CRC_POS)) begin
      crc_acc <= crc16_word(crc_acc, a_data);
    end
  end

  assign crc_match = crc_acc == a_data;

  // Window and slot
  assign lead_raw  = {1'b0, frame.bx} - {1'b0, frame.cross_bx};
  assign lead      = lead_raw[LEAD_W-1] ? lead_raw + LEAD_W'(CFG.orbit_len) : lead_raw;
  assign in_window = lead <= LEAD_W'(WINDOW);

  // Frame attributes
  always_comb begin
    frame_next = frame;

    if (a_pos == pos_t'(HDR_POS)) begin
      frame_next.pattern_ok = a_data[15:12] == LANE_PATTERN;
      frame_next.lost       = !a_valid;
      frame_next.bx         = a_data[BX_W-1:0];
      frame_next.cross_bx   = word_bx;
      frame_next.cross_seq  = word_seq;
      frame_next.locked     = 1'b0;
      frame_next.accept     = 1'b0;
      frame_next.slot       = '0;
    end else begin
      frame_next.lost = frame.lost || !a_valid;
    end

    if (a_pos == pos_t'(FIRST_POS)) begin
      frame_next.locked = lock.locked;
      frame_next.accept = in_window;
      frame_next.slot   = frame.cross_seq + seq_t'(lead);
    end

    // A link-reset drops the frame in flight
    if (reset_lock) frame_next.locked = 1'b0;
  end

  // Load only when a field can change
  assign frame_we = a_pos == pos_t'(HDR_POS) || a_pos == pos_t'(FIRST_POS) ||
                    (!a_valid && !frame.lost) || reset_lock;

  sae_tmr_reg #(
      .T    (frame_t),
      .RESET('0)
  ) u_frame (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (frame_we),
      .d        (frame_next),
      .q        (frame),
      .upset    (tmr_upset[2])
  );

  // Stage B
  always_comb begin
    b_stage_next            = '0;
    b_stage_next.done       = a_live && a_pos == pos_t'(CRC_POS);
    b_stage_next.pattern_ok = frame.pattern_ok;
    b_stage_next.crc_bad    = !crc_match || frame.lost || !a_valid;
    b_stage_next.energy     = a_live && a_pos >= pos_t'(FIRST_POS) && a_pos < pos_t'(CRC_POS);
    b_stage_next.word       = 3'(a_pos - pos_t'(FIRST_POS));
  end

  sae_tmr_reg #(
      .T    (stage_t),
      .RESET('0),
      .GATED(1'b0)
  ) u_stage (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (1'b1),
      .d        (b_stage_next),
      .q        (b_stage),
      .upset    (tmr_upset[3])
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) b_data <= '0;
    else b_data <= a_data;
  end

  // Hazard: stage A and B hold words that came before the link-reset took
  // effect. We apply it one cycle late, so the frame whose CRC word came just
  // before the period start still gets its verdict and its commit, and the
  // lock state is in hunt for the CRC word that came at the period start.
  sae_tmr_reg #(
      .T    (logic),
      .RESET(1'b0)
  ) u_reset_lock (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (1'b1),
      .d        (link_reset),
      .q        (reset_lock),
      .upset    (tmr_upset[6])
  );

  // Verdict
  assign bx_expected = lock.prev_bx == BX_LAST ? '0 : lock.prev_bx + 1'b1;
  assign seq_ok      = frame.bx == bx_expected;
  assign intact      = b_stage.pattern_ok && !b_stage.crc_bad;
  assign good        = intact && (seq_ok || (!lock.locked && lock.fresh));

  // Word lock
  assign run_inc     = {1'b0, lock.run} + 1'b1;
  assign good_needed = lock_good == '0 ? (RUN_W + 1)'(1) : {1'b0, lock_good};
  assign bad_needed  = lock_bad == '0 ? (RUN_W + 1)'(1) : {1'b0, lock_bad};

  always_comb begin
    lock_next = lock;
    shift     = 1'b0;
    lock_lost = 1'b0;

    if (b_stage.done) begin
      lock_next.prev_bx = intact ? frame.bx : bx_expected;

      if (!lock.locked) begin
        if (good) begin
          lock_next.fresh = 1'b0;
          if (run_inc >= good_needed) begin
            lock_next.locked = 1'b1;
            lock_next.run    = '0;
          end else begin
            lock_next.run = run_inc[RUN_W-1:0];
          end
        end else begin
          // Move the candidate one word later
          shift           = 1'b1;
          lock_next.fresh = 1'b1;
          lock_next.run   = '0;
        end
      end else if (good) begin
        lock_next.run = '0;
      end else if (run_inc >= bad_needed) begin
        lock_next.locked = 1'b0;
        lock_next.fresh  = 1'b1;
        lock_next.run    = '0;
        lock_lost        = 1'b1;
      end else begin
        lock_next.run = run_inc[RUN_W-1:0];
      end
    end

    // Hunt from the words that arrive at the period start
    if (reset_lock) begin
      lock_next.locked = 1'b0;
      lock_next.fresh  = 1'b1;
      lock_next.run    = '0;
    end
  end

  sae_tmr_reg #(
      .T    (lock_t),
      .RESET(LOCK_RESET),
      .GATED(1'b0)
  ) u_lock (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (1'b1),
      .d        (lock_next),
      .q        (lock),
      .upset    (tmr_upset[4])
  );

  // Output beat
  always_comb begin
    beat_ctrl_next              = '0;
    beat_ctrl_next.energy_valid = b_stage.energy && frame.locked && frame.accept && !reset_lock;
    beat_ctrl_next.word         = b_stage.word;
    beat_ctrl_next.commit       = b_stage.done && intact && frame.locked && frame.accept;
    if (beat_ctrl_next.energy_valid || beat_ctrl_next.commit) begin
      beat_ctrl_next.slot = frame.slot;
      beat_ctrl_next.bx   = frame.bx;
    end
  end

  assign beat_we = beat_ctrl_next.energy_valid || beat_ctrl_next.commit ||
                   beat_ctrl.energy_valid || beat_ctrl.commit;

  sae_tmr_reg #(
      .T    (beat_ctrl_t),
      .RESET('0)
  ) u_beat (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (beat_we),
      .d        (beat_ctrl_next),
      .q        (beat_ctrl),
      .upset    (tmr_upset[5])
  );

  // Energy words only load when they are sent
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) beat_energy <= '0;
    else if (beat_ctrl_next.energy_valid) beat_energy <= b_data;
  end

  always_comb begin
    lane_beat              = '0;
    lane_beat.energy_valid = beat_ctrl.energy_valid;
    lane_beat.word         = beat_ctrl.word;
    lane_beat.energy       = beat_ctrl.energy_valid ? beat_energy : '0;
    lane_beat.slot         = beat_ctrl.slot;
    lane_beat.commit       = beat_ctrl.commit;
    lane_beat.bx           = beat_ctrl.bx;
  end

  // Status and events
  assign locked       = lock.locked && !reset_lock;
  assign frame_done   = b_stage.done;
  assign frame_intact = intact;
  assign frame_locked = frame.locked;
  assign frame_bx     = frame.bx;
  assign crc_error    = b_stage.done && frame.locked && b_stage.crc_bad;
  assign align_error  = b_stage.done && frame.locked && intact && !frame.accept;
  assign upset        = |tmr_upset;

`ifndef SYNTHESIS
  logic [3:0] since_commit;
  logic       previous_energy;
  logic [2:0] previous_word;
  seq_t       previous_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_energy <= 1'b0;
      previous_word   <= '0;
      previous_slot   <= '0;
    end else begin
      previous_energy <= lane_beat.energy_valid;
      previous_word   <= lane_beat.word;
      previous_slot   <= lane_beat.slot;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_commit <= '1;
    else if (lane_beat.commit) since_commit <= '0;
    else if (since_commit != '1) since_commit <= since_commit + 1'b1;
  end

  // At most one commit per frame, right after the frame's last energy beat
  a_commit_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    lane_beat.commit |-> since_commit >= 4'(CRC_POS));
  a_commit_after_energy :
  assert property (@(posedge clk) disable iff (!rst_n)
    lane_beat.commit |-> previous_energy && previous_slot == lane_beat.slot
                         && previous_word == 3'(LANE_CHANNELS - 1));

  // Beats only for frames inside the window
  a_slot_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_ctrl_next.energy_valid || beat_ctrl_next.commit |->
    lead <= LEAD_W'(WINDOW) && frame.slot == seq_t'(frame.cross_seq + seq_t'(lead)));
  a_pos_range :
  assert property (@(posedge clk) disable iff (!rst_n) a_pos <= pos_t'(CRC_POS));
`endif

endmodule
