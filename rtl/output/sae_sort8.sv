// Pipelined sort of eight entries, largest first, one comparator level per stage
module sae_sort8 #(
    parameter int unsigned ENTRY_W = 23
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    en,
    input  logic                    in_valid,
    input  logic [2:0]              in_index,
    input  logic                    in_last,
    input  logic [7:0][ENTRY_W-1:0] in_list,
    output logic                    out_valid,
    output logic [2:0]              out_index,
    output logic                    out_last,
    output logic [7:0][ENTRY_W-1:0] out_list,
    output logic                    busy
);

  localparam int unsigned SIZE = 8;
  localparam int unsigned LEVELS = 6;

  // Batcher odd-even merge sort, as the partner of each position per level
  localparam int PARTNER[LEVELS][SIZE] = '{
      '{1, 0, 3, 2, 5, 4, 7, 6},
      '{2, 3, 0, 1, 6, 7, 4, 5},
      '{0, 2, 1, 3, 4, 6, 5, 7},
      '{4, 5, 6, 7, 0, 1, 2, 3},
      '{0, 1, 4, 5, 2, 3, 6, 7},
      '{0, 2, 1, 4, 3, 6, 5, 7}
  };

  typedef logic [SIZE-1:0][ENTRY_W-1:0] list_t;

  logic  [  LEVELS:0]      valid;
  logic  [  LEVELS:0][2:0] index;
  logic  [  LEVELS:0]      last;
  list_t [  LEVELS:0]      list;
  list_t [LEVELS-1:0]      exchanged;

  assign valid[0] = in_valid;
  assign index[0] = in_index;
  assign last[0]  = in_last;
  assign list[0]  = in_list;

  // Compare-exchange levels
  always_comb begin
    for (int l = 0; l < LEVELS; l++) begin
      for (int p = 0; p < SIZE; p++) begin
        automatic int q = PARTNER[l][p];
        automatic logic [ENTRY_W-1:0] mine = list[l][p];
        automatic logic [ENTRY_W-1:0] theirs = list[l][q];
        if (q == p) exchanged[l][p] = mine;
        else if (q > p) exchanged[l][p] = mine > theirs ? mine : theirs;
        else exchanged[l][p] = mine > theirs ? theirs : mine;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid[LEVELS:1] <= '0;
    end else if (en) begin
      valid[LEVELS:1] <= valid[LEVELS-1:0];
    end
  end

  // Stage registers, each clocked only when its level takes a list
  typedef struct packed {
    logic [2:0] index;
    logic       last;
    list_t      list;
  } stage_t;

  for (genvar l = 0; l < LEVELS; l++) begin : g_stage
    stage_t stage_q;

    sae_gated_reg #(
        .T        (stage_t),
        .HAS_RESET(1'b0)
    ) u_stage (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (en && valid[l]),
        .d    ('{index: index[l], last: last[l], list: exchanged[l]}),
        .q    (stage_q)
    );

    assign index[l+1] = stage_q.index;
    assign last[l+1]  = stage_q.last;
    assign list[l+1]  = stage_q.list;
  end

  assign out_valid = valid[LEVELS];
  assign out_index = index[LEVELS];
  assign out_last = last[LEVELS];
  assign out_list = list[LEVELS];

  // Pipeline occupied
  assign busy = |valid[LEVELS:1];

endmodule
