// Weight store types and word map
package sae_weight_pkg;

  import sae_pkg::*;

  localparam int unsigned SLICE_W = 6;
  localparam int unsigned WORD_W = 4;
  localparam int unsigned BWORD_W = 3;
  localparam int unsigned BANKS = 2;
  localparam int unsigned HALF_W = 32;
  localparam int unsigned COUNT_W = 32;
  localparam int unsigned INC_W = 7;  // up to 41 events per cycle
  localparam int unsigned SCRUB_W = 16;
  localparam int unsigned N_CLASSES = 4;
  localparam int unsigned BIAS_L2_FIRST = 4;  // bias words 4 and 5 serve layer two

  typedef logic [SLICE_W-1:0] slice_t;
  typedef logic [WORD_W-1:0] word_t;
  typedef logic [BWORD_W-1:0] bias_word_t;
  typedef logic [HALF_W-1:0] half_t;

  // Read classes of the array, each with its own bank register
  typedef enum logic [1:0] {
    CLASS_L1_WEIGHT = 2'd0,
    CLASS_L2_WEIGHT = 2'd1,
    CLASS_L1_BIAS   = 2'd2,
    CLASS_L2_BIAS   = 2'd3
  } sae_class_e;

  typedef struct packed {
    logic   bank;
    slice_t slice;
    word_t  word;
  } sae_word_addr_t;

  // Banks and words of the weight and bias reads of one array cycle
  typedef struct packed {
    logic       wt_bank;
    logic       bias_bank;
    word_t      wt_word;
    bias_word_t bias_word;
  } sae_read_place_t;

  // Bank word region decode (low 16 address bits)
  localparam int unsigned BANK_SEL_LSB = 13;
  localparam int unsigned SLICE_LSB = 7;
  localparam int unsigned WORD_LSB = 3;
  localparam int unsigned HALF_BIT = 2;
  localparam logic [2:0] BANK0_PREFIX = 3'b100;
  localparam logic [2:0] BANK1_PREFIX = 3'b101;
  localparam logic [5:0] CONTROL_PREFIX = 6'b001000;
  localparam int unsigned CONTROL_LSB = 10;

  // Shared write buses of a bank reach its slices in branches of eight, and the
  // read word buses in pairs
  localparam int unsigned BRANCH_SLICES = 8;
  localparam int unsigned BRANCHES = SLICES / BRANCH_SLICES;
  localparam int unsigned READ_BRANCH_SLICES = 2;
  localparam int unsigned READ_BRANCHES = SLICES / READ_BRANCH_SLICES;

  function automatic int unsigned slice_words(int unsigned slice);
    return (slice < WT_SLICES) ? WT_WORDS : BIAS_WORDS;
  endfunction

  // Words that the build uses; every other word answers DECERR
  function automatic logic word_mapped(int unsigned channels, int unsigned latent, slice_t slice,
                                       word_t word);
    int unsigned group;
    int unsigned lane;
    logic        mapped;
    mapped = 1'b0;
    if (int'(slice) < WT_SLICES) begin
      group = int'(slice) % GROUPS;
      if (int'(word) < channels / 8) mapped = 1'b1;
      if (int'(word) >= L2_FIRST_WORD && int'(word) < WT_WORDS && 8 * (group % 2) < latent)
        mapped = 1'b1;
    end else if (int'(slice) < SLICES) begin
      lane = int'(slice) - WT_SLICES;
      if (int'(word) < BIAS_L2_FIRST) mapped = 1'b1;
      if (int'(word) >= BIAS_L2_FIRST && int'(word) < BIAS_WORDS &&
          8 * (int'(word) - BIAS_L2_FIRST) + lane < latent)
        mapped = 1'b1;
    end
    return mapped;
  endfunction

  // Slices whose word is mapped, for forced reads of a whole row of words
  function automatic logic [WT_SLICES-1:0] wt_mapped_mask(int unsigned channels,
                                                          int unsigned latent, word_t word);
    logic [WT_SLICES-1:0] mask;
    for (int s = 0; s < WT_SLICES; s++) begin
      mask[s] = word_mapped(channels, latent, slice_t'(s), word);
    end
    return mask;
  endfunction

  function automatic logic [BIAS_SLICES-1:0] bias_mapped_mask(int unsigned latent, word_t word);
    logic [BIAS_SLICES-1:0] mask;
    for (int l = 0; l < BIAS_SLICES; l++) begin
      mask[l] = word_mapped(0, latent, slice_t'(WT_SLICES + l), word);
    end
    return mask;
  endfunction

  // Requests into the maintenance pipeline
  typedef enum logic [1:0] {
    OP_SCRUB = 2'd0,
    OP_READ  = 2'd1,
    OP_WRITE = 2'd2
  } sae_op_e;

  typedef struct packed {
    sae_op_e        op;
    logic [1:0]     entry;  // queue entry of a slow-control request
    sae_word_addr_t addr;
    logic           half;
    half_t          data;
    logic [3:0]     strb;
  } sae_maint_req_t;

endpackage
