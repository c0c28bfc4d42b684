// Sigtuna-AE top-level testbench


module tb_top
  import sae_tb_pkg::*;
#(
  parameter int unsigned CHANNELS = 64,
  parameter int unsigned LATENT   = 16
);

  timeunit 1ns;
  timeprecision 10ps;

  localparam int unsigned N_LANES = CHANNELS / 8;
  localparam int LATENCY = 62;
  // Full-period cycles from a swap cutoff to the release of the old bank
  localparam int SWAP_DRAIN = 43;
  // Cycles a unit of the old mode stays clocked after a MODE write takes effect
  localparam int CLOCK_DRAIN = LATENCY + 40;
  // Crossings until that drain is over, with room for the write's own response
  localparam int IDLE_DRAIN = (CLOCK_DRAIN + 9) / 10 + 1;
  localparam int AXI_TIMEOUT = 4000;
  localparam int FRAME_TIMEOUT = 60;

  // Clock, reset and DUT ports
  logic                     clk = 1'b0;
  logic                     rst_n = 1'b1;
  logic [N_LANES-1:0][15:0] lane_data;
  logic [N_LANES-1:0]       lane_valid;
  logic                     fc_valid;
  logic [1:0]               fc_cmd;
  logic                     s_axi_awvalid;
  logic                     s_axi_awready;
  logic [31:0]              s_axi_awaddr;
  logic [2:0]               s_axi_awprot = 3'b000;
  logic                     s_axi_wvalid;
  logic                     s_axi_wready;
  logic [31:0]              s_axi_wdata;
  logic [3:0]               s_axi_wstrb;
  logic                     s_axi_bvalid;
  logic                     s_axi_bready;
  logic [1:0]               s_axi_bresp;
  logic                     s_axi_arvalid;
  logic                     s_axi_arready;
  logic [31:0]              s_axi_araddr;
  logic [2:0]               s_axi_arprot = 3'b000;
  logic                     s_axi_rvalid;
  logic                     s_axi_rready;
  logic [31:0]              s_axi_rdata;
  logic [1:0]               s_axi_rresp;
  logic [3:0][15:0]         out_data;
  logic [3:0]               out_valid;
  logic                     out_sof;
  logic                     out_eof;
  logic                     trig_valid;
  logic [1:0]               trig_bits;
  logic [11:0]              trig_bx;

  always #1.25ns clk = ~clk;

  sae_top #(
    .CHANNELS(CHANNELS),
    .LATENT  (LATENT)
  ) u_dut (
    .clk          (clk),
    .rst_n        (rst_n),
    .lane_data    (lane_data),
    .lane_valid   (lane_valid),
    .fc_valid     (fc_valid),
    .fc_cmd       (fc_cmd),
    .s_axi_awvalid(s_axi_awvalid),
    .s_axi_awready(s_axi_awready),
    .s_axi_awaddr (s_axi_awaddr),
    .s_axi_awprot (s_axi_awprot),
    .s_axi_wvalid (s_axi_wvalid),
    .s_axi_wready (s_axi_wready),
    .s_axi_wdata  (s_axi_wdata),
    .s_axi_wstrb  (s_axi_wstrb),
    .s_axi_bvalid (s_axi_bvalid),
    .s_axi_bready (s_axi_bready),
    .s_axi_bresp  (s_axi_bresp),
    .s_axi_arvalid(s_axi_arvalid),
    .s_axi_arready(s_axi_arready),
    .s_axi_araddr (s_axi_araddr),
    .s_axi_arprot (s_axi_arprot),
    .s_axi_rvalid (s_axi_rvalid),
    .s_axi_rready (s_axi_rready),
    .s_axi_rdata  (s_axi_rdata),
    .s_axi_rresp  (s_axi_rresp),
    .out_data     (out_data),
    .out_valid    (out_valid),
    .out_sof      (out_sof),
    .out_eof      (out_eof),
    .trig_valid   (trig_valid),
    .trig_bits    (trig_bits),
    .trig_bx      (trig_bx)
  );

  // ---------------------------------------------------------------------------
  // Testbench state

  int  tick;          // clock count, never reset
  int  cycle;         // cycles since the internal reset released
  int  release_tick;  // tick of cycle 0
  bit  running;       // the design is out of reset
  int  edges_since_release;
  bit  releasing;
  sae_lanes lanes;

  // AXI master
  sae_axi_op aw_queue[$];
  sae_axi_op w_queue[$];
  sae_axi_op b_queue[$];
  sae_axi_op ar_queue[$];
  sae_axi_op r_queue[$];
  sae_axi_op outstanding[$];
  int unsigned completions;
  int  valid_percent = 60;
  int  ready_percent = 60;
  bit  rush;          // drive AW, W and AR at once and keep READY high
  bit  hold_b;        // BREADY low, whatever rush says
  bit  hold_r;        // RREADY low, whatever rush says
  bit  random_prot;   // a random AWPROT and ARPROT with every address
  logic [1:0]  b_hold_resp;
  logic [1:0]  r_hold_resp;
  logic [31:0] r_hold_data;
  bit  aw_fired;
  bit  w_fired;
  bit  ar_fired;
  bit  b_was_waiting;
  bit  r_was_waiting;

  // Pass cycles, worked out by the model from the handshakes
  import "DPI-C" function int sae_dpi_request(input int write, input int addr, input int data, input int strb,
                                              input int handshake, input int timed);
  import "DPI-C" function void sae_dpi_appear(input int write, input int seq, input int at);
  import "DPI-C" function void sae_dpi_settle(input int at);
  import "DPI-C" function int sae_dpi_outcome(input int write, input int seq, output int resp, output int data,
                                              output int mask, output int pass);
  import "DPI-C" function int sae_dpi_tracker_errors();
  int  b_seq[$];
  int  r_seq[$];
  sae_axi_op timed_ops[$];
  int  last_write_handshake;
  int  last_write_pass;
  int  last_read_pass;

  // Fast commands
  int  fc_queue[$];

  // Scoreboard
  bit  frame_ok;
  bit  in_expected_frame;
  int  expected_bx;
  int  last_sof_tick;
  int  last_sof_bx;
  int  last_eof_tick;
  bit  last_short;
  bit  in_short;
  bit  have_last_sof;
  int  frames_seen;
  int  last_frame_tick;
  bit  latency_armed;
  bit [7:0] reference_lanes;
  int  crc_tick[8][ORBIT_LEN];
  int  latency_checks;
  string first_mismatch;
  int  mismatch_cycles;
  bit  trace_axi;
  int  frame_cycle;
  logic [15:0] seen_words[40];
  logic [15:0] model_words[40];
  int  frame_lanes;
  int  frames_dumped;
  int  short_frames;
  // Encoder crossings read out in [undefined_from, undefined_to) have no defined payload
  int  undefined_from = -1;
  int  undefined_to = -1;
  bit  payload_free;
  int  payload_free_frames;
  // Frames that start in [change_from, change_to) follow a configuration write and are
  // counted apart, but compared in full like every other frame
  int  change_from = -1;
  int  change_to = -1;
  bit  change_frame;
  bit  change_trigger_differs;
  int  change_frames;
  int  change_differing_frames;

  `include "upset.svh"
  `include "gate_tree.svh"
  `include "upset_idle_units.svh"
  `include "op_frames.svh"

  // ---------------------------------------------------------------------------
  // Per-cycle drive and sample

  task automatic drive_cycle();
    logic [15:0] word;
    bit valid;
    int index;
    int unsigned bx;

    for (int l = 0; l < int'(N_LANES); l++) begin
      lanes.word(l, tick, word, valid, index, bx);
      lane_data[l] = word;
      lane_valid[l] = valid;
      if (index == 9) crc_tick[l][bx] = tick;
    end

    fc_valid = 1'b0;
    fc_cmd = 2'd0;
    if (running && fc_queue.size() > 0) begin
      fc_valid = 1'b1;
      fc_cmd = 2'(fc_queue.pop_front());
    end

    if (!running) begin
      aw_fired = 0;
      w_fired = 0;
      ar_fired = 0;
      s_axi_awvalid = 1'b0;
      s_axi_wvalid = 1'b0;
      s_axi_arvalid = 1'b0;
      s_axi_bready = 1'b0;
      s_axi_rready = 1'b0;
      return;
    end
    // VALID drops only after the edge that completed the handshake
    if (aw_fired) s_axi_awvalid = 1'b0;
    if (w_fired) s_axi_wvalid = 1'b0;
    if (ar_fired) s_axi_arvalid = 1'b0;
    aw_fired = 0;
    w_fired = 0;
    ar_fired = 0;
    if (!s_axi_awvalid && aw_queue.size() > 0 && (rush || $urandom_range(99, 0) < valid_percent)) begin
      s_axi_awvalid = 1'b1;
      s_axi_awaddr = aw_queue[0].addr;
      if (random_prot) s_axi_awprot = 3'($urandom);
    end
    if (!s_axi_wvalid && w_queue.size() > 0 && (rush || $urandom_range(99, 0) < valid_percent)) begin
      s_axi_wvalid = 1'b1;
      s_axi_wdata = w_queue[0].data;
      s_axi_wstrb = w_queue[0].strb;
    end
    if (!s_axi_arvalid && ar_queue.size() > 0 && (rush || $urandom_range(99, 0) < valid_percent)) begin
      s_axi_arvalid = 1'b1;
      s_axi_araddr = ar_queue[0].addr;
      if (random_prot) s_axi_arprot = 3'($urandom);
    end
    s_axi_bready = !hold_b && (rush || $urandom_range(99, 0) < ready_percent);
    s_axi_rready = !hold_r && (rush || $urandom_range(99, 0) < ready_percent);
  endtask

  function automatic void complete_write(sae_axi_op op, logic [1:0] resp);
    op.resp = resp;
    op.done = 1;
    op.answered = cycle;
    completions <= completions + 1;
    vectors_response(op);
    if (op.check) begin
      sae_checks::check(int'(resp) == op.exp_resp,
                        $sformatf("write %h data %h strb %h: resp %0d, model %0d (cycle %0d, pass %0d, last cutoff %0d)",
                                  op.addr, op.data, op.strb, resp, op.exp_resp, cycle, last_write_pass,
                                  sae_dpi_info(INFO_LAST_CUTOFF)));
    end
  endfunction

  function automatic void complete_read(sae_axi_op op, logic [1:0] resp, logic [31:0] data);
    op.resp = resp;
    op.rdata = data;
    op.done = 1;
    op.answered = cycle;
    completions <= completions + 1;
    vectors_response(op);
    if (op.check) begin
      sae_checks::check(int'(resp) == op.exp_resp &&
                        (resp != 2'b00 || ((data ^ op.exp_data) & op.exp_mask) == 0),
                        $sformatf("read %h: resp %0d data %h, model %0d %h mask %h", op.addr, resp,
                                  data, op.exp_resp, op.exp_data, op.exp_mask));
    end
  endfunction

  function automatic int request_timed(sae_axi_op op);
    foreach (timed_ops[i])
      if (timed_ops[i] == op) begin
        timed_ops.delete(i);
        return 1;
      end
    return 0;
  endfunction

  function automatic void write_accepted(sae_axi_op op);
    op.paired = cycle;
    b_queue.push_back(op);
    b_seq.push_back(sae_dpi_request(1, int'(op.addr), int'(op.data), int'(op.strb), cycle, request_timed(op)));
    last_write_handshake = cycle;
  endfunction

  task automatic sample_axi();
    int errors;

    // address and data handshakes
    if (s_axi_awvalid && s_axi_awready) begin
      sae_axi_op op = aw_queue.pop_front();
      op.aw_done = 1;
      op.accepted = cycle;
      if (op.w_done) write_accepted(op);
      aw_fired = 1;
    end
    if (s_axi_wvalid && s_axi_wready) begin
      sae_axi_op op = w_queue.pop_front();
      op.w_done = 1;
      if (op.aw_done) write_accepted(op);
      w_fired = 1;
    end
    if (trace_axi)
      $display("cycle %0d aw %0b%0b w %0b%0b b %0b%0b %0d ar %0b%0b %h r %0b%0b %0d %h", cycle, s_axi_awvalid,
               s_axi_awready, s_axi_wvalid, s_axi_wready, s_axi_bvalid, s_axi_bready, s_axi_bresp,
               s_axi_arvalid, s_axi_arready, s_axi_araddr, s_axi_rvalid, s_axi_rready, s_axi_rresp,
               s_axi_rdata);
    if (s_axi_arvalid && s_axi_arready) begin
      sae_axi_op op = ar_queue.pop_front();
      op.accepted = cycle;
      r_queue.push_back(op);
      r_seq.push_back(sae_dpi_request(0, int'(op.addr), 0, 0, cycle, request_timed(op)));
      ar_fired = 1;
    end

    // pass cycles up to the one before this
    if (s_axi_bvalid && b_queue.size() > 0 && !b_queue[0].seen) sae_dpi_appear(1, b_seq[0], cycle);
    if (s_axi_rvalid && r_queue.size() > 0 && !r_queue[0].seen) sae_dpi_appear(0, r_seq[0], cycle);
    sae_dpi_settle(cycle);
    errors = sae_dpi_tracker_errors();
    if (errors != 0) sae_checks::check(0, $sformatf("cycle %0d: %0d responses before their pass cycle", cycle, errors));

    // write responses
    if (s_axi_bvalid) begin
      if (b_queue.size() == 0) begin
        sae_checks::check(0, "BVALID without an outstanding write");
      end else begin
        sae_axi_op op = b_queue[0];
        if (!op.seen) begin
          int resp;
          int data;
          int mask;
          int taken = sae_dpi_outcome(1, b_seq[0], resp, data, mask, last_write_pass);
          op.seen = 1;
          op.pass = last_write_pass;
          if (taken < 0)
            sae_checks::check(0, $sformatf("write %h answered in cycle %0d before its pass cycle", op.addr, cycle));
          else if (taken > 0) op.exp_resp = resp;
          else op.exp_resp = sae_dpi_write(int'(op.addr), int'(op.data), int'(op.strb));
        end
        if (b_was_waiting) sae_checks::check(s_axi_bresp == b_hold_resp, "BRESP changed while BREADY low");
        b_hold_resp = s_axi_bresp;
        b_was_waiting = !s_axi_bready;
        if (s_axi_bready) begin
          void'(b_queue.pop_front());
          void'(b_seq.pop_front());
          complete_write(op, s_axi_bresp);
        end
      end
    end else begin
      if (b_was_waiting) sae_checks::check(0, "BVALID dropped before BREADY");
      b_was_waiting = 0;
    end

    // read responses
    if (s_axi_rvalid) begin
      if (r_queue.size() == 0) begin
        sae_checks::check(0, "RVALID without an outstanding read");
      end else begin
        sae_axi_op op = r_queue[0];
        if (!op.seen) begin
          int resp;
          int data;
          int mask;
          int taken = sae_dpi_outcome(0, r_seq[0], resp, data, mask, last_read_pass);
          op.seen = 1;
          op.pass = last_read_pass;
          if (taken < 0)
            sae_checks::check(0, $sformatf("read %h answered in cycle %0d before its pass cycle", op.addr, cycle));
          else if (taken == 0) resp = sae_dpi_read(int'(op.addr), data, mask);
          op.exp_resp = resp;
          op.exp_data = data;
          op.exp_mask = mask;
        end
        if (r_was_waiting)
          sae_checks::check(s_axi_rresp == r_hold_resp && s_axi_rdata == r_hold_data,
                            "RDATA or RRESP changed while RREADY low");
        r_hold_resp = s_axi_rresp;
        r_hold_data = s_axi_rdata;
        r_was_waiting = !s_axi_rready;
        if (s_axi_rready) begin
          void'(r_queue.pop_front());
          void'(r_seq.pop_front());
          complete_read(op, s_axi_rresp, s_axi_rdata);
        end
      end
    end else begin
      if (r_was_waiting) sae_checks::check(0, "RVALID dropped before RREADY");
      r_was_waiting = 0;
    end

    // watchdog
    while (outstanding.size() > 0 && outstanding[0].done) void'(outstanding.pop_front());
    if (outstanding.size() > 0 && cycle - outstanding[0].posted > AXI_TIMEOUT) begin
      sae_checks::check(0, $sformatf(
                        "AXI watchdog: %s %h posted in cycle %0d not answered, queues aw %0d w %0d b %0d ar %0d r %0d",
                        outstanding[0].write ? "write" : "read", outstanding[0].addr, outstanding[0].posted,
                        aw_queue.size(), w_queue.size(), b_queue.size(), ar_queue.size(), r_queue.size()));
      finish();
    end
  endtask

  task automatic sample_frames();
    int e_data[4];
    int e_valid;
    int e_sof;
    int e_eof;
    int e_trig_valid;
    int e_trig_bits;
    int e_trig_bx;
    int words[8];
    bit mismatch;
    bit trig_mismatch;

    for (int l = 0; l < 8; l++) words[l] = (l < int'(N_LANES)) ? int'(lane_data[l]) : 0;
    sae_dpi_cycle(words, int'(lane_valid), int'(fc_valid), int'(fc_cmd), e_data, e_valid, e_sof, e_eof,
                  e_trig_valid, e_trig_bits, e_trig_bx);

    // bit-exact ports against the model
    mismatch = out_valid != 4'(e_valid) || out_sof != e_sof[0] || out_eof != e_eof[0];
    if (e_sof != 0) begin
      in_expected_frame = 1;
      frame_ok = 1;
      frame_cycle = 0;
      frame_lanes = $countones(e_valid);
      expected_bx = e_trig_bx;
      first_mismatch = "";
      upset_frame_excused = 0;
      payload_free = e_data[1][7:6] == 2'd0 && cycle - (LATENCY - 14) >= undefined_from && cycle - (LATENCY - 14) < undefined_to;
      if (payload_free) payload_free_frames++;
      change_frame = e_data[1][7:6] != 2'd3 && !payload_free && cycle >= change_from && cycle < change_to;
    end
    for (int lane = 0; lane < 4; lane++) begin
      logic [15:0] expect_word = 16'(e_data[lane]);
      logic [15:0] compared = 16'hFFFF;
      // Such a frame keeps its header, BX, lane error mask, mode, lane count, realign and
      // saturation flags, and its CRC is checked against the words sent at the end
      if (payload_free && in_expected_frame && lane < frame_lanes && frame_cycle < 10) begin
        int index = frame_cycle * frame_lanes + lane;
        compared = index == 0 ? 16'hFFFF : (index == 1 ? 16'hFFF3 : 16'h0000);
      end
      if (((out_data[lane] ^ expect_word) & compared) != 0) mismatch = 1;
      if (in_expected_frame && lane < frame_lanes && frame_cycle < 10) begin
        seen_words[frame_cycle * frame_lanes + lane] = out_data[lane];
        model_words[frame_cycle * frame_lanes + lane] = expect_word;
      end
    end
    vectors_expect(e_data, e_valid, e_sof, e_eof, e_trig_valid, e_trig_bits, e_trig_bx);
    trig_mismatch = trig_valid != e_trig_valid[0] || (trig_bits != 2'(e_trig_bits) && !(payload_free && e_sof != 0)) ||
                    trig_bx != 12'(e_trig_bx);
    if (e_sof != 0) begin
      change_trigger_differs = change_frame && trig_mismatch;
      sae_checks::check(!trig_mismatch || upset_excuse(expected_bx), $sformatf(
                        "trigger port cycle %0d: valid %0b bits %0d bx %0d, model bits %0d bx %0d",
                        cycle, trig_valid, trig_bits, trig_bx, e_trig_bits, e_trig_bx));
    end else if (trig_mismatch) begin
      sae_checks::check(0, $sformatf("trigger port cycle %0d: valid %0b bits %0d bx %0d outside a model frame",
                                     cycle, trig_valid, trig_bits, trig_bx));
    end
    if (mismatch) begin
      mismatch_cycles++;
      if (first_mismatch == "")
        first_mismatch = $sformatf(
            "cycle %0d: valid %h sof %0b eof %0b data %h %h %h %h, model valid %h sof %0d eof %0d data %h %h %h %h",
            cycle, out_valid, out_sof, out_eof, out_data[0], out_data[1], out_data[2], out_data[3], e_valid,
            e_sof, e_eof, 16'(e_data[0]), 16'(e_data[1]), 16'(e_data[2]), 16'(e_data[3]));
      if (in_expected_frame && frame_ok) upset_frame_excused = upset_excuse(expected_bx);
      if (in_expected_frame) frame_ok = 0;
      else sae_checks::check(0, $sformatf("output outside a model frame, %s", first_mismatch));
    end
    if (in_expected_frame && e_eof != 0 && payload_free) begin
      logic [15:0] crc = 16'hFFFF;
      for (int i = 0; i < 10 * frame_lanes - 1; i++) crc = crc16_word(crc, seen_words[i]);
      sae_checks::check(crc == seen_words[10 * frame_lanes - 1],
                        $sformatf("frame bx %0d ending cycle %0d: CRC %h over the words sent, frame %h", expected_bx,
                                  cycle, crc, seen_words[10 * frame_lanes - 1]));
      payload_free = 0;
    end
    if (in_expected_frame && e_eof != 0 && change_frame) begin
      change_frames++;
      if (!frame_ok || change_trigger_differs) change_differing_frames++;
      change_frame = 0;
    end
    if (in_expected_frame && e_eof != 0) begin
      sae_checks::check(frame_ok || upset_frame_excused, $sformatf("frame bx %0d ending cycle %0d, first difference %s",
                                            expected_bx, cycle, first_mismatch));
      if (!frame_ok && frames_dumped < 8) begin
        string seen_text = "";
        string model_text = "";
        for (int i = 0; i < 10 * frame_lanes; i++) begin
          seen_text = {seen_text, $sformatf(" %h", seen_words[i])};
          model_text = {model_text, $sformatf(" %h", model_words[i])};
        end
        $display("  design:%s\n  model: %s", seen_text, model_text);
        frames_dumped++;
      end
      in_expected_frame = 0;
      first_mismatch = "";
    end
    if (in_expected_frame) frame_cycle++;

    // invariants on what the design sends
    if (out_sof) begin
      int bx;
      bit realign;
      bx = int'(out_data[0][11:0]);
      realign = out_data[1][0];
      in_short = out_data[1][7:6] == 2'd3;
      if (upset_frame_excused) begin
        bx = expected_bx;
        realign = 1'(e_data[1]);
        in_short = e_data[1][7:6] == 2'd3;
      end
      if (have_last_sof) begin
        if (!realign)
          sae_checks::check(bx == (last_sof_bx + 1) % ORBIT_LEN,
                            $sformatf("frame order: bx %0d after bx %0d", bx, last_sof_bx));

        // a short frame follows at once, a full one after 0 to 9 added cycles
        if (in_short)
          sae_checks::check(tick - last_eof_tick == 1,
                            $sformatf("short frame bx %0d starts %0d cycles after the frame before it ended", bx,
                                      tick - last_eof_tick));
        else if (last_short)
          sae_checks::check(tick - last_eof_tick >= 1 && tick - last_eof_tick <= 10,
                            $sformatf("full frame bx %0d starts %0d cycles after a short frame ended", bx,
                                      tick - last_eof_tick));
        else
          sae_checks::check(tick - last_sof_tick >= 10 && tick - last_sof_tick <= 19,
                            $sformatf("full frame bx %0d starts %0d cycles after the one before", bx,
                                      tick - last_sof_tick));
      end
      have_last_sof = 1;
      last_sof_tick = tick;
      last_sof_bx = bx;
      frames_seen++;
      if (in_short) short_frames++;
      last_frame_tick = tick;
    end
    if (out_eof) begin
      sae_checks::check(tick - last_sof_tick == (in_short ? 1 : 9),
                        $sformatf("frame bx %0d lasts %0d cycles", last_sof_bx, tick - last_sof_tick + 1));
      last_eof_tick = tick;
      last_short = in_short;
    end
    if (out_eof && latency_armed && !in_short) begin
      int latest = -1;
      for (int l = 0; l < int'(N_LANES); l++)
        if (reference_lanes[l] && crc_tick[l][last_sof_bx] > latest) latest = crc_tick[l][last_sof_bx];
      sae_checks::check(tick - latest == LATENCY, $sformatf("latency of bx %0d: %0d cycles", last_sof_bx,
                                                            tick - latest));
      latency_checks++;
    end
    if (cycle > 100 && tick - last_frame_tick > FRAME_TIMEOUT) begin
      sae_checks::check(0, $sformatf("frame watchdog: no frame since cycle %0d", cycle - (tick - last_frame_tick)));
      finish();
    end
  endtask

  task automatic sample_reset();
    sae_checks::check(!s_axi_awready && !s_axi_wready && !s_axi_arready && !s_axi_bvalid &&
                      !s_axi_rvalid && out_valid == 4'h0 && !out_sof && !out_eof && !trig_valid,
                      $sformatf("outputs active during reset, tick %0d", tick));
  endtask

  initial begin
    lane_data = '0;
    lane_valid = '0;
    fc_valid = 1'b0;
    fc_cmd = 2'd0;
    s_axi_awvalid = 1'b0;
    s_axi_wvalid = 1'b0;
    s_axi_arvalid = 1'b0;
    s_axi_bready = 1'b0;
    s_axi_rready = 1'b0;
    s_axi_awaddr = '0;
    s_axi_wdata = '0;
    s_axi_wstrb = '0;
    s_axi_araddr = '0;

    // A reset that is already low at time zero gives no falling edge, so the
    // synchronizers would keep their random start value up to the first clock edge
    #0.5ns rst_n = 1'b0;
  end

  // Silicon clears a flop while its asynchronous reset is low, but simulation
  // clears it only on the falling edge. Each synchronizer therefore starts
  // released and falls with the first reset, so that every flop behind it is
  // cleared however its stages came up.
  for (genvar copy = 0; copy < 3; copy++) begin : g_reset_start
    initial begin
      force u_dut.g_reset[copy].u_reset_sync.stage1 = 1'b1;
      force u_dut.g_reset[copy].u_reset_sync.stage2 = 1'b1;
      #0.3ns;
      release u_dut.g_reset[copy].u_reset_sync.stage1;
      release u_dut.g_reset[copy].u_reset_sync.stage2;
    end
  end

  // Assertions start with the first reset, once every reset net has fallen
  initial begin
    $assertoff;
    #0.4ns;
    sae_checks::check(u_dut.rst_tmr_n == '1, "a reset synchronizer started low");
    @(negedge rst_n);
    #0.1ns;
    sae_checks::check(u_dut.rst_tmr_n == '0, "a reset synchronizer did not fall with the first reset");
    $asserton;
  end

  always @(negedge clk) begin
    tick++;
    if (releasing && edges_since_release == 2) begin
      releasing = 0;
      running = 1;
      cycle = 0;
      release_tick = tick;
      last_frame_tick = tick;
      sae_dpi_reset();
    end
    drive_cycle();
    #1ns;
    if (running) begin
      sample_axi();
      sample_frames();
      cycle++;
    end else if (!rst_n || releasing) begin
      sample_reset();
    end
    vectors_cycle();
  end

  always @(posedge clk) if (releasing) edges_since_release++;

  // ---------------------------------------------------------------------------
  // Test helpers

  task automatic finish();
    $display("%0d passed, %0d failed", sae_checks::passed, sae_checks::failed);
    $display("frames %0d (%0d short), latency checks %0d, mismatching output cycles %0d",
             frames_seen, short_frames, latency_checks, mismatch_cycles);
    if (payload_free_frames > 0) $display("frames without a defined payload %0d", payload_free_frames);
    if (change_frames > 0)
      $display("frames after configuration writes %0d, of them differing from the model %0d", change_frames,
               change_differing_frames);
    open_requests();
    if (sae_checks::failed == 0 && sae_checks::passed > 0) begin
      $display("RESULT: PASS");
      $finish;
    end else begin
      $display("RESULT: FAIL");
      $fatal(1, "top-level test failed");
    end
  endtask

  // A request still open at the end of a run is lost to the checks, so it fails the
  // run. A reset drops the requests it finds, as the design does.
  function automatic void open_requests();
    foreach (outstanding[i]) begin
      sae_axi_op op = outstanding[i];
      string direction = "write";
      string handshake = "no handshake";
      if (op.done) continue;
      if (!op.write) direction = "read";
      if (op.paired >= 0) handshake = $sformatf("AW handshake %0d, AW and W complete %0d", op.accepted, op.paired);
      else if (op.write && op.aw_done) handshake = $sformatf("AW handshake %0d, no W handshake", op.accepted);
      else if (op.write && op.w_done) handshake = "W handshake only";
      else if (!op.write && op.accepted >= 0) handshake = $sformatf("AR handshake %0d", op.accepted);
      sae_checks::check(0, $sformatf("%s %h posted in cycle %0d unanswered at the end of the run in cycle %0d, %s",
                                     direction, op.addr, op.posted, cycle, handshake));
    end
  endfunction

  logic [63:0] image[2][40][16];

  // The helpers are static methods of a class, because a module task is inlined at
  // each of its hundreds of calls and made the initial process one huge coroutine.
  class helpers;

    static task automatic wait_cycles(int n);
      repeat (n) @(negedge clk);
    endtask

    static task automatic reset_design(int hold);
      @(negedge clk);
      rst_n = 1'b0;
      running = 0;
      releasing = 0;
      aw_queue.delete();
      w_queue.delete();
      b_queue.delete();
      ar_queue.delete();
      r_queue.delete();
      b_seq.delete();
      r_seq.delete();
      timed_ops.delete();
      foreach (outstanding[i]) begin
        outstanding[i].done = 1;
        completions <= completions + 1;
      end
      outstanding.delete();
      fc_queue.delete();
      b_was_waiting = 0;
      r_was_waiting = 0;
      hold_b = 0;
      hold_r = 0;
      random_prot = 0;
      in_expected_frame = 0;
      have_last_sof = 0;
      latency_armed = 0;
      // senders that run on through the reset build their crossings afresh
      lanes.sent.delete();
      wait_cycles(hold);
      #0.2ns;
      rst_n = 1'b1;
      edges_since_release = 0;
      releasing = 1;
      wait (running);
    endtask

    static function automatic sae_axi_op post(bit write, logic [31:0] addr, logic [31:0] data = 0,
                                              logic [3:0] strb = 4'hF);
      sae_axi_op op = new(write, addr, data, strb);
      op.posted = cycle;
      if (write) begin
        aw_queue.push_back(op);
        w_queue.push_back(op);
      end else begin
        ar_queue.push_back(op);
      end
      outstanding.push_back(op);
      return op;
    endfunction

    // We wait on a module counter instead of op.done, because a wait on a member of an
    // argument becomes a dynamic trigger, which Verilator resumes ahead of a waiter in
    // drain_axi. The counter moves by a nonblocking assignment, so that a waiter in
    // drain_axi still runs first when the last operation completes, as with module tasks.
    static task automatic wait_op(sae_axi_op op);
      while (!op.done) @(completions);
    endtask

    static task automatic write_reg(logic [31:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
      sae_axi_op op = post(1, addr, data, strb);
      wait_op(op);
    endtask

    static task automatic read_reg(logic [31:0] addr, output logic [31:0] data);
      sae_axi_op op = post(0, addr);
      wait_op(op);
      data = op.rdata;
    endtask

    static task automatic drain_axi();
      wait (outstanding.size() == 0 || (outstanding.size() > 0 && outstanding[$].done));
      wait_cycles(2);
    endtask

    // Writes a register that crossings sample at read-out, between two read-outs
    static task automatic config_write(logic [31:0] addr, logic [31:0] data);
      sae_axi_op op;
      bit saved_rush = rush;
      drain_axi();
      while (sae_dpi_info(INFO_LAST_READOUT) != cycle - 1) wait_cycles(1);
      rush = 1;
      op = post(1, addr, data);
      wait_op(op);
      if (sae_dpi_info(INFO_LAST_READOUT) > op.posted)
        $display("[%0t] note: write %h straddled a read-out", $time, addr);
      rush = saved_rush;
    endtask

    static task automatic fast_command(int command);
      fc_queue.push_back(command);
      wait (fc_queue.size() == 0);
    endtask


    // Weight images


    static function automatic bit word_mapped(int slice, int word);
      if (slice < 32) begin
        int group = slice % 4;
        int first = group < 2 ? 8 * group : 8 * (group - 2);
        return word < int'(N_LANES) || ((word == 8 || word == 9) && first < int'(LATENT));
      end
      if (word < 4) return 1;
      if (word == 4 || word == 5) return 8 * (word - 4) + (slice - 32) < int'(LATENT);
      return 0;
    endfunction

    static function automatic logic [31:0] bank_addr(int bank, int slice, int word, int half);
      return 32'(bank != 0 ? 32'hA000 : 32'h8000) + 32'(slice * 'h80 + word * 8 + half * 4);
    endfunction

    static function automatic logic [63:0] bias_word(int bias, int mult, int shift, bit relu);
      logic [63:0] word;
      word = {$urandom, $urandom};
      word[23:0] = 24'(bias);
      word[39:24] = 16'(mult);
      word[44:40] = 5'(shift);
      word[45] = relu;
      return word;
    endfunction

    // kind 0 random, 1 constant latent values (weights zero, score known)
    static function automatic void make_image(int bank, int kind, int constant_z);
      for (int slice = 0; slice < 40; slice++)
        for (int word = 0; word < 16; word++) begin
          logic [63:0] value;
          value = '0;
          if (word_mapped(slice, word)) begin
            if (slice < 32) value = kind == 0 ? {$urandom, $urandom} : 64'h0;
            else if (kind == 1) value = word < 4 ? bias_word(0, 0, 0, 0) : bias_word(constant_z, 1, 0, 0);
            else if (word < 4) value = bias_word($urandom_range(8000, 0) - 4000, $urandom_range(3000, 1),
                                                 $urandom_range(17, 12), 1'($urandom));
            else value = bias_word($urandom_range(2000, 0) - 1000, $urandom_range(3000, 1),
                                   $urandom_range(12, 8), 1'($urandom));
          end
          image[bank][slice][word] = value;
        end
    endfunction

    static task automatic load_image(int bank, int image_index);
      sae_axi_op op;
      for (int slice = 0; slice < 40; slice++)
        for (int word = 0; word < 16; word++)
          if (word_mapped(slice, word))
            for (int half = 0; half < 2; half++) begin
              while (outstanding.size() > 16) begin
                wait_cycles(1);
                while (outstanding.size() > 0 && outstanding[0].done) void'(outstanding.pop_front());
              end
              op = post(1, bank_addr(bank, slice, word, half),
                        half != 0 ? image[image_index][slice][word][63:32] : image[image_index][slice][word][31:0]);
            end
      drain_axi();
    endtask

    static task automatic read_image(int bank);
      for (int slice = 0; slice < 40; slice++)
        for (int word = 0; word < 10; word++)
          for (int half = 0; half < 2; half++) begin
            while (outstanding.size() > 16) begin
              wait_cycles(1);
              while (outstanding.size() > 0 && outstanding[0].done) void'(outstanding.pop_front());
            end
            void'(post(0, bank_addr(bank, slice, word, half)));
          end
      drain_axi();
    endtask

    // Scenarios

    // Runs in zero-suppression mode, so that the prescaler stands still while PRESCALE changes
    static task automatic configure_random();
      int qoffset;
      write_reg(32'h0008, 32'h1);
      wait_crossings(10);
      for (int ch = 0; ch < int'(CHANNELS); ch++) begin
        void'(post(1, 32'h1400 + 32'(4 * ch), 32'($urandom_range(80, 0))));
        void'(post(1, 32'h1500 + 32'(4 * ch), 32'($urandom_range(400, 180))));
      end
      qoffset = $urandom_range(4, 0);
      void'(post(1, 32'h1600, 32'(qoffset)));
      void'(post(1, 32'h1800, 32'($urandom_range(20000, 200))));
      void'(post(1, 32'h1804, 32'($urandom_range(5000, 50))));
      void'(post(1, 32'h1808, 32'($urandom_range(5, 0))));
      void'(post(1, 32'h1814, 32'($urandom_range(400, 0))));
      drain_axi();
    endtask

    // Starts the senders so that the schedule lands a few crossings before the orbit wrap.
    // The senders keep their crossings by index and count from 0 again here, so we drop
    // the old ones, which would otherwise come back with the BX of the earlier start.
    static task automatic start_lanes(int spread, int unsigned first_bx = 3480);
      lanes.sent.delete();
      lanes.first_bx = first_bx;
      lanes.start_cycle = tick + 5;
      for (int l = 0; l < 8; l++) lanes.delay[l] = $urandom_range(spread, 0);
      reference_lanes = 8'((1 << N_LANES) - 1);
      lanes.active = 1;
      lanes.idle_garbage = 0;
    endtask

    static task automatic wait_aligned();
      int limit = cycle + 3000;
      // a command takes effect at the next period start
      wait_cycles(12);
      while ((sae_dpi_info(INFO_ALIGNED) == 0 || sae_dpi_info(INFO_ALIGN_BUSY) != 0) && cycle < limit) wait_cycles(1);
      sae_checks::check(cycle < limit, "model never aligned");
      // frames of crossings read before the move still leave on the old schedule
      wait_cycles(LATENCY + 34);
      latency_armed = 1;
    endtask

    // New sender BX near the orbit end, then a link-reset so that the schedule follows
    static task automatic restart_lanes(int unsigned first_bx = 3480);
      latency_armed = 0;
      start_lanes(20, first_bx);
      wait_crossings(2);
      fast_command(2);
      wait_aligned();
    endtask

    static task automatic wait_crossings(int n);
      wait_cycles(10 * n);
    endtask

    static task automatic wait_swap();
      int limit = cycle + 10 * ORBIT_LEN + 200;
      while (sae_dpi_info(INFO_SWAP_PENDING) != 0 && cycle < limit) wait_cycles(1);
      sae_checks::check(cycle < limit, "swap never took effect");
      wait_cycles(80);
    endtask

    // Reset, configuration, weights into bank 1, swap, aligned traffic
    static task automatic bring_up(int spread, int weight_kind = 0, int constant_z = 0);
      reset_design(4);
      lanes.active = 0;
      configure_random();
      make_image(1, weight_kind, constant_z);
      load_image(1, 1);
      write_reg(32'h0018, 32'h1);
      start_lanes(spread);
      wait_aligned();
      wait_swap();
      config_write(32'h0008, 32'h0);
    endtask

    // Counters are read in a bypass mode, where the trigger counters stand still
    static task automatic read_counters();
      config_write(32'h0008, 32'h1);
      wait_crossings(IDLE_DRAIN);
      for (int l = 0; l < int'(N_LANES); l++)
        for (int r = 0; r < 5; r++) void'(post(0, 32'h1100 + 32'(32 * l + 4 * r)));
      for (int a = 'h800; a <= 'h814; a += 4) void'(post(0, 32'(a)));
      for (int a = 'h1800; a <= 'h1814; a += 4) void'(post(0, 32'(a)));
      for (int a = 'h2000; a <= 'h2014; a += 4) void'(post(0, 32'(a)));
      for (int u = 0; u < 13; u++) void'(post(0, 32'h400 + 32'(4 * u)));
      void'(post(0, 32'h1008));
      drain_axi();
    endtask

    static task automatic mixed_traffic(int crossings);
      for (int done = 0; done < crossings; done += 100) begin
        lanes.pattern.kind = $urandom_range(4, 0);
        lanes.pattern.occupancy = ($urandom_range(3, 0) == 0) ? 5 : ($urandom_range(1, 0) != 0 ? 100 : 30);
        wait_crossings(100);
      end
    endtask

  endclass

  // Module names of the helpers, for the tests

  task automatic wait_cycles(int n);
    helpers::wait_cycles(n);
  endtask

  task automatic reset_design(int hold);
    helpers::reset_design(hold);
  endtask

  function automatic sae_axi_op post(bit write, logic [31:0] addr, logic [31:0] data = 0,
                                     logic [3:0] strb = 4'hF);
    return helpers::post(write, addr, data, strb);
  endfunction

  task automatic wait_op(sae_axi_op op);
    helpers::wait_op(op);
  endtask

  task automatic write_reg(logic [31:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    helpers::write_reg(addr, data, strb);
  endtask

  task automatic read_reg(logic [31:0] addr, output logic [31:0] data);
    helpers::read_reg(addr, data);
  endtask

  task automatic drain_axi();
    helpers::drain_axi();
  endtask

  task automatic config_write(logic [31:0] addr, logic [31:0] data);
    helpers::config_write(addr, data);
  endtask

  task automatic fast_command(int command);
    helpers::fast_command(command);
  endtask

  function automatic bit word_mapped(int slice, int word);
    return helpers::word_mapped(slice, word);
  endfunction

  function automatic logic [31:0] bank_addr(int bank, int slice, int word, int half);
    return helpers::bank_addr(bank, slice, word, half);
  endfunction

  function automatic logic [63:0] bias_word(int bias, int mult, int shift, bit relu);
    return helpers::bias_word(bias, mult, shift, relu);
  endfunction

  function automatic void make_image(int bank, int kind, int constant_z);
    helpers::make_image(bank, kind, constant_z);
  endfunction

  task automatic load_image(int bank, int image_index);
    helpers::load_image(bank, image_index);
  endtask

  task automatic read_image(int bank);
    helpers::read_image(bank);
  endtask

  task automatic configure_random();
    helpers::configure_random();
  endtask

  task automatic start_lanes(int spread, int unsigned first_bx = 3480);
    helpers::start_lanes(spread, first_bx);
  endtask

  task automatic wait_aligned();
    helpers::wait_aligned();
  endtask

  task automatic restart_lanes(int unsigned first_bx = 3480);
    helpers::restart_lanes(first_bx);
  endtask

  task automatic wait_crossings(int n);
    helpers::wait_crossings(n);
  endtask

  task automatic wait_swap();
    helpers::wait_swap();
  endtask

  task automatic bring_up(int spread, int weight_kind = 0, int constant_z = 0);
    helpers::bring_up(spread, weight_kind, constant_z);
  endtask

  task automatic read_counters();
    helpers::read_counters();
  endtask

  // Lanes close together again before the counters are read. A lane left out of the window
  // counts ALIGN_ERR every ten cycles, and an untimed counter read is only exact on a
  // counter that stands still.
  task automatic quiet_lanes();
    restart_lanes();
    wait_crossings(5);
  endtask

  task automatic mixed_traffic(int crossings);
    helpers::mixed_traffic(crossings);
  endtask


  // ---------------------------------------------------------------------------
  // Tests

  task automatic test_bitexact();
    int crossings;
    if (!$value$plusargs("crossings=%d", crossings)) crossings = 2000;
    bring_up(38);
    mixed_traffic(crossings);
    config_write(32'h0008, 32'h1);
    wait_crossings(12);
    read_counters();
  endtask

  task automatic test_first_cycle();
    sae_axi_op read_op;
    sae_axi_op write_op;
    for (int round = 0; round < 3; round++) begin
      @(negedge clk);
      rst_n = 1'b0;
      running = 0;
      aw_queue.delete();
      w_queue.delete();
      ar_queue.delete();
      b_queue.delete();
      r_queue.delete();
      outstanding.delete();
      wait_cycles(3);
      #0.2ns;
      rst_n = 1'b1;
      edges_since_release = 0;
      releasing = 1;
      rush = 1;
      read_op = post(0, round == 0 ? 32'h0000 : 32'h1804);
      write_op = post(1, 32'h0020, 32'h5A5A_0000 + 32'(round));
      wait (running);
      wait_cycles(2);
      sae_checks::check(read_op.accepted == 0 && write_op.accepted == 0,
                        $sformatf("first-cycle accesses accepted in cycles %0d and %0d", read_op.accepted,
                                  write_op.accepted));
      wait_op(read_op);
      wait_op(write_op);
      rush = 0;
      void'(post(0, 32'h0020));
      drain_axi();
      wait_cycles(30 * round);
    end
  endtask

  // Reset landing in mid-frame with AXI traffic pending
  task automatic reset_mid_frame();
    for (int i = 0; i < 6; i++) void'(post(1'(i % 2), i % 2 != 0 ? 32'h0020 : 32'h0000, 32'(i)));
    wait_cycles($urandom_range(9, 1));
    reset_design($urandom_range(5, 1));
  endtask

  // A read and a write in the first cycle after reset
  task automatic first_cycle_access();
    rush = 1;
    void'(post(0, 32'h0000));
    void'(post(1, 32'h0020, 32'hCAFE));
    wait_cycles(2);
    rush = 0;
    drain_axi();
  endtask

  task automatic test_reset_mid();
    bring_up(30);
    mixed_traffic(200);
    for (int round = 0; round < 3; round++) begin
      reset_mid_frame();
      first_cycle_access();
      lanes.first_bx = 3480;
      start_lanes(20);
      wait_aligned();
      mixed_traffic(200);
    end
    read_counters();
  endtask

  task automatic test_link_reset();
    bring_up(25);
    mixed_traffic(200);
    latency_armed = 0;
    fast_command(1);
    wait_aligned();
    mixed_traffic(200);
    latency_armed = 0;
    fast_command(2);
    wait_aligned();
    mixed_traffic(200);
    latency_armed = 0;
    fast_command(1);
    fast_command(2);
    wait_aligned();
    mixed_traffic(100);
    latency_armed = 0;
    fast_command(0);
    wait_crossings(50);
    latency_armed = 0;
    fast_command(1);
    wait_aligned();
    mixed_traffic(100);
    read_counters();
  endtask

  task automatic test_out_lanes();
    bring_up(20);
    for (int mode = 0; mode < 3; mode++)
      for (int n = 2; n <= 4; n++) begin
        config_write(32'h0008, 32'(mode));
        config_write(32'h000C, 32'(n));
        lanes.pattern.occupancy = $urandom_range(1, 0) != 0 ? 100 : 5;
        lanes.pattern.kind = $urandom_range(4, 0);
        wait_crossings(40);
      end
    for (int i = 0; i < 30; i++) begin
      config_write(32'h000C, 32'($urandom_range(4, 2)));
      if (i % 3 == 0) config_write(32'h0008, 32'($urandom_range(2, 0)));
      wait_crossings($urandom_range(3, 0));
    end
    wait_crossings(20);
    read_counters();
  endtask

  task automatic test_thresholds();
    int prescales[5] = '{0, 1, 2, 3, 7};
    // latent fixed at z[0] = 1, z[1] = 1 gives score 2; only z[0] set gives 1
    bring_up(10, 1, 1);
    for (int i = 0; i < 5; i++)
      for (int delta = -1; delta <= 1; delta++) begin
        int score = int'(LATENT);
        config_write(32'h0008, 32'h1);
        wait_crossings(12);
        write_reg(32'h1808, 32'h1);
        config_write(32'h0008, 32'h0);
        wait_crossings(3);
        config_write(32'h0008, 32'h1);
        wait_crossings(12);
        write_reg(32'h1800, 32'(score + delta));
        write_reg(32'h1804, 32'(score - delta));
        write_reg(32'h1808, 32'(prescales[i]));
        config_write(32'h0008, 32'h0);
        wait_crossings(25);
      end
    config_write(32'h0008, 32'h1);
    wait_crossings(12);
    read_counters();
  endtask

  task automatic test_saturate();
    bring_up(15);
    lanes.pattern.kind = 3;
    for (int q = 0; q < 16; q += 5) begin
      config_write(32'h0008, 32'h1);
      wait_crossings(12);
      // lanes are disabled while the gains change, so no crossing sees a mix of old and new gains
      config_write(32'h0010, 32'h0);
      wait_crossings(2);
      for (int ch = 0; ch < int'(CHANNELS); ch++) void'(post(1, 32'h1500 + 32'(4 * ch), 32'hFFF));
      void'(post(1, 32'h1600, 32'(q)));
      drain_axi();
      wait_crossings(2);
      config_write(32'h0010, 32'hFF);
      for (int mode = 0; mode < 3; mode++) begin
        config_write(32'h0008, 32'(mode));
        wait_crossings(15);
      end
    end
    read_counters();
  endtask

  task automatic test_lanes_spread();
    bring_up(40);
    lanes.error_lanes = 8'((1 << N_LANES) - 1);
    lanes.crc_error_percent = 3;
    lanes.lost_percent = 3;
    mixed_traffic(300);
    // slips on lanes that are not the latest
    for (int round = 0; round < 6; round++) begin
      int victim = $urandom_range(N_LANES - 1, 0);
      int latest = 0;
      for (int l = 0; l < int'(N_LANES); l++) if (lanes.delay[l] > lanes.delay[latest]) latest = l;
      if (victim == latest) victim = (victim + 1) % N_LANES;
      reference_lanes[victim] = 0;
      if (lanes.delay[victim] > 3 && $urandom_range(1, 0) != 0) lanes.delay[victim] -= 1;
      else if (lanes.delay[victim] + 2 < lanes.delay[latest]) lanes.delay[victim] += 1;
      mixed_traffic(200);
    end
    lanes.crc_error_percent = 0;
    lanes.lost_percent = 0;
    wait_crossings(30);
    read_counters();
  endtask

  task automatic test_registers();
    logic [31:0] addresses[$];
    reset_design(3);
    lanes.active = 0;
    lanes.idle_garbage = 1;
    valid_percent = 40;
    ready_percent = 30;
    // reset values of every register
    for (int a = 0; a < 'h40; a += 4) addresses.push_back(32'(a));
    for (int a = 'h400; a < 'h440; a += 4) addresses.push_back(32'(a));
    for (int a = 'h800; a < 'h820; a += 4) addresses.push_back(32'(a));
    for (int a = 'h1000; a < 'h1010; a += 4) addresses.push_back(32'(a));
    for (int l = 0; l < int'(N_LANES); l++)
      for (int r = 0; r < 8; r++) addresses.push_back(32'h1100 + 32'(32 * l + 4 * r));
    for (int ch = 0; ch < int'(CHANNELS); ch++) begin
      addresses.push_back(32'h1400 + 32'(4 * ch));
      addresses.push_back(32'h1500 + 32'(4 * ch));
    end
    for (int a = 'h1600; a < 'h1610; a += 4) addresses.push_back(32'(a));
    for (int a = 'h1800; a < 'h1820; a += 4) addresses.push_back(32'(a));
    for (int a = 'h2000; a < 'h2020; a += 4) addresses.push_back(32'(a));
    addresses.push_back(32'h0C00);
    addresses.push_back(32'h1C00);
    addresses.push_back(32'h4000);
    addresses.push_back(32'hC000);
    addresses.push_back(32'h0001_0000);
    addresses.push_back(32'h8000_0008);
    addresses.push_back(32'h9400);
    addresses.push_back(32'h8050);
    wait_cycles(20);
    foreach (addresses[i]) void'(post(0, addresses[i]));
    drain_axi();

    // writes with random strobes, then read back
    for (int round = 0; round < 4; round++) begin
      foreach (addresses[i]) begin
        logic [31:0] a = addresses[i];
        logic [31:0] data = $urandom;
        if (a == 32'h0014 || a == 32'h0018 || (a >= 32'h1000 && a < 32'h1008)) continue;
        // MODE, OUT_LANES and LANE_EN keep their values here because frames sample them
        if (a == 32'h0008) data = $urandom_range(1, 0) != 0 ? 32'h3 : 32'h0;
        if (a == 32'h000C) data = 32'($urandom_range(1, 0) != 0 ? 2 : 5 + $urandom_range(2, 0));
        if (a == 32'h0010) data = 32'hFFFF_FFFF;
        if (a == 32'h1800 || a == 32'h1804) data = data | 32'h0008_0000;
        void'(post(1, a, data, 4'($urandom)));
      end
      drain_axi();
      foreach (addresses[i]) void'(post(0, addresses[i]));
      drain_axi();
    end
    write_reg(32'h0014, 32'h1F, 4'h1);
    write_reg(32'h0008, 32'h0);
    write_reg(32'h000C, 32'h2);

    // concurrent reads and writes on separate registers, queues kept full
    for (int i = 0; i < 400; i++) begin
      void'(post(1, 32'h0020, $urandom, 4'($urandom)));
      void'(post(0, 32'h1400 + 32'(4 * $urandom_range(CHANNELS - 1, 0))));
      void'(post(0, 32'h0000));
      if (i % 50 == 0) drain_axi();
    end
    drain_axi();
    valid_percent = 60;
    ready_percent = 60;
  endtask

  // One shadow-bank write whose handshake falls in the given model cycle, with the queues empty
  task automatic race_single(int cutoff, int handshake, string label);
    sae_axi_op op;
    int bank = sae_dpi_info(INFO_ACTIVE_BANK) ^ 1;
    int slice = $urandom_range(31, 0);
    int word = $urandom_range(N_LANES - 1, 0);
    bit saved_rush = rush;

    drain_axi();
    while (sae_dpi_info(INFO_CYCLE) + 2 < handshake) begin
      wait_cycles(1);
      #0.5ns;
    end
    rush = 1;
    op = post(1, bank_addr(bank, slice, word, $urandom_range(1, 0)), $urandom);
    timed_ops.push_back(op);
    wait_op(op);
    rush = saved_rush;
    image[bank][slice][word] = 'x;
    $display("race %s: bank %0d write, handshake C+(%0d), pass C+(%0d), resp %0d, model %0d", label, bank,
             last_write_handshake - cutoff, last_write_pass - cutoff, op.resp, op.exp_resp);
  endtask

  // Bursts of shadow-bank writes, one posted per cycle across the cutoff, which fill the
  // weight store's queue so that pass cycles trail the handshakes
  task automatic race_burst(int cutoff, int offset);
    bit saved_rush = rush;
    while (sae_dpi_info(INFO_CYCLE) + 12 < cutoff + offset) begin
      wait_cycles(1);
      #0.5ns;
    end
    rush = 1;
    for (int i = 0; i < 24; i++) begin
      sae_axi_op op;
      int bank = sae_dpi_info(INFO_ACTIVE_BANK) ^ 1;
      int slice = $urandom_range(31, 0);
      int word = $urandom_range(N_LANES - 1, 0);
      op = post(1, bank_addr(bank, slice, word, i % 2), $urandom);
      timed_ops.push_back(op);
      image[bank][slice][word] = 'x;
      wait_cycles(1);
    end
    rush = saved_rush;
    drain_axi();
  endtask

  // Writes either side of the two edges of a swap: the cutoff C and the last draining
  // cycle D, which the model gives once the cutoff has passed
  task automatic race_round(int kind);
    int shadow = sae_dpi_info(INFO_ACTIVE_BANK) ^ 1;
    int cutoff;
    int release_cycle;
    lanes.active = 0;
    latency_armed = 0;
    make_image(shadow, 0, 0);
    load_image(shadow, shadow);
    write_reg(32'h0018, 32'h1);
    restart_lanes();
    cutoff = next_cutoff();
    if (kind < 2) begin
      race_single(cutoff, cutoff - 30, "before");
      race_single(cutoff, cutoff - 3 + kind, kind == 0 ? "last OKAY" : "first SLVERR");
      release_cycle = sae_dpi_info(INFO_RELEASE);
      sae_checks::check(sae_dpi_info(INFO_LAST_CUTOFF) == cutoff && release_cycle == cutoff + SWAP_DRAIN,
                        $sformatf("cutoff %0d: model swaps at %0d and releases at %0d", cutoff,
                                  sae_dpi_info(INFO_LAST_CUTOFF), release_cycle));
      race_single(cutoff, release_cycle - 2 + kind, kind == 0 ? "end of draining" : "after draining");
    end else begin
      race_burst(cutoff, kind - 3);
    end
    wait_swap();
    wait_crossings(50);
  endtask

  task automatic test_swap_race();
    bring_up(20);
    for (int kind = 0; kind < 5; kind++) race_round(kind);

    // encoder clock off: bypass mode past the drain
    config_write(32'h0008, 32'h1);
    wait_crossings(IDLE_DRAIN);
    race_round(0);
    race_round(1);
    race_round(3);
    config_write(32'h0008, 32'h0);
    wait_crossings(IDLE_DRAIN);

    read_image(0);
    read_image(1);
    read_counters();
  endtask

  task automatic test_weights_mixed();
    bring_up(20);
    valid_percent = 50;
    ready_percent = 25;
    make_image(0, 0, 0);
    for (int slice = 0; slice < 40; slice++)
      for (int word = 0; word < 16; word++)
        for (int half = 0; half < 2; half++) begin
          int bank = $urandom_range(1, 0);
          if ($urandom_range(1, 0) != 0) void'(post(1, bank_addr(bank, slice, word, half), $urandom, 4'($urandom)));
          else void'(post(0, bank_addr(bank, slice, word, half)));
          if (outstanding.size() > 24) drain_axi();
        end
    drain_axi();
    read_image(0);
    read_image(1);
    valid_percent = 60;
    ready_percent = 60;
    mixed_traffic(100);
    read_counters();
  endtask

  task automatic test_resync_reload();
    bring_up(20);
    make_image(0, 0, 0);
    fork
      load_image(0, 0);
      begin
        wait_cycles(300);
        latency_armed = 0;
        fast_command(1);
        wait_cycles(400);
        fast_command(2);
      end
    join
    wait_aligned();
    read_image(0);
    write_reg(32'h0018, 32'h1);
    restart_lanes();
    wait_swap();
    mixed_traffic(100);
    read_counters();
  endtask

  // Lanes and fast commands only, on the reset configuration
  task automatic test_link_only();
    reset_design(4);
    start_lanes(40);
    wait_aligned();
    mixed_traffic(200);
    lanes.error_lanes = 8'((1 << N_LANES) - 1);
    lanes.crc_error_percent = 3;
    lanes.lost_percent = 3;
    mixed_traffic(200);
    lanes.crc_error_percent = 0;
    lanes.lost_percent = 0;
    latency_armed = 0;
    fast_command(1);
    wait_aligned();
    mixed_traffic(100);
    latency_armed = 0;
    fast_command(2);
    wait_aligned();
    mixed_traffic(100);
    for (int round = 0; round < 4; round++) begin
      int victim = $urandom_range(N_LANES - 1, 0);
      int latest = 0;
      for (int l = 0; l < int'(N_LANES); l++) if (lanes.delay[l] > lanes.delay[latest]) latest = l;
      if (victim == latest) victim = (victim + 1) % N_LANES;
      reference_lanes[victim] = 0;
      if (lanes.delay[victim] > 3 && round % 2 == 0) lanes.delay[victim] -= 1;
      else if (lanes.delay[victim] + 2 < lanes.delay[latest]) lanes.delay[victim] += 1;
      mixed_traffic(100);
    end
  endtask

  `include "weights_corners.svh"
  `include "moves.svh"
  `include "vectors.svh"
  `include "cov_fast.svh"
  `include "mode_phase.svh"
  `include "swap_cutoff.svh"
  `include "sparse.svh"
  `include "registers_modes.svh"
  `include "swap_move.svh"
  `include "swap_clock_on.svh"
  `include "swap_window.svh"
  `include "reset_new_bx.svh"
  `include "prescale.svh"
  `include "sc_map.svh"
  `include "sc_holding.svh"
  `include "sc_queues.svh"
  `include "sc_order.svh"
  `include "sc_same_address.svh"
  `include "sc_counters.svh"
  `include "sc_timing.svh"
  `include "sc_uncorrectable.svh"
  `include "sc_init.svh"
  `include "op_tests.svh"
  `include "op_lock.svh"
  `include "weights_slices.svh"
  `include "lane_slots.svh"
  `include "swap_commands.svh"
  `include "reset_skew.svh"
  `include "deskew_repeat.svh"
  `include "align_rules.svh"
  `include "deskew_clear_repeat.svh"
  `include "deskew_short_slot.svh"
  `include "align_bounds.svh"

  initial begin
    string name;
    int seed;
    if (!$value$plusargs("test=%s", name)) name = "bitexact";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    trace_axi = $test$plusargs("trace_axi");
    sae_dpi_init(int'(CHANNELS), int'(LATENT));
    lanes = new(int'(N_LANES));
    lanes.idle_garbage = 0;
    reference_lanes = 8'((1 << N_LANES) - 1);
    $display("test %s, %0d channels, latent %0d", name, CHANNELS, LATENT);
    for (int i = 0; i < 256; i++) begin
      logic [15:0] crc = 16'(i * 9973) ^ 16'hFFFF;
      logic [15:0] word = 16'(i * 40503 + 1);
      sae_checks::check(crc16_word(crc, word) == 16'(sae_dpi_crc16_word(int'(crc), int'(word))),
                        $sformatf("lane CRC of %h after %h differs from the model", word, crc));
    end
    case (name)
      "bitexact": test_bitexact();
      "first_cycle": test_first_cycle();
      "reset_mid": test_reset_mid();
      "reset_new_bx": test_reset_new_bx();
      "link_reset": test_link_reset();
      "out_lanes": test_out_lanes();
      "thresholds": test_thresholds();
      "saturate": test_saturate();
      "lanes_spread": test_lanes_spread();
      "registers": test_registers();
      "swap_race": test_swap_race();
      "weights_mixed": test_weights_mixed();
      "resync_reload": test_resync_reload();
      "link_only": test_link_only();
      "weights_read_swap", "weights_read_bypass", "weights_scrub_write", "weights_hidden": run_weights_corners(name);
      "moves": test_moves();
      "clears": test_clears();
      "power": test_power();
      "cov_fast_commands": test_cov_fast_commands();
      "mode_phase": test_mode_phase();
      "swap_cutoff": test_swap_cutoff();
      "sparse": test_sparse();
      "registers_modes": test_registers_modes();
      "upset_idle_units": test_upset_idle_units();
      "swap_move": test_swap_move();
      "swap_clock_on": test_swap_clock_on();
      "swap_window": test_swap_window();
      "prescale": test_prescale();
      "sc_map": test_sc_map();
      "sc_holding": test_sc_holding();
      "sc_queues": test_sc_queues();
      "sc_order": test_sc_order();
      "sc_same_address": test_sc_same_address();
      "sc_counters": test_sc_counters();
      "sc_timing": test_sc_timing();
      "sc_uncorrectable": test_sc_uncorrectable();
      "sc_init": test_sc_init();
      "op_frame_format": test_op_frame_format();
      "op_config_flight": test_op_config_flight();
      "op_back_to_back": test_op_back_to_back();
      "op_trigger_move": test_op_trigger_move();
      "op_lock_flight": test_op_lock_flight();
      "weights_slices": test_weights_slices();
      "lane_slots": test_lane_slots();
      "swap_orbit_zero": test_swap_orbit_zero();
      "swap_command_cutoff": test_swap_command_cutoff();
      "swap_resync_matching": test_swap_resync_matching();
      "reset_sync_skew": test_reset_sync_skew();
      "deskew_repeat": test_deskew_repeat();
      "align_dead_lane": test_align_dead_lane();
      "align_lane_en": test_align_lane_en();
      "align_resync_end": test_align_resync_end();
      "deskew_clear_repeat": test_deskew_clear_repeat();
      "deskew_short_slot": test_deskew_short_slot();
      "align_restart_edge": test_align_restart_edge();
      "align_window_edge": test_align_window_edge();
      "align_enable_edge": test_align_enable_edge();
      default: upset_run(name);
    endcase
    finish();
  end

endmodule
