// Output formatter. Each full period books a frame in a triplicated table, due
// a fixed time after its last input word, and short periods that follow it are
// counted in the same booking. When a booking comes due we assemble the whole
// frame from the records held under its seq, shift it out n words per cycle and
// run the CRC over the same words, then send one two-cycle short frame per
// counted short period right behind it.
module sae_formatter
  import sae_pkg::*;
#(
    parameter sae_cfg_t CFG = SAE_CFG_DEFAULT
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic            [          2:0]       rst_tmr_n,
    input  sae_sched_t                            sched,
    input  sae_xing_info_t                        xing_info,
    input  sae_enc_result_t                       enc_result,
    input  sae_byp_result_t                       byp_result,
    output logic            [OUT_LANES-1:0][15:0] out_data,
    output logic            [OUT_LANES-1:0]       out_valid,
    output logic                                  out_sof,
    output logic                                  out_eof,
    output logic                                  trig_valid,
    output logic            [          1:0]       trig_bits,
    output logic            [     BX_W-1:0]       trig_bx,
    output logic                                  upset
);

  localparam int unsigned SLOTS = 1 << SEQ_W;
  localparam int unsigned FRAME_WORDS = OUT_LANES * PERIOD;
  localparam int unsigned LAST_CYCLE = PERIOD - 1;
  localparam int unsigned TIME_W = 7;
  localparam int unsigned PAYLOAD_WORD = 2;
  localparam int unsigned ZS_OVERHEAD = 8;  // header, count, map and CRC words
  localparam int unsigned ENC_SCORE = 10;  // encoder payload words
  localparam int unsigned ENC_TRIG = 11;
  localparam int unsigned ENC_SUM_LO = 12;
  localparam int unsigned ENC_SUM_HI = 13;
  localparam int unsigned LATENT_PAIRS = MAX_LATENT / 2;
  localparam int unsigned BYP_LO_WORDS = BYP_WORDS / 2;
  localparam int unsigned BYP_HI_WORDS = BYP_WORDS - BYP_LO_WORDS;
  localparam int unsigned SHORT_W = 4;
  localparam int unsigned SHORT_CYCLE = PERIOD - 2;  // a short frame runs cycles 8 and 9
  localparam bx_t LAST_BX = BX_W'(CFG.orbit_len - 1);

  // A booking falls due two cycles before the frame is assembled: one to read
  // the record buffers and one to assemble. The first feed cycle and the output
  // register account for the rest of the latency.
  localparam int unsigned BOOKING_LEAD = CFG.latency - PERIOD - 2;

  typedef logic [TIME_W-1:0] time_t;

  typedef logic [SHORT_W-1:0] short_count_t;

  typedef struct packed {
    logic         valid;
    time_t        due;
    short_count_t shorts;
    bx_t          short_bx;  // BX of the first short period
  } booking_t;
  typedef booking_t [SLOTS-1:0] booking_table_t;

  typedef struct packed {
    logic       info;
    logic       enc;
    logic       byp;
    sae_mode_e  mode;
    logic [2:0] n_out;
  } records_t;
  typedef records_t [SLOTS-1:0] records_table_t;

  typedef struct packed {
    logic         valid;
    seq_t         seq;
    records_t     records;
    logic         enc_late;  // the encoder result came in the read cycle
    short_count_t shorts;
    bx_t          short_bx;
  } assembly_t;

  typedef struct packed {
    logic         active;
    logic [3:0]   cycle;
    logic [2:0]   lanes;
    logic         short_frame;
    short_count_t shorts_left;
    bx_t          next_bx;
  } frame_ctl_t;

  typedef struct packed {
    logic [OUT_LANES-1:0] valid;
    logic                 sof;
    logic                 eof;
    logic                 trig;
  } marker_t;

  typedef struct packed {
    bx_t                  bx;
    logic [MAX_LANES-1:0] lane_err;
    logic                 realign;
    logic [EXP_W-1:0]     exponent;
    logic [SUM_W-1:0]     module_sum;
    logic                 saturated;
  } info_data_t;

  typedef struct packed {
    logic [MAX_LATENT-1:0][ACT_W-1:0] latent;
    logic [SCORE_W-1:0]               score;
    logic [1:0]                       trig;
    logic                             ded;
  } enc_data_t;

  typedef struct packed {
    logic [6:0]                 hits;
    logic [BYP_WORDS-1:0][15:0] payload;
  } byp_data_t;

  // Triplicated state
  time_t                                  now_q;
  booking_table_t                         booking_q;
  booking_table_t                         booking_d;
  records_table_t                         records_q;
  records_table_t                         records_d;
  assembly_t                              assembly_q;
  assembly_t                              assembly_d;
  frame_ctl_t                             frame_q;
  frame_ctl_t                             frame_d;
  marker_t                                marker_q;
  marker_t                                marker_d;
  logic           [            5:0]       tmr_upset;

  // Frame datapath
  logic           [FRAME_WORDS-1:0][15:0] frame_buf;
  logic           [FRAME_WORDS-1:0][15:0] frame_words;
  logic           [           15:0]       crc_q;
  logic           [            1:0]       trig_bits_q;
  bx_t                                    trig_bx_q;

  // Booking due now
  logic           [      SLOTS-1:0]       due_now;
  logic                                   read;
  seq_t                                   read_seq;

  always_comb begin
    due_now  = '0;
    read_seq = '0;
    for (int s = 0; s < SLOTS; s++) begin
      due_now[s] = booking_q[s].valid && booking_q[s].due == now_q;
      if (due_now[s]) read_seq = seq_t'(s);
    end
    read = |due_now;
  end

  // Record buffers, read when the booking falls due. A buffer without a record
  // for the crossing is left unread, so the encoder buffer rests in the bypass
  // modes and the bypass buffers in encoder mode.
  info_data_t info_read;
  enc_data_t  enc_read;
  byp_data_t  byp_read;
  logic       info_rd_en;
  logic       enc_rd_en;
  logic       byp_rd_en;

  assign info_rd_en = read && records_q[read_seq].info;
  assign enc_rd_en  = read && records_q[read_seq].enc;
  assign byp_rd_en  = read && records_q[read_seq].byp;

  sae_regfile #(
      .WORDS(SLOTS),
      .WIDTH($bits(info_data_t))
  ) u_info_buf (
      .clk(clk),
      .wr_en(xing_info.valid),
      .wr_addr(xing_info.tag.seq),
      .wr_data({
        xing_info.tag.bx,
        xing_info.tag.lane_err,
        xing_info.tag.realign,
        xing_info.exponent,
        xing_info.module_sum,
        xing_info.saturated
      }),
      .rd_en(info_rd_en),
      .rd_addr(read_seq),
      .rd_data(info_read)
  );

  sae_regfile #(
      .WORDS(SLOTS),
      .WIDTH($bits(enc_data_t))
  ) u_enc_buf (
      .clk    (clk),
      .wr_en  (enc_result.valid),
      .wr_addr(enc_result.seq),
      .wr_data({enc_result.latent, enc_result.score, enc_result.trig, enc_result.ded}),
      .rd_en  (enc_rd_en),
      .rd_addr(read_seq),
      .rd_data(enc_read)
  );

  // The bypass buffer is split in two to keep each register file under 4096 bits
  sae_regfile #(
      .WORDS(SLOTS),
      .WIDTH(7 + 16 * BYP_LO_WORDS)
  ) u_byp_buf_lo (
      .clk    (clk),
      .wr_en  (byp_result.valid),
      .wr_addr(byp_result.seq),
      .wr_data({byp_result.hits, byp_result.payload[BYP_LO_WORDS-1:0]}),
      .rd_en  (byp_rd_en),
      .rd_addr(read_seq),
      .rd_data({byp_read.hits, byp_read.payload[BYP_LO_WORDS-1:0]})
  );

  sae_regfile #(
      .WORDS(SLOTS),
      .WIDTH(16 * BYP_HI_WORDS)
  ) u_byp_buf_hi (
      .clk    (clk),
      .wr_en  (byp_result.valid),
      .wr_addr(byp_result.seq),
      .wr_data(byp_result.payload[BYP_WORDS-1:BYP_LO_WORDS]),
      .rd_en  (byp_rd_en),
      .rd_addr(read_seq),
      .rd_data(byp_read.payload[BYP_WORDS-1:BYP_LO_WORDS])
  );

  // Records of the crossing being assembled. A missing record reads as zero.
  logic             fire;
  records_t         records;
  info_data_t       info;
  enc_data_t        enc;
  byp_data_t        byp;
  logic       [2:0] lanes;

  assign fire    = assembly_q.valid;
  assign records = assembly_q.records;
  assign info    = records.info ? info_read : '0;

  // A missing or odd lane count falls back to two lanes, which is what a zero
  // n - 2 field in word 1 says anyway.
  always_comb begin
    case (records.n_out)
      3'd3:    lanes = 3'd3;
      3'd4:    lanes = 3'd4;
      default: lanes = 3'd2;
    endcase
  end

  // Encoder results may arrive as late as the read cycle or the assembly cycle,
  // which gives layer two room for the delay of a stretched or moved schedule.
  // We take them straight from the trigger then, and they never reach the
  // record table.
  enc_data_t enc_now;
  enc_data_t enc_late_q;
  logic      enc_at_read;
  logic      enc_at_fire;

  assign enc_now     = {enc_result.latent, enc_result.score, enc_result.trig, enc_result.ded};
  assign enc_at_read = read && enc_result.valid && enc_result.seq == read_seq;
  assign enc_at_fire = fire && enc_result.valid && enc_result.seq == assembly_q.seq;

  sae_gated_reg #(
      .T        (enc_data_t),
      .HAS_RESET(1'b0)
  ) u_late (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (enc_at_read),
      .d    (enc_now),
      .q    (enc_late_q)
  );

  always_comb begin
    enc = '0;
    if (records.mode == MODE_ENCODER) begin
      if (enc_at_fire) enc = enc_now;
      else if (assembly_q.enc_late) enc = enc_late_q;
      else if (records.enc) enc = enc_read;
    end
    for (int k = 0; k < MAX_LATENT; k++) begin
      if (k >= int'(CFG.n_latent)) enc.latent[k] = '0;
    end
  end

  assign byp = (records.byp && records.mode != MODE_ENCODER) ? byp_read : '0;

  // Frame assembly
  logic [6:0] zs_capacity;
  logic [6:0] payload_end;
  logic       truncated;

  assign zs_capacity = 7'(PERIOD * lanes - ZS_OVERHEAD);
  assign payload_end = 7'(PERIOD * lanes - 2);
  assign truncated   = records.mode == MODE_ZERO_SUP && byp.hits > zs_capacity;

  always_comb begin
    frame_words = '0;
    frame_words[0] = {FRAME_SYNC, info.bx};
    frame_words[1] = {
      info.lane_err,
      records.mode,
      2'(lanes - 3'd2),
      enc.ded,
      truncated,
      info.saturated,
      info.realign
    };

    if (records.mode == MODE_ENCODER) begin
      for (int k = 0; k < LATENT_PAIRS; k++) begin
        frame_words[PAYLOAD_WORD+k] = {enc.latent[2*k+1], enc.latent[2*k]};
      end
      frame_words[ENC_SCORE]  = enc.score[15:0];
      frame_words[ENC_TRIG]   = {enc.trig, info.exponent, 6'd0, enc.score[SCORE_W-1:16]};
      frame_words[ENC_SUM_LO] = info.module_sum[15:0];
      frame_words[ENC_SUM_HI] = 16'(info.module_sum[SUM_W-1:16]);
    end else begin
      for (int w = PAYLOAD_WORD; w < BYP_WORDS + PAYLOAD_WORD; w++) begin
        if (w <= int'(payload_end)) frame_words[w] = byp.payload[w-PAYLOAD_WORD];
      end
    end
  end

  // Short frame
  logic                         short_load;
  logic [FRAME_WORDS-1:0][15:0] short_words;

  always_comb begin
    short_words    = '0;
    short_words[0] = {FRAME_SYNC, frame_q.next_bx};
    short_words[1] = {8'h00, MODE_RESERVED, 2'(frame_q.lanes - 3'd2), 4'h0};
  end

  // Feed and CRC
  logic [OUT_LANES-1:0][15:0] feed_words;
  logic [          2:0]       crc_count;
  logic [         15:0]       crc_seed;
  logic [         15:0]       crc_next;
  logic                       first_cycle;
  logic                       final_cycle;

  assign feed_words  = frame_buf[OUT_LANES-1:0];
  assign first_cycle = frame_q.cycle == (frame_q.short_frame ? 4'(SHORT_CYCLE) : 4'd0);
  assign final_cycle = frame_q.cycle == 4'(LAST_CYCLE);
  assign short_load  = frame_q.active && final_cycle && frame_q.shorts_left != '0;
  assign crc_count   = final_cycle ? frame_q.lanes - 3'd1 : frame_q.lanes;
  assign crc_seed    = first_cycle ? CRC_INIT : crc_q;

  sae_crc16 #(
      .WORDS(OUT_LANES)
  ) u_crc16 (
      .crc_in (crc_seed),
      .data   (feed_words),
      .count  (crc_count),
      .crc_out(crc_next)
  );

  // Frame buffer
  // A row holds the words of one cycle of a four-lane frame. After the shift
  // of a cycle, the words from the end of the frame on are never sent, so a
  // row that lies wholly past that point keeps its clock off until the next
  // load.
  localparam int unsigned FRAME_ROWS = FRAME_WORDS / OUT_LANES;

  logic                         frame_load;
  logic [            5:0]       words_left;
  logic [ FRAME_ROWS-1:0]       row_load;
  logic [ FRAME_ROWS-1:0]       row_clk;
  logic [FRAME_WORDS-1:0][15:0] frame_next;

  assign frame_load = fire || short_load || frame_q.active;
  assign words_left = 6'(frame_q.lanes) * 6'(4'(LAST_CYCLE) - frame_q.cycle);

  always_comb begin
    frame_next = frame_buf;
    if (fire) begin
      frame_next = frame_words;
    end else if (short_load) begin
      frame_next = short_words;
    end else if (frame_q.active) begin
      case (frame_q.lanes)
        3'd3:    frame_next = frame_buf >> (3 * 16);
        3'd4:    frame_next = frame_buf >> (4 * 16);
        default: frame_next = frame_buf >> (2 * 16);
      endcase
    end
  end

  for (genvar r = 0; r < FRAME_ROWS; r++) begin : g_row
    logic [OUT_LANES-1:0][15:0] row_q;

    if (r == 0) begin : g_first
      assign row_load[r] = frame_load;
    end else begin : g_rest
      assign row_load[r] = fire || short_load || (frame_q.active && 6'(OUT_LANES * r) < words_left);
    end

    sae_clock_gate u_gate (
        .clk (clk),
        .en  (row_load[r]),
        .gclk(row_clk[r])
    );

    always_ff @(posedge row_clk[r]) begin
      row_q <= frame_next[OUT_LANES*r+:OUT_LANES];
    end

    assign frame_buf[OUT_LANES*r+:OUT_LANES] = row_q;
  end

  always_ff @(posedge row_clk[0]) begin
    if (fire) begin
      trig_bits_q <= enc.trig;
      trig_bx_q   <= info.bx;
    end else if (short_load) begin
      trig_bits_q <= '0;
      trig_bx_q   <= frame_q.next_bx;
    end

    if (frame_q.active) crc_q <= crc_next;
  end

  // Output lanes. The lanes clear on the cycle after a frame, so the gate also
  // stays open while any of them is still nonzero.
  logic lanes_load;
  logic lanes_clk;

  assign lanes_load = frame_q.active || (|{out_data, trig_bits, trig_bx});

  sae_clock_gate u_gate_lanes (
      .clk (clk),
      .en  (lanes_load),
      .gclk(lanes_clk)
  );

  always_ff @(posedge lanes_clk or negedge rst_n) begin
    if (!rst_n) begin
      out_data  <= '0;
      trig_bits <= '0;
      trig_bx   <= '0;
    end else begin
      for (int l = 0; l < OUT_LANES; l++) begin
        if (!frame_q.active || l >= int'(frame_q.lanes)) out_data[l] <= '0;
        else if (final_cycle && l == int'(frame_q.lanes) - 1) out_data[l] <= crc_next;
        else out_data[l] <= feed_words[l];
      end
      trig_bits <= (frame_q.active && first_cycle) ? trig_bits_q : '0;
      trig_bx   <= (frame_q.active && first_cycle) ? trig_bx_q : '0;
    end
  end

  // Control next state. Records that come after their frame's read are too late
  // and are dropped, so the clear wins over a same-cycle write.
  always_comb begin
    booking_d = booking_q;
    records_d = records_q;

    if (sched.last) begin
      booking_d[sched.seq] = '{
          valid: 1'b1,
          due: now_q + time_t'(BOOKING_LEAD),
          shorts: '0,
          short_bx: '0
      };
    end

    // During short periods seq still names the full period before them
    if (sched.short_end) begin
      booking_d[sched.seq].shorts = booking_q[sched.seq].shorts + 1'b1;
      if (booking_q[sched.seq].shorts == '0) booking_d[sched.seq].short_bx = sched.bx;
    end

    if (xing_info.valid) begin
      records_d[xing_info.tag.seq].info  = 1'b1;
      records_d[xing_info.tag.seq].mode  = xing_info.tag.mode;
      records_d[xing_info.tag.seq].n_out = xing_info.tag.n_out;
    end
    if (enc_result.valid && booking_q[enc_result.seq].valid && !enc_at_fire) begin
      records_d[enc_result.seq].enc = 1'b1;
    end
    if (byp_result.valid) records_d[byp_result.seq].byp = 1'b1;

    if (read) begin
      booking_d[read_seq] = '0;
      records_d[read_seq] = '0;
    end
  end

  always_comb begin
    assembly_d = '0;
    if (read) begin
      assembly_d.valid    = 1'b1;
      assembly_d.seq      = read_seq;
      assembly_d.records  = records_q[read_seq];
      assembly_d.enc_late = enc_at_read;
      assembly_d.shorts   = booking_q[read_seq].shorts;
      assembly_d.short_bx = booking_q[read_seq].short_bx;
      if (!records_q[read_seq].info) begin
        assembly_d.records.mode  = MODE_ENCODER;
        assembly_d.records.n_out = '0;
      end
    end
  end

  always_comb begin
    frame_d = frame_q;
    if (fire) begin
      frame_d = '{
          active: 1'b1,
          cycle: '0,
          lanes: lanes,
          short_frame: 1'b0,
          shorts_left: assembly_q.shorts,
          next_bx: assembly_q.short_bx
      };
    end else if (short_load) begin
      frame_d.cycle       = 4'(SHORT_CYCLE);
      frame_d.short_frame = 1'b1;
      frame_d.shorts_left = frame_q.shorts_left - 1'b1;
      frame_d.next_bx     = frame_q.next_bx == LAST_BX ? '0 : frame_q.next_bx + 1'b1;
    end else if (frame_q.active) begin
      frame_d.cycle = frame_q.cycle + 4'd1;
      if (final_cycle) frame_d.active = 1'b0;
    end
  end

  always_comb begin
    marker_d = '0;
    if (frame_q.active) begin
      for (int l = 0; l < OUT_LANES; l++) marker_d.valid[l] = l < int'(frame_q.lanes);
      marker_d.sof  = first_cycle;
      marker_d.eof  = final_cycle;
      marker_d.trig = first_cycle;
    end
  end

  // Triplicated registers. The formatter has no unit gate and runs on the
  // free clock. A frame leaves in every period of every mode, and six or seven
  // bookings wait at any time, so such a gate would never shut.
  sae_tmr_reg #(
      .T(time_t),
      .GATED(1'b0)
  ) u_now (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (1'b1),
      .d        (now_q + time_t'(1)),
      .q        (now_q),
      .upset    (tmr_upset[0])
  );

  sae_tmr_reg #(
      .T(booking_table_t)
  ) u_booking (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (booking_d != booking_q),
      .d        (booking_d),
      .q        (booking_q),
      .upset    (tmr_upset[1])
  );

  sae_tmr_reg #(
      .T(records_table_t)
  ) u_records (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (records_d != records_q),
      .d        (records_d),
      .q        (records_q),
      .upset    (tmr_upset[2])
  );

  sae_tmr_reg #(
      .T(assembly_t)
  ) u_assembly (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (assembly_d != assembly_q),
      .d        (assembly_d),
      .q        (assembly_q),
      .upset    (tmr_upset[3])
  );

  sae_tmr_reg #(
      .T(frame_ctl_t)
  ) u_frame (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (frame_d != frame_q),
      .d        (frame_d),
      .q        (frame_q),
      .upset    (tmr_upset[4])
  );

  sae_tmr_reg #(
      .T(marker_t)
  ) u_marker (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (marker_d != marker_q),
      .d        (marker_d),
      .q        (marker_q),
      .upset    (tmr_upset[5])
  );

  assign out_valid  = marker_q.valid;
  assign out_sof    = marker_q.sof;
  assign out_eof    = marker_q.eof;
  assign trig_valid = marker_q.trig;
  assign upset      = |tmr_upset;

  logic unused_inputs;
  assign unused_inputs = ^{sched.run, sched.phase, sched.realign, sched.orbit, sched.slot,
                           sched.short_period};

`ifndef SYNTHESIS
  initial begin
    assert (CFG.latency > PERIOD + 2 && BOOKING_LEAD < (1 << TIME_W))
    else $fatal(1, "latency %0d out of range", CFG.latency);
  end

  // A period never books over a frame still pending
  a_booking_free :
  assert property (@(posedge clk) disable iff (!rst_n) sched.last |-> !booking_q[sched.seq].valid);

  // One booking falls due at a time
  a_one_due :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(due_now));

  // Records come at most once per crossing
  a_info_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    xing_info.valid |-> !records_q[xing_info.tag.seq].info);
  a_enc_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    enc_result.valid |-> !records_q[enc_result.seq].enc);
  a_byp_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    byp_result.valid |-> !records_q[byp_result.seq].byp);

  // A frame starts only once the previous one and its short frames are done
  a_no_overlap :
  assert property (@(posedge clk) disable iff (!rst_n)
    fire |-> !frame_q.active || (final_cycle && frame_q.shorts_left == '0));

  // Short periods follow a booked full period, and the count never wraps
  a_short_booked :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched.short_end |-> booking_q[sched.seq].valid && booking_q[sched.seq].shorts != '1);

  // Markers follow the frame
  a_markers :
  assert property (@(posedge clk) disable iff (!rst_n) out_sof |-> out_valid[0] && trig_valid);
  a_idle_lanes :
  assert property (@(posedge clk) disable iff (!rst_n)
    !out_valid[OUT_LANES-1] |-> out_data[OUT_LANES-1] == '0);

  // Gated groups hold while their gate is shut, and lanes clear after a frame
  a_frame_held :
  assert property (@(posedge clk) disable iff (!rst_n) !frame_load |=> $stable(
      {frame_buf, crc_q, trig_bits_q, trig_bx_q}
  ));
  a_lanes_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    !frame_q.active |=> out_data == '0 && trig_bits == '0 && trig_bx == '0);
`endif

endmodule
