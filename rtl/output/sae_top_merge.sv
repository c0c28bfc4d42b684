// Merge node of the top-12 tree. Lists arrive one per cycle with their index
// at this level. An even list waits in the hold register for its odd partner,
// or is merged with an empty list when it is the last one. The merge keeps the
// larger of each opposite pair, which leaves the top WIDTH entries as a bitonic
// sequence, and a bitonic half-cleaner network sorts it, one level per stage.
module sae_top_merge #(
    parameter int unsigned ENTRY_W = 23,
    parameter int unsigned WIDTH   = 16,
    parameter int unsigned KEEP    = 12
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          en,
    input  logic                          in_valid,
    input  logic [      2:0]              in_index,
    input  logic                          in_last,
    input  logic [WIDTH-1:0][ENTRY_W-1:0] in_list,
    output logic                          out_valid,
    output logic [      2:0]              out_index,
    output logic                          out_last,
    output logic [WIDTH-1:0][ENTRY_W-1:0] out_list,
    output logic                          busy
);

  localparam int unsigned LEVELS = $clog2(WIDTH);
  localparam int unsigned STAGES = LEVELS + 1;

  typedef logic [WIDTH-1:0][ENTRY_W-1:0] list_t;

  list_t                   held;
  list_t                   upper;
  list_t                   lower;
  logic                    pair;

  logic  [  STAGES:0]      valid;
  logic  [  STAGES:0][2:0] index;
  logic  [  STAGES:0]      last;
  list_t [  STAGES:0]      list;
  list_t [STAGES-1:0]      stage_next;

  // Pairing
  assign pair  = in_valid && (in_index[0] || in_last);
  assign upper = in_index[0] ? held : in_list;
  assign lower = in_index[0] ? in_list : '0;

  sae_gated_reg #(
      .T        (list_t),
      .HAS_RESET(1'b0)
  ) u_held (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (en && in_valid && !in_index[0]),
      .d    (in_list),
      .q    (held)
  );

  assign valid[0] = pair;
  assign index[0] = in_index >> 1;
  assign last[0]  = in_last;

  always_comb begin
    for (int p = 0; p < WIDTH; p++) begin
      list[0][p] = upper[p] > lower[WIDTH-1-p] ? upper[p] : lower[WIDTH-1-p];
    end
  end

  // Half-cleaner levels, distance WIDTH/2 down to 1
  always_comb begin
    stage_next[0] = list[0];
    for (int l = 0; l < LEVELS; l++) begin
      automatic int distance = WIDTH >> (l + 1);
      for (int p = 0; p < WIDTH; p++) begin
        automatic int q = p ^ distance;
        automatic logic [ENTRY_W-1:0] mine = list[l+1][p];
        automatic logic [ENTRY_W-1:0] theirs = list[l+1][q];
        if (q > p) stage_next[l+1][p] = mine > theirs ? mine : theirs;
        else stage_next[l+1][p] = mine > theirs ? theirs : mine;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid[STAGES:1] <= '0;
    end else if (en) begin
      valid[STAGES:1] <= valid[STAGES-1:0];
    end
  end

  // Stage registers, each clocked only when its stage takes a list, because
  // the lower tree levels hold a list in only a few cycles of a crossing
  typedef struct packed {
    logic [2:0] index;
    logic       last;
    list_t      list;
  } stage_t;

  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    stage_t stage_q;

    sae_gated_reg #(
        .T        (stage_t),
        .HAS_RESET(1'b0)
    ) u_stage (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (en && valid[s]),
        .d    ('{index: index[s], last: last[s], list: stage_next[s]}),
        .q    (stage_q)
    );

    assign index[s+1] = stage_q.index;
    assign last[s+1]  = stage_q.last;
    assign list[s+1]  = stage_q.list;
  end

  assign out_valid = valid[STAGES];
  assign out_index = index[STAGES];
  assign out_last = last[STAGES];

  // Pipeline occupied. The hold register is left out because it loads only on
  // a valid input, which the parent already counts as activity.
  assign busy = |valid[STAGES:1];

  // Entries past KEEP are dropped, so the next node sees empties there
  always_comb begin
    out_list = list[STAGES];
    for (int p = KEEP; p < WIDTH; p++) out_list[p] = '0;
  end

`ifndef SYNTHESIS
  initial begin
    assert (WIDTH == (1 << LEVELS) && KEEP <= WIDTH)
    else $fatal(1, "merge width %0d keep %0d", WIDTH, KEEP);
  end
`endif

endmodule
