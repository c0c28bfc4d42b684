// One lane of the deskew buffer. Each word position has its own 8 x 16
// register file indexed by the slot number of the beat, and the slot's BX,
// partial sum and zero flags sit in flops beside them. The unit checks the
// captured slot of every lane at once and later reads the lane's energies out
// of the stream slot at the lane's turn. Once a frame is committed to a slot,
// later frames of its BX for that slot change nothing.
module sae_deskew_lane
  import sae_pkg::*;
(
    // The free clock samples only the assertions
    input  logic                                             clk,
    input  logic                                             unit_gclk,
    input  logic                                             rst_n,
    input  logic           [              2:0]               rst_tmr_n,
    input  logic                                             clk_en,
    input  sae_lane_beat_t                                   beat,
    input  logic                                             check_full,
    input  logic           [        SEQ_W-1:0]               check_slot,
    input  bx_t                                              check_bx,
    input  logic                                             drop_valid,
    input  logic           [        SEQ_W-1:0]               drop_slot,
    input  logic                                             clear,
    input  logic                                             clear_pending,
    input  logic           [ DESKEW_SLOTS-1:0]               closed,
    input  logic           [        SEQ_W-1:0]               read_slot,
    input  logic                                             read_turn,
    output logic                                             check_found,
    output logic           [       PSUM_W-1:0]               check_psum,
    output logic           [LANE_CHANNELS-1:0]               read_zero,
    output logic           [LANE_CHANNELS-1:0][ENERGY_W-1:0] read_data,
    output logic                                             upset
);

  typedef logic [SEQ_W-1:0] slot_t;
  typedef logic [PSUM_W-1:0] psum_t;
  typedef logic [DESKEW_SLOTS-1:0] slot_mask_t;

  // Words of a frame that can reach the buffer before a resync pulse while its
  // CRC word still comes at or after the period start of the resync
  localparam int unsigned HOLD_WORDS = LANE_CHANNELS - 5;
  typedef logic [HOLD_WORDS-1:0] hold_mask_t;
  typedef logic [$clog2(HOLD_WORDS)-1:0] hold_index_t;

  // Guard state of the frame in progress
  typedef struct packed {
    logic       cut;
    logic       mendable;
    hold_mask_t held;
  } cut_t;

  localparam cut_t CUT_IDLE = '{cut: 1'b0, mendable: 1'b1, held: '0};

  // Where the finished frame sum is found
  typedef enum logic [1:0] {
    DONE_ZERO,
    DONE_RUN,
    DONE_HELD
  } done_src_e;

  logic                                              write_en;
  logic                                              commit_en;
  logic                                              store_en;
  logic                                              commit_keep;
  logic                                              sum_en;
  logic                                              sum_clk;
  psum_t                                             sum_run;
  psum_t                                             sum_next;
  psum_t                                             sum_done;
  slot_mask_t                                        slot_valid;
  slot_mask_t                                        slot_valid_d;
  bx_t        [ DESKEW_SLOTS-1:0]                    slot_bx;
  psum_t      [ DESKEW_SLOTS-1:0]                    slot_psum;
  logic       [ DESKEW_SLOTS-1:0][LANE_CHANNELS-1:0] slot_zero;
  logic                                              stored_ok;
  logic                                              bypass_ok;
  logic       [LANE_CHANNELS-1:0]                    rd_en;
  logic                                              valid_upset;

  assign write_en  = beat.energy_valid && clk_en;
  assign commit_en = beat.commit && clk_en;

  // Slot taken. A word or commit for a slot that holds a committed frame of the
  // same BX is dropped, and so is every one for a closed slot. A commit reaches
  // the slot registers at the next edge, ahead of the first word of the lane's
  // next frame. The slot closes at its check or drop, which stops frames whose
  // CRC word comes later. Between a resync and its clear, every valid slot but
  // the one of the crossing still to be checked is about to be dropped, and
  // only that one counts.
  logic taken;
  logic stored_hit;
  logic check_hit;
  logic held_hit;
  hold_index_t hold_index;
  cut_t cut;
  cut_t cut_d;
  logic frame_cut;
  logic frame_cut_upset;

  assign stored_hit = slot_valid[beat.slot] && (slot_bx[beat.slot] == beat.bx);
  assign check_hit = (beat.slot == check_slot) && (beat.bx == check_bx);
  assign taken = (stored_hit && (!clear_pending || check_hit)) || closed[beat.slot];

  // A frame that lost a word to a taken slot never commits, so a slot never
  // holds a mix of two frames. The guard cannot see a resync before its pulse,
  // so the first words that only meet a committed frame of their BX are kept
  // aside, and the cut stays mendable. If the clear then drops that frame
  // before our commit, the held words go into the slot with the commit.
  assign held_hit = stored_hit && !clear_pending && !closed[beat.slot] &&
                    (beat.word < 3'(HOLD_WORDS));
  assign hold_index = hold_index_t'(beat.word);

  always_comb begin
    cut_d = cut;
    if (write_en) begin
      if (beat.word == '0) cut_d = CUT_IDLE;
      if (taken) begin
        cut_d.cut      = 1'b1;
        cut_d.mendable = cut_d.mendable && held_hit;
        if (held_hit) cut_d.held[hold_index] = 1'b1;
      end
    end
    if (clear && cut_d.mendable) cut_d.cut = 1'b0;
    if (commit_en) cut_d = CUT_IDLE;
  end

  sae_tmr_reg #(
      .T    (cut_t),
      .RESET(CUT_IDLE)
  ) u_cut (
      .clk      (unit_gclk),
      .rst_tmr_n(rst_tmr_n),
      .we       (write_en || commit_en || clear),
      .d        (cut_d),
      .q        (cut),
      .upset    (frame_cut_upset)
  );

  assign frame_cut = cut.cut;

  // Held words. Unlike the slot storage they take a reset, because they reach
  // the write data of the register files in every commit, held or not.
  logic                                hold_clk;
  logic [HOLD_WORDS-1:0][ENERGY_W-1:0] hold_energy;
  logic [HOLD_WORDS-1:0]               held_zero;

  sae_clock_gate u_hold_gate (
      .clk (unit_gclk),
      .en  (write_en && held_hit),
      .gclk(hold_clk)
  );

  always_ff @(posedge hold_clk or negedge rst_n) begin
    if (!rst_n) hold_energy <= '0;
    else hold_energy[hold_index] <= beat.energy;
  end

  for (genvar word = 0; word < HOLD_WORDS; word++) begin : g_held_zero
    assign held_zero[word] = hold_energy[word] == '0;
  end

  assign store_en    = write_en && !taken;
  assign commit_keep = commit_en && !taken && !frame_cut;

  // Partial sum, kept until the commit of its frame. Zero words clock no sum
  // register. A zero first word only sets run_zero, and at the last word we
  // note where the finished sum sits. It is copied into sum_done only when a
  // new frame is about to overwrite sum_run before the commit.
  logic      run_zero;
  done_src_e done_src;
  logic      word_zero;
  logic      first_word;
  logic      last_word;
  psum_t     sum_base;
  psum_t     sum_final;

  assign word_zero  = beat.energy == '0;
  assign first_word = beat.word == '0;
  assign last_word  = beat.word == 3'(LANE_CHANNELS - 1);
  assign sum_base   = (first_word || run_zero) ? '0 : sum_run;
  assign sum_next   = sum_base + psum_t'(beat.energy);
  assign sum_en     = write_en && !word_zero;

  sae_clock_gate u_sum_gate (
      .clk (unit_gclk),
      .en  (sum_en),
      .gclk(sum_clk)
  );

  always_ff @(posedge sum_clk) begin
    sum_run <= sum_next;
    if (done_src == DONE_RUN && !last_word) sum_done <= sum_run;
  end

  always_ff @(posedge unit_gclk or negedge rst_n) begin
    if (!rst_n) begin
      run_zero <= 1'b1;
      done_src <= DONE_ZERO;
    end else if (write_en) begin
      if (!word_zero) run_zero <= 1'b0;
      else if (first_word) run_zero <= 1'b1;

      if (last_word) done_src <= (word_zero && (first_word || run_zero)) ? DONE_ZERO : DONE_RUN;
      else if (!word_zero && done_src == DONE_RUN) done_src <= DONE_HELD;
    end
  end

  always_comb begin
    case (done_src)
      DONE_RUN:  sum_final = sum_run;
      DONE_HELD: sum_final = sum_done;
      default:   sum_final = '0;
    endcase
  end

  // Energies, one register file per word position
  for (genvar word = 0; word < LANE_CHANNELS; word++) begin : g_word
    logic                direct_write;
    logic                wr_en;
    logic [ENERGY_W-1:0] wr_data;

    assign direct_write = store_en && (beat.word == 3'(word)) && !word_zero;

    if (word < HOLD_WORDS) begin : g_held
      assign wr_en   = direct_write || (commit_keep && cut.held[word] && !held_zero[word]);
      assign wr_data = commit_en ? hold_energy[word] : beat.energy;
    end else begin : g_direct
      assign wr_en   = direct_write;
      assign wr_data = beat.energy;
    end

    sae_regfile #(
        .WORDS(DESKEW_SLOTS),
        .WIDTH(ENERGY_W)
    ) u_energy (
        .clk    (unit_gclk),
        .wr_en  (wr_en),
        .wr_addr(beat.slot),
        .wr_data(wr_data),
        .rd_en  (rd_en[word]),
        .rd_addr(read_slot),
        .rd_data(read_data[word])
    );
  end

  // Slot BX, partial sum and zero flags
  for (genvar slot = 0; slot < DESKEW_SLOTS; slot++) begin : g_slot
    logic                      slot_write;
    logic                      slot_commit;
    logic                      slot_clk;
    bx_t                       bx_q;
    psum_t                     psum_q;
    logic  [LANE_CHANNELS-1:0] zero_q;

    assign slot_write  = store_en && (beat.slot == slot_t'(slot));
    assign slot_commit = commit_keep && (beat.slot == slot_t'(slot));

    sae_clock_gate u_slot_gate (
        .clk (unit_gclk),
        .en  (slot_write || slot_commit),
        .gclk(slot_clk)
    );

    always_ff @(posedge slot_clk) begin
      if (slot_write) zero_q[beat.word] <= word_zero;
      if (slot_commit) begin
        bx_q   <= beat.bx;
        psum_q <= sum_final;
        for (int word = 0; word < HOLD_WORDS; word++) begin
          if (cut.held[word]) zero_q[word] <= held_zero[word];
        end
      end
    end

    assign slot_bx[slot]   = bx_q;
    assign slot_psum[slot] = psum_q;
    assign slot_zero[slot] = zero_q;
  end

  // Slot valid bits. A read clears its slot even when a commit to it arrives
  // in the same cycle, because that commit has been bypassed into the check.
  always_comb begin
    slot_valid_d = slot_valid;
    if (commit_keep) slot_valid_d[beat.slot] = 1'b1;
    if (check_full) slot_valid_d[check_slot] = 1'b0;
    if (drop_valid) slot_valid_d[drop_slot] = 1'b0;
    if (clear) slot_valid_d = '0;
  end

  sae_tmr_reg #(
      .T    (slot_mask_t),
      .RESET('0)
  ) u_slot_valid (
      .clk      (unit_gclk),
      .rst_tmr_n(rst_tmr_n),
      .we       (commit_keep || check_full || drop_valid || clear),
      .d        (slot_valid_d),
      .q        (slot_valid),
      .upset    (valid_upset)
  );

  assign upset = valid_upset || frame_cut_upset;

  // Slot check. A commit in the cycle of the check is bypassed into it. The
  // bypass leaves out the slot guard, to keep it off the path to check_found.
  // For the slot and BX of the check the guard can only be a stored frame,
  // which is taken first anyway.
  assign stored_ok = slot_valid[check_slot] && (slot_bx[check_slot] == check_bx);
  assign bypass_ok = commit_en && !frame_cut && check_hit;

  assign check_found = stored_ok || bypass_ok;
  assign check_psum = stored_ok ? slot_psum[check_slot] : sum_final;

  // Stream reads skip zero words
  assign read_zero = slot_zero[read_slot];

  for (genvar word = 0; word < LANE_CHANNELS; word++) begin : g_read
    assign rd_en[word] = read_turn && !read_zero[word] && clk_en;
  end

`ifndef SYNTHESIS
  // Each register file is read once per crossing, by the lane stream, and so
  // never more than once in a cycle. The stream of a full check starts in the
  // cycle after it, and the stream of an empty check reads no lane.
  logic        stream_start;
  int unsigned reads;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stream_start <= 1'b0;
    else stream_start <= check_full;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reads <= 0;
    else if (stream_start) reads <= 0;
    else if (|rd_en) reads <= reads + 1;
  end

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) |rd_en |-> reads == 0);
  a_read_turn :
  assert property (@(posedge clk) disable iff (!rst_n) |rd_en |-> read_turn && clk_en);
  a_beat_kind :
  assert property (@(posedge clk) disable iff (!rst_n) !(beat.energy_valid && beat.commit));
  a_one_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit_keep |-> !(slot_valid[beat.slot] && slot_bx[beat.slot] == beat.bx));

  // A slot found at a check holds a frame committed since the slot last opened
  logic [DESKEW_SLOTS-1:0] fresh;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh <= '0;
    end else begin
      for (int slot = 0; slot < DESKEW_SLOTS; slot++) begin
        if (closed[slot]) fresh[slot] <= 1'b0;
        else if (commit_keep && beat.slot == slot_t'(slot)) fresh[slot] <= 1'b1;
      end
    end
  end

  a_closed_commit :
  assert property (@(posedge clk) disable iff (!rst_n) commit_keep |-> !closed[beat.slot]);
  a_fresh_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
    check_full && stored_ok |-> fresh[check_slot]);
`endif

endmodule
