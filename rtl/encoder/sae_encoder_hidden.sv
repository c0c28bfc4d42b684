// Layer-two hidden buffer. We keep two buffers, chosen by the low bit of the
// crossing seq, because across a stretched period the next crossing's hidden
// values arrive before the layer two that still needs the current ones. A zero
// value only clears its flag. Each layer-two half-row is read a cycle ahead,
// its zero flags go straight to the weight read and its values wait in a
// read register.
module sae_encoder_hidden
  import sae_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clk_en,

    input sae_q_beat_t hidden_beat,

    input  logic                       rd_en,
    input  logic                       rd_buffer,
    input  logic                       rd_cycle,
    output logic [ROWS-1:0]            next_low_nonzero,
    output logic [ROWS-1:0]            next_high_nonzero,
    output logic [ROWS-1:0][ACT_W-1:0] rd_low,
    output logic [ROWS-1:0][ACT_W-1:0] rd_high,
    output logic [ROWS-1:0]            rd_low_nonzero,
    output logic [ROWS-1:0]            rd_high_nonzero,
    output logic                       rd_ded
);

  localparam int unsigned BUFFERS = 2;
  localparam int unsigned BEATS = N_HIDDEN / 8;

  logic [BUFFERS-1:0][N_HIDDEN-1:0][ACT_W-1:0] value_q;
  logic [BUFFERS-1:0][N_HIDDEN-1:0]            nonzero_q;
  logic [BUFFERS-1:0]                          ded_q;

  logic                                        write;
  logic                                        write_buffer;

  assign write        = clk_en && hidden_beat.valid && hidden_beat.encode && !hidden_beat.layer2;
  assign write_buffer = hidden_beat.seq[0];

  // Write one beat of eight values
  for (genvar b = 0; b < BUFFERS; b++) begin : g_buffer
    for (genvar i = 0; i < BEATS; i++) begin : g_beat
      logic beat_write;
      logic beat_clk;

      assign beat_write = write && write_buffer == 1'(b) && hidden_beat.index == 2'(i);

      sae_clock_gate u_gate (
          .clk (clk),
          .en  (beat_write),
          .gclk(beat_clk)
      );

      for (genvar l = 0; l < 8; l++) begin : g_lane
        logic nonzero_keep_q;

        always_ff @(posedge beat_clk or negedge rst_n) begin
          if (!rst_n) nonzero_keep_q <= 1'b0;
          else if (beat_write) nonzero_keep_q <= |hidden_beat.value[l];
        end

        assign nonzero_q[b][8*i+l] = nonzero_keep_q;

        logic [ACT_W-1:0] keep_q;

        always_ff @(posedge beat_clk) begin
          if (beat_write && |hidden_beat.value[l]) keep_q <= hidden_beat.value[l];
        end

        assign value_q[b][8*i+l] = keep_q;
      end
    end

    // A weight flag raised in layer one stays with the crossing into layer two,
    // since only the latent beats reach the frame.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ded_q[b] <= 1'b0;
      end else if (write && write_buffer == 1'(b)) begin
        ded_q[b] <= hidden_beat.ded || (hidden_beat.first ? 1'b0 : ded_q[b]);
      end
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

    assign low_d[r] = rd_cycle ? value_q[rd_buffer][LOW1] : value_q[rd_buffer][LOW0];
    assign high_d[r] = rd_cycle ? value_q[rd_buffer][HIGH1] : value_q[rd_buffer][HIGH0];
    assign next_low_nonzero[r] = rd_cycle ? nonzero_q[rd_buffer][LOW1] : nonzero_q[rd_buffer][LOW0];
    assign next_high_nonzero[r] = rd_cycle ? nonzero_q[rd_buffer][HIGH1] : nonzero_q[rd_buffer][HIGH0];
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
      .d    ({next_low_nonzero, next_high_nonzero, ded_q[rd_buffer]}),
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

  // The buffer being read ahead is not written before its read
  a_read_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en && write |-> write_buffer != rd_buffer);
`endif

endmodule
