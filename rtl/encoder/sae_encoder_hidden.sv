// Layer-two hidden buffer. A crossing's hidden values arrive in the period
// after its own and are read in cycles 8 and 9 of that same period, so one
// buffer serves every crossing. A zero value only clears its flag. Each
// layer-two half-row is read a cycle ahead, its zero flags go straight to the
// weight read and its values wait in a read register.
module sae_encoder_hidden
  import sae_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clk_en,

    input sae_q_beat_t hidden_beat,

    input  logic                       rd_en,
    input  logic                       rd_cycle,
    output logic [ROWS-1:0]            next_low_nonzero,
    output logic [ROWS-1:0]            next_high_nonzero,
    output logic [ROWS-1:0][ACT_W-1:0] rd_low,
    output logic [ROWS-1:0][ACT_W-1:0] rd_high,
    output logic [ROWS-1:0]            rd_low_nonzero,
    output logic [ROWS-1:0]            rd_high_nonzero,
    output logic                       rd_ded
);

  localparam int unsigned HALVES = N_HIDDEN / BEAT_LANES;

  logic [N_HIDDEN-1:0][ACT_W-1:0] value_q;
  logic [N_HIDDEN-1:0]            nonzero_q;
  logic                           ded_q;
  logic                           write;

  assign write = clk_en && hidden_beat.valid && hidden_beat.encode && !hidden_beat.layer2;

  logic unused_seq;

  assign unused_seq = ^hidden_beat.seq;

  // Write one beat of sixteen values
  // Beat 0 holds hidden 0 to 15, which layer two takes in its first cycle.
  for (genvar h = 0; h < HALVES; h++) begin : g_half
    logic half_write;
    logic half_clk;

    assign half_write = write && hidden_beat.index == 1'(h);

    sae_clock_gate u_gate (
        .clk (clk),
        .en  (half_write),
        .gclk(half_clk)
    );

    for (genvar l = 0; l < BEAT_LANES; l++) begin : g_lane
      logic nonzero_keep_q;

      always_ff @(posedge half_clk or negedge rst_n) begin
        if (!rst_n) nonzero_keep_q <= 1'b0;
        else if (half_write) nonzero_keep_q <= |hidden_beat.value[l];
      end

      assign nonzero_q[BEAT_LANES*h+l] = nonzero_keep_q;

      logic [ACT_W-1:0] keep_q;

      always_ff @(posedge half_clk) begin
        if (half_write && |hidden_beat.value[l]) keep_q <= hidden_beat.value[l];
      end

      assign value_q[BEAT_LANES*h+l] = keep_q;
    end
  end

  // A weight flag raised in layer one stays with the crossing into layer two,
  // since only the latent beat reaches the frame. The second read sees the
  // flags of both beats.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ded_q <= 1'b0;
    end else if (write) begin
      ded_q <= hidden_beat.ded || (hidden_beat.first ? 1'b0 : ded_q);
    end
  end

  // Half-rows of the next layer-two cycle
  logic [ROWS-1:0][ACT_W-1:0] low_d;
  logic [ROWS-1:0][ACT_W-1:0] high_d;

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    localparam int unsigned LOW0 = r;
    localparam int unsigned HIGH0 = r + 8;
    localparam int unsigned LOW1 = r + 16;
    localparam int unsigned HIGH1 = r + 24;

    assign low_d[r] = rd_cycle ? value_q[LOW1] : value_q[LOW0];
    assign high_d[r] = rd_cycle ? value_q[HIGH1] : value_q[HIGH0];
    assign next_low_nonzero[r] = rd_cycle ? nonzero_q[LOW1] : nonzero_q[LOW0];
    assign next_high_nonzero[r] = rd_cycle ? nonzero_q[HIGH1] : nonzero_q[HIGH0];
  end

  // Read register
  // The flags and the weight flag keep their reset, the values follow their
  // flags.
  logic [2*ROWS:0] flags_q;
  logic            read_clk;

  sae_gated_reg #(
      .T(logic [2*ROWS:0])
  ) u_read_flags (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (rd_en),
      .d    ({next_low_nonzero, next_high_nonzero, ded_q}),
      .q    (flags_q)
  );

  assign {rd_low_nonzero, rd_high_nonzero, rd_ded} = flags_q;

  sae_clock_gate u_read_gate (
      .clk (clk),
      .en  (rd_en && (|next_low_nonzero || |next_high_nonzero)),
      .gclk(read_clk)
  );

  for (genvar r = 0; r < ROWS; r++) begin : g_read
    always_ff @(posedge read_clk) begin
      if (rd_en && next_low_nonzero[r]) rd_low[r] <= low_d[r];
      if (rd_en && next_high_nonzero[r]) rd_high[r] <= high_d[r];
    end
  end

`ifndef SYNTHESIS
  a_hidden_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    write |-> hidden_beat.first == (hidden_beat.index == '0));

  // The half being read ahead is not written in the same cycle
  a_read_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_en && write |-> hidden_beat.index != rd_cycle);
`endif

endmodule
