// Tags and counts of the array port. It turns the encoder's read requests
// into bank reads, forcing every mapped word of each 64th crossing and the
// words that slow-control captures wait for, and keeps the tags of each read
// for the two cycles to its write-back. The decoders and data registers sit
// in the slices, which return their error flags.
module sae_weight_port_ctrl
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
    output logic       [BANKS-1:0][SLICES-1:0] rd_en,
    output word_t                              rd_wt_word,
    output bias_word_t                         rd_bias_word,
    output logic       [BANKS-1:0][SLICES-1:0] wb_en,
    output word_t                              wb_wt_word,
    output bias_word_t                         wb_bias_word,

    // Slices, one cycle after their read
    output logic              read_wt_bank,
    output logic              read_bias_bank,
    output logic [SLICES-1:0] slice_read,
    output logic [SLICES-1:0] slice_used,
    output logic [SLICES-1:0] slice_repeat,
    input  logic [SLICES-1:0] wb_load,
    input  logic [SLICES-1:0] err_double,

    output logic wt_ded,
    output logic bias_ded,

    output logic [BANKS-1:0][INC_W-1:0] corr_inc,
    output logic [BANKS-1:0][INC_W-1:0] ded_inc,

    output logic busy,
    output logic upset
);

  localparam int unsigned REFRESH_W = 6;  // one crossing in 64

  // ---------------------------------------------------------------------------
  // Refresh
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [REFRESH_W-1:0]  count;
    seq_t                  seq;
    logic [N_CLASSES-1:0]  pending;    // classes yet to meet the refresh crossing
    logic [N_CLASSES-1:0]  active;
    logic [WT_WORDS-1:0]   wt_done;
    logic [BIAS_WORDS-1:0] bias_done;
  } refresh_t;

  refresh_t                 refresh;
  refresh_t                 refresh_next;
  logic                     refresh_we;
  logic                     read_tag_we;
  logic                     forced_we;
  logic                     result_tag_we;
  logic                     written_tag_we;
  logic                     corr_we;
  logic                     ded_we;
  logic     [N_CLASSES-1:0] class_first;
  seq_t     [N_CLASSES-1:0] class_seq;
  logic     [N_CLASSES-1:0] refresh_now;
  logic                     refresh_upset;
  logic                     wt_refresh;
  logic                     bias_refresh;
  logic                     wt_word_ok;
  logic                     bias_word_ok;

  assign wt_word_ok                   = int'(wt_rd.word) < WT_WORDS;
  assign bias_word_ok                 = int'(bias_rd.word) < BIAS_WORDS;

  assign class_first[CLASS_L1_WEIGHT] = array_on && wt_rd.first && !wt_rd.layer2;
  assign class_first[CLASS_L2_WEIGHT] = array_on && wt_rd.first && wt_rd.layer2;
  assign class_first[CLASS_L1_BIAS]   = array_on && bias_rd.first && !bias_rd.layer2;
  assign class_first[CLASS_L2_BIAS]   = array_on && bias_rd.first && bias_rd.layer2;
  assign class_seq[CLASS_L1_WEIGHT]   = wt_rd.seq;
  assign class_seq[CLASS_L2_WEIGHT]   = wt_rd.seq;
  assign class_seq[CLASS_L1_BIAS]     = bias_rd.seq;
  assign class_seq[CLASS_L2_BIAS]     = bias_rd.seq;

  // The later reads of a refresh crossing are found by its sequence number
  always_comb begin
    refresh_now  = refresh.active;
    refresh_next = refresh;
    for (int c = 0; c < N_CLASSES; c++) begin
      if (class_first[c]) begin
        if (c == int'(CLASS_L1_WEIGHT)) begin
          refresh_now[c] = refresh.count == '0;
        end else begin
          refresh_now[c] = refresh.pending[c] && (class_seq[c] == refresh.seq);
          if (refresh_now[c]) refresh_next.pending[c] = 1'b0;
        end
      end
    end
    refresh_next.active = refresh_now;

    // Each word of a refresh crossing is forced once, so that a word held on
    // the read port in idle cycles is not read again and again
    if (class_first[CLASS_L1_WEIGHT]) refresh_next.wt_done[L2_FIRST_WORD-1:0] = '0;
    if (class_first[CLASS_L2_WEIGHT]) refresh_next.wt_done[WT_WORDS-1:L2_FIRST_WORD] = '0;
    if (class_first[CLASS_L1_BIAS]) refresh_next.bias_done[BIAS_L2_FIRST-1:0] = '0;
    if (class_first[CLASS_L2_BIAS]) refresh_next.bias_done[BIAS_WORDS-1:BIAS_L2_FIRST] = '0;

    wt_refresh = array_on && wt_word_ok && !refresh_next.wt_done[wt_rd.word] &&
                 (wt_rd.layer2 ? refresh_now[CLASS_L2_WEIGHT] : refresh_now[CLASS_L1_WEIGHT]);
    bias_refresh = array_on && bias_word_ok && !refresh_next.bias_done[bias_rd.word] &&
                   (bias_rd.layer2 ? refresh_now[CLASS_L2_BIAS] : refresh_now[CLASS_L1_BIAS]);
    if (wt_refresh) refresh_next.wt_done[wt_rd.word] = 1'b1;
    if (bias_refresh) refresh_next.bias_done[bias_rd.word] = 1'b1;

    if (class_first[CLASS_L1_WEIGHT]) begin
      refresh_next.count = refresh.count + 1'b1;
      if (refresh.count == '0) begin
        refresh_next.seq     = wt_rd.seq;
        refresh_next.pending = ~N_CLASSES'(1 << CLASS_L1_WEIGHT);
      end
    end
  end

  sae_tmr_reg #(
      .T    (refresh_t),
      .RESET(refresh_t'(0))
  ) u_refresh (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (refresh_we),
      .d        (refresh_next),
      .q        (refresh),
      .upset    (refresh_upset)
  );

  // ---------------------------------------------------------------------------
  // Read stage
  // ---------------------------------------------------------------------------

  logic [  WT_SLICES-1:0] wt_force;
  logic [BIAS_SLICES-1:0] bias_force;
  logic [  WT_SLICES-1:0] wt_read;
  logic [BIAS_SLICES-1:0] bias_read;
  always_comb begin
    wt_force   = capture_wt;
    bias_force = capture_bias;
    if (wt_refresh) wt_force |= wt_mapped_mask(CFG.n_channels, CFG.n_latent, wt_rd.word);
    if (bias_refresh) bias_force |= bias_mapped_mask(CFG.n_latent, word_t'(bias_rd.word));
  end

  assign wt_read   = (array_on && wt_word_ok) ? (wt_rd.en | wt_force) : '0;
  assign bias_read = (array_on && bias_word_ok) ? (bias_rd.en | bias_force) : '0;

  for (genvar b = 0; b < BANKS; b++) begin : g_rd_en
    assign rd_en[b] = {(bias_bank == 1'(b)) ? bias_read : '0, (wt_bank == 1'(b)) ? wt_read : '0};
  end

  assign rd_wt_word   = wt_rd.word;
  assign rd_bias_word = bias_rd.word;

  // Tags of the reads, one cycle later. Forced reads are rare, so their mask
  // has a register of its own and the tag register only sees the reads that
  // operands asked for.
  typedef struct packed {
    logic              wt_active;    // any weight slice read
    logic              bias_active;
    logic [SLICES-1:0] used;         // the operand asked for it
    sae_read_place_t   place;
  } read_state_t;

  typedef struct packed {
    logic              active;
    logic [SLICES-1:0] read;
    logic [SLICES-1:0] used;
    sae_read_place_t   place;
  } read_tag_t;

  read_state_t              read_state;
  read_state_t              read_state_next;
  logic        [SLICES-1:0] forced;
  logic        [SLICES-1:0] forced_next;
  read_tag_t                read_tag;
  logic                     read_tag_upset;
  logic                     forced_upset;

  always_comb begin
    read_state_next             = read_state;
    read_state_next.wt_active   = wt_read != '0;
    read_state_next.bias_active = bias_read != '0;
    read_state_next.used        = {bias_read & bias_rd.en, wt_read & wt_rd.en};
    if (wt_read != '0) begin
      read_state_next.place.wt_bank = wt_bank;
      read_state_next.place.wt_word = wt_rd.word;
    end
    if (bias_read != '0) begin
      read_state_next.place.bias_bank = bias_bank;
      read_state_next.place.bias_word = bias_rd.word;
    end
  end

  assign forced_next = {bias_read & ~bias_rd.en, wt_read & ~wt_rd.en};

  sae_tmr_reg #(
      .T    (read_state_t),
      .RESET(read_state_t'(0))
  ) u_read_tag (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (read_tag_we),
      .d        (read_state_next),
      .q        (read_state),
      .upset    (read_tag_upset)
  );

  sae_tmr_reg #(
      .T    (logic [SLICES-1:0]),
      .RESET('0)
  ) u_forced (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (forced_we),
      .d        (forced_next),
      .q        (forced),
      .upset    (forced_upset)
  );

  assign read_tag = '{
          active: read_state.wt_active || read_state.bias_active,
          read: read_state.used | forced,
          used: read_state.used,
          place: read_state.place
      };

  // ---------------------------------------------------------------------------
  // Correct stage
  // ---------------------------------------------------------------------------

  // Tags to the slices
  assign read_wt_bank = read_tag.place.wt_bank;
  assign read_bias_bank = read_tag.place.bias_bank;
  assign slice_read = read_tag.read;
  assign slice_used = read_tag.used;

  // Write-back and counting tags. Their bank and word fields matter only next
  // to an error flag, so they are loaded only with one.
  typedef struct packed {
    logic [SLICES-1:0] single;
    logic [SLICES-1:0] uncorrectable;
    logic              wt_ded;
    logic              bias_ded;
    sae_read_place_t   place;
  } result_tag_t;

  result_tag_t              result_tag;
  result_tag_t              result_tag_next;
  logic                     result_tag_upset;

  // A word read again before its write-back landed shows the same error. Its
  // data is corrected as usual, but it is neither counted nor written twice.
  logic        [SLICES-1:0] repeat_read;

  typedef struct packed {
    logic [SLICES-1:0] single;
    sae_read_place_t   place;
  } written_tag_t;

  written_tag_t written_tag;
  written_tag_t written_tag_next;
  logic         written_tag_upset;

  // Slices whose word of an older tag is the word read now
  function automatic logic [SLICES-1:0] same_word(sae_read_place_t older, sae_read_place_t now);
    logic wt_same;
    logic bias_same;
    wt_same   = {older.wt_bank, older.wt_word} == {now.wt_bank, now.wt_word};
    bias_same = {older.bias_bank, older.bias_word} == {now.bias_bank, now.bias_word};
    return {{BIAS_SLICES{bias_same}}, {WT_SLICES{wt_same}}};
  endfunction

  logic [SLICES-1:0] result_same;
  logic [SLICES-1:0] written_same;

  assign result_same = same_word(result_tag.place, read_tag.place);
  assign written_same = same_word(written_tag.place, read_tag.place);
  assign repeat_read = (result_tag.single & result_same) | (written_tag.single & written_same);

  assign slice_repeat = repeat_read;

  assign written_tag_next = '{single: result_tag.single, place: result_tag.place};

  sae_tmr_reg #(
      .T    (written_tag_t),
      .RESET(written_tag_t'(0))
  ) u_written_tag (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (written_tag_we),
      .d        (written_tag_next),
      .q        (written_tag),
      .upset    (written_tag_upset)
  );

  always_comb begin
    result_tag_next.single = wb_load;
    result_tag_next.uncorrectable = read_tag.read & err_double;
    result_tag_next.wt_ded = |(read_tag.used[WT_SLICES-1:0] & err_double[WT_SLICES-1:0]);
    result_tag_next.bias_ded  = |(read_tag.used[SLICES-1:WT_SLICES] & err_double[SLICES-1:WT_SLICES]);
    result_tag_next.place = read_tag.place;
  end

  sae_tmr_reg #(
      .T    (result_tag_t),
      .RESET(result_tag_t'(0))
  ) u_result_tag (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (result_tag_we),
      .d        (result_tag_next),
      .q        (result_tag),
      .upset    (result_tag_upset)
  );

  assign wt_ded   = result_tag.wt_ded;
  assign bias_ded = result_tag.bias_ded;

  for (genvar b = 0; b < BANKS; b++) begin : g_wb_en
    assign wb_en[b] = {
      (result_tag.place.bias_bank == 1'(b)) ? result_tag.single[SLICES-1:WT_SLICES] : '0,
      (result_tag.place.wt_bank == 1'(b)) ? result_tag.single[WT_SLICES-1:0] : '0
    };
  end

  assign wb_wt_word   = result_tag.place.wt_word;
  assign wb_bias_word = result_tag.place.bias_word;

  // ---------------------------------------------------------------------------
  // Event counts
  // ---------------------------------------------------------------------------

  typedef logic [BANKS-1:0][INC_W-1:0] inc_t;

  inc_t corr_next;
  inc_t ded_next;
  logic corr_upset;
  logic ded_upset;

  always_comb begin
    logic [INC_W-1:0] wt_corr;
    logic [INC_W-1:0] bias_corr;
    logic [INC_W-1:0] wt_double;
    logic [INC_W-1:0] bias_double;
    wt_corr     = INC_W'($countones(result_tag.single[WT_SLICES-1:0]));
    bias_corr   = INC_W'($countones(result_tag.single[SLICES-1:WT_SLICES]));
    wt_double   = INC_W'($countones(result_tag.uncorrectable[WT_SLICES-1:0]));
    bias_double = INC_W'($countones(result_tag.uncorrectable[SLICES-1:WT_SLICES]));
    for (int b = 0; b < BANKS; b++) begin
      corr_next[b] = ((result_tag.place.wt_bank == 1'(b)) ? wt_corr : '0) +
                     ((result_tag.place.bias_bank == 1'(b)) ? bias_corr : '0);
      ded_next[b]  = ((result_tag.place.wt_bank == 1'(b)) ? wt_double : '0) +
                     ((result_tag.place.bias_bank == 1'(b)) ? bias_double : '0);
    end
  end

  sae_tmr_reg #(
      .T    (inc_t),
      .RESET(inc_t'(0))
  ) u_corr_inc (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (corr_we),
      .d        (corr_next),
      .q        (corr_inc),
      .upset    (corr_upset)
  );

  sae_tmr_reg #(
      .T    (inc_t),
      .RESET(inc_t'(0))
  ) u_ded_inc (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (ded_we),
      .d        (ded_next),
      .q        (ded_inc),
      .upset    (ded_upset)
  );

  // Register writes
  logic result_error;
  logic result_flags_new;
  logic result_place_new;
  logic written_place_new;

  assign result_error = result_tag_next.single != '0 || result_tag_next.uncorrectable != '0;
  assign result_flags_new = {
    result_tag_next.single,
    result_tag_next.uncorrectable,
    result_tag_next.wt_ded,
    result_tag_next.bias_ded
  } != {
    result_tag.single, result_tag.uncorrectable, result_tag.wt_ded, result_tag.bias_ded
  };
  assign result_place_new = result_tag_next.place != result_tag.place;
  assign written_place_new = written_tag_next.place != written_tag.place;

  assign refresh_we = refresh_next != refresh;
  assign read_tag_we = read_state_next != read_state;
  assign forced_we = forced_next != forced;
  assign result_tag_we = result_flags_new || (result_error && result_place_new);
  assign written_tag_we = written_tag_next.single != written_tag.single ||
                          (written_tag_next.single != '0 && written_place_new);
  assign corr_we = corr_next != corr_inc;
  assign ded_we = ded_next != ded_inc;

  // Work in flight. Reads issue only while array_on is high, and the root gate
  // sees that as array_en. After the last read the trail bits keep the result
  // and written stages clocked for two more cycles, which also covers the
  // event counts and the write-back codewords.
  typedef struct packed {
    logic result;
    logic written;
  } trail_t;

  trail_t trail;
  logic   trail_we;
  logic   trail_upset;

  assign trail_we = read_tag.active || trail != '0;

  sae_tmr_reg #(
      .T    (trail_t),
      .RESET(trail_t'(0))
  ) u_trail (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (trail_we),
      .d        ('{result: read_tag.active, written: trail.result}),
      .q        (trail),
      .upset    (trail_upset)
  );

  assign busy = read_tag.active || trail.result || trail.written;

  assign upset = refresh_upset || read_tag_upset || forced_upset || result_tag_upset ||
                 written_tag_upset || corr_upset || ded_upset || trail_upset;

`ifndef SYNTHESIS
  // Every register load of the port, which the store's gate checks take as well
  logic register_writes;

  assign register_writes = refresh_we || read_tag_we || forced_we || result_tag_we ||
                           written_tag_we || corr_we || ded_we || trail_we ||
                           read_tag.used != '0 || wb_load != '0;

  a_wb_single_bank :
  assert property (@(posedge clk) disable iff (!rst_n) (wb_en[0] & wb_en[1]) == '0);
  a_no_read_when_off :
  assert property (@(posedge clk) disable iff (!rst_n) !array_on |-> rd_en == '0);
  a_busy_covers_writes :
  assert property (@(posedge clk) disable iff (!rst_n) register_writes |-> busy || array_on);

  a_refresh_needs_array :
  assert property (@(posedge clk) disable iff (!rst_n) refresh_we |-> array_on);
`endif

endmodule
