// Bias read-ahead of requantization. A bias read waits out the store's read
// latency in a triplicated request register, and its data then loads the word
// row that the read asked for. Each row keeps its words until the beats of the
// crossing have used them, and every lane takes its word from the rows that
// the beat entering the bias stage reads.
module sae_requant_readahead
  import sae_pkg::*;
#(
    parameter sae_cfg_t CFG = SAE_CFG_DEFAULT
) (
    // The free clock, pipe_en, beat_valid and beat_seq serve only the assertions
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic              [            2:0]             rst_tmr_n,
    input  logic                                            clk_en,
    input  logic                                            pipe_gclk,
    input  logic                                            pipe_en,
    input  sae_bias_rd_t                                    bias_rd,
    input  logic              [BIAS_SLICES-1:0][DATA_W-1:0] bias_data,
    input  logic                                            bias_ded,
    input  logic                                            beat_valid,
    input  logic                                            beat_layer2,
    input  logic                                            beat_index,
    input  seq_t                                            beat_seq,
    output sae_requant_word_t [ BEAT_LANES-1:0]             lane_word,
    output logic                                            word_ded,
    output logic                                            busy,
    output logic                                            upset
);

  localparam int unsigned LANES = BEAT_LANES;
  localparam int unsigned WORD_ROWS = BIAS_WORDS;
  localparam int unsigned L2_ROW = 4;

  typedef sae_requant_word_t [BIAS_SLICES-1:0] rq_row_t;
  typedef logic [WORD_ROWS-1:0] rq_rows_t;

  // Word rows that the beats of a layer and index read
  function automatic rq_rows_t rows_used(logic layer2, logic index);
    rq_rows_t rows;
    rows = '0;
    if (layer2) begin
      rows[L2_ROW]   = 1'b1;
      rows[L2_ROW+1] = CFG.n_latent > BIAS_SLICES;
    end else begin
      rows[2*index]   = 1'b1;
      rows[2*index+1] = 1'b1;
    end
    return rows;
  endfunction

  // Bias reads on their way from the store
  rq_rows_t [WT_RD_LAT:0] request;
  logic [WT_RD_LAT-1:0] request_upset;
  logic [WT_RD_LAT:0] request_valid;

  for (genvar d = 0; d <= WT_RD_LAT; d++) begin : g_request_valid
    assign request_valid[d] = request[d] != '0;
  end

  // Read delay
  // Only the row that a read fills has to wait for its data. The slices that
  // a layer-two read leaves out are loaded too, because no lane reads them.
  for (genvar w = 0; w < WORD_ROWS; w++) begin : g_request_row
    assign request[0][w] = bias_rd.en != '0 && int'(bias_rd.word) == w;
  end

  for (genvar d = 0; d < WT_RD_LAT; d++) begin : g_request
    sae_tmr_reg #(
        .T(rq_rows_t)
    ) u_request (
        .clk      (pipe_gclk),
        .rst_tmr_n(rst_tmr_n),
        .we       (request_valid[d] || request_valid[d+1]),
        .d        (request[d]),
        .q        (request[d+1]),
        .upset    (request_upset[d])
    );
  end

  // Read-ahead rows
  rq_rows_t row_en;
  rq_row_t  row_d;
  rq_row_t  row_q  [WORD_ROWS];

  assign row_en = clk_en ? request[WT_RD_LAT] : '0;

  for (genvar l = 0; l < BIAS_SLICES; l++) begin : g_row_slice
    sae_bias_word_t word;
    logic           unused_reserved;

    assign word = sae_bias_word_t'(bias_data[l]);
    assign row_d[l] = '{relu: word.relu, shift: word.shift, mult: word.mult, bias: word.bias};
    assign unused_reserved = ^word.reserved;
  end

  for (genvar w = 0; w < WORD_ROWS; w++) begin : g_row
    sae_gated_reg #(
        .T        (rq_row_t),
        .HAS_RESET(1'b0)
    ) u_row (
        .clk  (pipe_gclk),
        .rst_n(rst_n),
        .en   (row_en[w]),
        .d    (row_d),
        .q    (row_q[w])
    );
  end

  // Weight flags of the rows
  // A row's flag changes only as its data arrives, so the pending read keeps
  // the pipeline gate open for it.
  rq_rows_t row_ded_d;
  rq_rows_t row_ded_q;
  logic     row_ded_change;

  for (genvar w = 0; w < WORD_ROWS; w++) begin : g_row_ded
    assign row_ded_d[w] = row_en[w] ? bias_ded : row_ded_q[w];
  end

  assign row_ded_change = row_ded_d != row_ded_q;

  sae_gated_reg #(
      .T(rq_rows_t)
  ) u_row_ded (
      .clk  (pipe_gclk),
      .rst_n(rst_n),
      .en   (row_ded_change),
      .d    (row_ded_d),
      .q    (row_ded_q)
  );

  // Words of the beat entering the bias stage
  rq_rows_t beat_rows;

  assign beat_rows = rows_used(beat_layer2, beat_index);
  assign word_ded  = (row_ded_q & beat_rows) != '0;

  for (genvar l = 0; l < LANES; l++) begin : g_lane_word
    localparam int unsigned SLICE = l % BIAS_SLICES;
    localparam int unsigned HALF = l / BIAS_SLICES;

    sae_requant_word_t word;

    if (l < CFG.n_latent) begin : g_latent
      always_comb begin
        if (beat_layer2) word = row_q[L2_ROW+HALF][SLICE];
        else if (beat_index) word = row_q[2+HALF][SLICE];
        else word = row_q[HALF][SLICE];
      end
    end else begin : g_hidden
      assign word = beat_index ? row_q[2+HALF][SLICE] : row_q[HALF][SLICE];
    end

    assign lane_word[l] = word;
  end

  assign busy  = |request_valid;
  assign upset = |request_upset;

  logic unused_request;
  assign unused_request = ^{bias_rd.first, bias_rd.layer2, bias_rd.seq};

`ifndef SYNTHESIS
  // Crossing and layer of the words in each row
  // The crossings after the encoder clock comes on are not defined until one
  // has run through with the clock on, so the check waits for enough enabled
  // cycles to cover a crossing from its first bias read to its layer two.
  localparam int unsigned SETTLE = 4 * PERIOD;

  int unsigned enabled_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) enabled_cycles <= 0;
    else if (!clk_en) enabled_cycles <= 0;
    else if (enabled_cycles < SETTLE) enabled_cycles <= enabled_cycles + 1;
  end

  typedef struct packed {
    logic loaded;
    logic layer2;
    seq_t seq;
  } rq_owner_t;

  rq_owner_t [  WT_RD_LAT:0] owner_request;
  rq_owner_t [WORD_ROWS-1:0] owner;

  assign owner_request[0] = '{loaded: 1'b1, layer2: bias_rd.layer2, seq: bias_rd.seq};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_request[WT_RD_LAT:1] <= '0;
      owner <= '0;
    end else begin
      owner_request[WT_RD_LAT:1] <= owner_request[WT_RD_LAT-1:0];
      for (int w = 0; w < WORD_ROWS; w++) begin
        if (row_en[w]) owner[w] <= owner_request[WT_RD_LAT];
      end
    end
  end

  // A beat reads only words loaded for its own crossing and layer
  for (genvar w = 0; w < WORD_ROWS; w++) begin : g_owner_check
    a_own_words :
    assert property (@(posedge clk) disable iff (!rst_n)
      clk_en && enabled_cycles == SETTLE && beat_valid && beat_rows[w] |->
        owner[w].loaded && owner[w].seq == beat_seq && owner[w].layer2 == beat_layer2);
  end

  a_bias_ded :
  assert property (@(posedge clk) disable iff (!rst_n) bias_ded |-> request_valid[WT_RD_LAT]);

  for (genvar w = 0; w < WORD_ROWS; w++) begin : g_row_check
    a_tree_row :
    assert property (@(posedge clk) disable iff (!rst_n) row_en[w] |-> pipe_en);
  end
`endif

endmodule
