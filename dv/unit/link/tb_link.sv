// Link receiver testbench
module tb_link
  import sae_pkg::sae_cfg_t;
  import sae_pkg::sae_build;
  import sae_pkg::MAX_LANES;
  import sae_pkg::PHASE_W;
  import sae_pkg::bx_t;
  import sae_pkg::seq_t;
  import sae_pkg::sae_rd_req_t;
  import sae_pkg::sae_rd_rsp_t;
  import sae_pkg::sae_wr_req_t;
  import sae_pkg::sae_wr_rsp_t;
  import sae_pkg::sae_sched_t;
  import sae_pkg::sae_lane_beat_t;
  import sae_pkg::sae_resp_e;
  import sae_pkg::RESP_OKAY;
  import sae_pkg::RESP_SLVERR;
  import sae_pkg::RESP_DECERR;
  import tb_link_pkg::*;
#(
    parameter int CHANNELS = 64
);

  localparam sae_cfg_t CFG = sae_build(CHANNELS, CHANNELS / 4);
  localparam int N = CHANNELS / 8;
  localparam int MAX_DELAY = 40;
  localparam int WATCHDOG = 200000;
  localparam int TIMEOUT = 50;
  localparam int MISS_LIMIT = 100;
  localparam int HISTORY = 4;
  localparam int LAG = 2;  // the model runs two cycles behind the inputs
  localparam int LINK_RESET_GAPS[4] = '{1, 2, 0, 1};

  // Link register resets
  localparam int LOCK_GOOD_RESET = 4;
  localparam int LOCK_BAD_RESET  = 4;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------

  logic clk = 1'b0;
  // The clock starts after the reset pin has fallen, so every flop sees a reset
  initial begin
    #2;
    forever #1 clk = ~clk;
  end

  logic       rst_pin_n;
  logic [2:0] rst_first_stages;
  logic [2:0] rst_tmr_n;
  logic       rst_core_n;

  for (genvar i = 0; i < 3; i++) begin : g_reset
    sae_reset_sync u_reset_sync (
        .clk         (clk),
        .rst_n       (rst_pin_n),
        .peer_stages ({rst_first_stages[(i+2)%3], rst_first_stages[(i+1)%3]}),
        .first_stage (rst_first_stages[i]),
        .rst_sync_n  (rst_tmr_n[i])
    );
  end

  assign rst_core_n = (rst_tmr_n[0] & rst_tmr_n[1]) | (rst_tmr_n[0] & rst_tmr_n[2]) |
                      (rst_tmr_n[1] & rst_tmr_n[2]);

  logic                                 rd_req_valid;
  logic                                 rd_req_ready;
  sae_rd_req_t                          rd_req;
  logic                                 rd_rsp_valid;
  logic                                 rd_rsp_ready;
  sae_rd_rsp_t                          rd_rsp;
  logic                                 wr_req_valid;
  logic                                 wr_req_ready;
  sae_wr_req_t                          wr_req;
  logic                                 wr_rsp_valid;
  logic                                 wr_rsp_ready;
  sae_wr_rsp_t                          wr_rsp;
  logic           [        N-1:0][15:0] lane_data;
  logic           [        N-1:0]       lane_valid;
  sae_sched_t                           sched;
  logic                                 link_reset;
  logic                                 resync;
  logic           [MAX_LANES-1:0]       cfg_lane_en;
  sae_lane_beat_t [        N-1:0]       lane_beat;
  logic                                 align_req;
  bx_t                                  align_bx;
  logic           [  PHASE_W-1:0]       align_phase;
  logic                                 aligned;
  logic                                 upset;

  sae_link_rx #(
      .CFG     (CFG),
      .rd_req_t(sae_rd_req_t),
      .rd_rsp_t(sae_rd_rsp_t),
      .wr_req_t(sae_wr_req_t),
      .wr_rsp_t(sae_wr_rsp_t)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_core_n),
      .rst_tmr_n   (rst_tmr_n),
      .rd_req_valid(rd_req_valid),
      .rd_req_ready(rd_req_ready),
      .rd_req      (rd_req),
      .rd_rsp_valid(rd_rsp_valid),
      .rd_rsp_ready(rd_rsp_ready),
      .rd_rsp      (rd_rsp),
      .wr_req_valid(wr_req_valid),
      .wr_req_ready(wr_req_ready),
      .wr_req      (wr_req),
      .wr_rsp_valid(wr_rsp_valid),
      .wr_rsp_ready(wr_rsp_ready),
      .wr_rsp      (wr_rsp),
      .lane_data   (lane_data),
      .lane_valid  (lane_valid),
      .sched       (sched),
      .link_reset  (link_reset),
      .resync      (resync),
      .cfg_lane_en (cfg_lane_en),
      .lane_beat   (lane_beat),
      .align_req   (align_req),
      .align_bx    (align_bx),
      .align_phase (align_phase),
      .aligned     (aligned),
      .upset       (upset)
  );

  // ---------------------------------------------------------------------------
  // Test state
  // ---------------------------------------------------------------------------

  int cycle = 0;
  int errors = 0;
  bit verdict_given = 1'b0;

  // Sender and lane faults
  int bx_start;
  int delay[N];
  int bx_shift[N];
  int crc_fault_permille = 0;
  int fault_bx = -1;
  int upsets = 0;
  bit [3:0] upset_value;
  int link_reset_cycle = -1;
  int resync_cycle = -1;
  bit [N-1:0] fault_lanes = '1;
  int retries = 0;
  int lost_permille = 0;
  int crc_time[N][4096];
  int odd_lane = -1;
  int odd_frame = -1;
  bit [N-1:0] dead_lanes = '0;
  int bad_from = -1;
  int bad_until = -1;

  // Schedule
  int s_phase;
  int s_bx;
  int s_seq;
  bit s_run;
  bit move_pending;
  int v_phase;
  int v_bx;

  // Model inputs, kept for LAG cycles
  typedef struct {
    bit        live;
    bit [15:0] data[N];
    bit        valid[N];
    int        bx;
    int        seq;
  } word_history_t;

  word_history_t history           [HISTORY];

  // Lane models and expected beats
  lane_ref       lanes             [      N];
  beat_t         expected          [HISTORY] [N];
  int            lock_good_reg;
  int            lock_bad_reg;
  int            commits = 0;
  int            beats_checked = 0;

  // Alignment model
  typedef enum {
    AL_WAIT,
    AL_SEEK,
    AL_MEASURE,
    AL_IDLE
  } align_state_e;

  align_state_e         al_state;
  bit           [N-1:0] al_members;
  bit           [N-1:0] al_arrived;
  int                   al_target;
  int                   al_arrival            [N];
  int                   al_first;
  int                   al_seek;
  int                   al_latest;
  bit                   al_aligned;
  int                   al_offset             [N];
  bit                   al_window             [N];
  int                   exp_pulse_cycle = -1;
  int                   exp_pulse_bx;
  int                   exp_pulse_phase;
  int                   pulses = 0;
  int                   last_pulse_cycle = -1;

  // Checks of the moved schedule
  bit                   check_last = 0;
  bit           [N-1:0] last_members;
  int                   last_checked = 0;

  // Slow-control scoreboard
  typedef struct {
    bit [31:0] data;
    sae_resp_e resp;
  } rd_expect_t;

  rd_expect_t rd_expect              [$];
  sae_resp_e  wr_expect              [$];
  bit         first_access_armed = 0;
  int         first_accesses = 0;
  int         reads_checked = 0;
  bit         prev_rst_core_n = 0;
  longint     total_crc_err = 0;
  longint     total_lock_loss = 0;
  longint     total_align_err = 0;
  int         clears = 0;
  int         crc_event_cycle[N];
  int         loss_event_cycle[N];
  int         align_event_cycle[N];
  int         write_cycle = -1;

  task automatic fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, msg);
    if (verdict_given) begin
      $display("RESULT: FAIL");
      $fatal(1, "error after the verdict");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sender
  // ---------------------------------------------------------------------------

  function automatic bit [15:0] energy_of(int lane, int n, int k);
    bit [31:0] x;
    x = 32'(n) * 32'd2654435761 ^ 32'(lane * 97 + k * 7919);
    x = x ^ (x >> 13);
    x = x * 32'd1274126177;
    return x[15:0] ^ x[31:16];
  endfunction

  function automatic bit [15:0] word_of(int lane, int n, int k);
    bit [15:0] crc;
    int        bx;
    bx = (bx_start + n + bx_shift[lane]) % ORBIT_LEN;
    if (lane == odd_lane && n == odd_frame) bx = (bx + 7) % ORBIT_LEN;
    if (k == 0) return {4'hA, 12'(bx)};
    if (k <= 8) return energy_of(lane, n, k);
    crc = crc_step(16'hFFFF, {4'hA, 12'(bx)});
    for (int w = 1; w <= 8; w++) crc = crc_step(crc, energy_of(lane, n, w));
    return crc;
  endfunction

  // ---------------------------------------------------------------------------
  // Models
  // ---------------------------------------------------------------------------

  function automatic int good_needed();
    return lock_good_reg == 0 ? 1 : lock_good_reg;
  endfunction

  function automatic int bad_needed();
    return lock_bad_reg == 0 ? 1 : lock_bad_reg;
  endfunction

  function automatic bit [N-1:0] locked_mask();
    bit [N-1:0] mask;
    for (int l = 0; l < N; l++) mask[l] = lanes[l].shows_locked();
    return mask;
  endfunction

  function automatic bit [N-1:0] window_mask();
    bit [N-1:0] mask;
    for (int l = 0; l < N; l++) mask[l] = al_window[l];
    return mask;
  endfunction

  function automatic void model_reset();
    for (int l = 0; l < N; l++) begin
      lanes[l].reset();
      al_offset[l] = 0;
      al_window[l] = 0;
    end
    for (int h = 0; h < HISTORY; h++) begin
      history[h].live = 0;
      for (int l = 0; l < N; l++) expected[h][l] = '{default: 0};
    end
    lock_good_reg   = LOCK_GOOD_RESET;
    lock_bad_reg    = LOCK_BAD_RESET;
    al_state        = AL_WAIT;
    al_aligned      = 0;
    al_arrived      = '0;
    exp_pulse_cycle = -1;
    rd_expect.delete();
    wr_expect.delete();
  endfunction

  // Alignment on the frame ends of one input cycle. The enables and the lock
  // states are those of the cycle in which these frame ends reach the design.
  function automatic void align_step(int word_cycle, frame_event_t events[N],
                                     bit [N-1:0] locked_before);
    bit [N-1:0] enabled;
    bit         done;
    int         k;
    enabled = N'(cfg_lane_en);

    // A member disabled before its frame B leaves for good
    if (al_state == AL_SEEK || al_state == AL_MEASURE) begin
      al_members &= enabled | al_arrived;
      if (al_members == '0) al_state = AL_WAIT;
    end

    if (al_state == AL_WAIT && enabled != '0 && (enabled & ~locked_before) == '0) begin
      al_members = enabled;
      al_state   = AL_SEEK;
    end

    case (al_state)
      AL_SEEK: begin
        for (int l = N - 1; l >= 0; l--) begin
          if (al_members[l] && events[l].done && events[l].intact && events[l].locked) begin
            al_target = (events[l].bx + 5) % ORBIT_LEN;
            al_state  = AL_MEASURE;
            al_seek   = word_cycle;
          end
        end
        al_arrived = '0;
      end

      AL_MEASURE: begin
        for (int l = 0; l < N; l++) begin
          if (al_members[l] && !al_arrived[l] && events[l].done && events[l].intact &&
              events[l].locked && events[l].bx == al_target) begin
            if (al_arrived == '0) al_first = word_cycle;
            al_arrival[l] = word_cycle;
            al_latest     = word_cycle;
          end
        end
        for (int l = 0; l < N; l++) begin
          if (al_members[l] && events[l].done && events[l].intact && events[l].locked &&
              events[l].bx == al_target)
            al_arrived[l] = 1;
        end
        // Frame B never came: start again from a new first frame
        if (al_arrived == '0 && word_cycle == al_seek + 1 + MISS_LIMIT) begin
          al_state = AL_SEEK;
          retries++;
        end
        done = al_arrived == al_members || (al_arrived != '0 && word_cycle == al_first + TIMEOUT);
        if (done) begin
          for (int l = 0; l < N; l++) begin
            al_offset[l] = al_arrived[l] ? al_latest - al_arrival[l] : 255;
            al_window[l] = al_arrived[l] && al_offset[l] <= MAX_LEAD * 10;
          end
          exp_pulse_cycle = word_cycle + BEAT_LAG;
          k               = exp_pulse_cycle - al_latest;
          exp_pulse_phase = (9 + k) % 10;
          exp_pulse_bx    = (al_target + (9 + k) / 10) % ORBIT_LEN;
          al_aligned      = 1;
          al_state        = AL_IDLE;
        end
      end

      default: ;
    endcase
  endfunction

  // Expected read data from the specification's register table
  function automatic rd_expect_t read_expect(bit [15:0] addr);
    rd_expect_t e;
    int         offset;
    int         lane;
    int         index;
    e      = '{data: '0, resp: RESP_DECERR};
    offset = int'(addr) - 'h1000;
    if (offset == 'h000) e = '{data: 32'(lock_good_reg), resp: RESP_OKAY};
    else if (offset == 'h004) e = '{data: 32'(lock_bad_reg), resp: RESP_OKAY};
    else if (offset == 'h008) begin
      e.data = {15'd0, al_aligned, 8'(window_mask()), 8'(locked_mask())};
      e.resp = RESP_OKAY;
    end else if (offset >= 'h100 && offset < 'h100 + 'h20 * N) begin
      lane   = (offset - 'h100) / 'h20;
      index  = (offset - 'h100) % 'h20;
      e.resp = RESP_OKAY;
      case (index)
        'h00: e.data = {30'd0, al_window[lane], lanes[lane].shows_locked()};
        'h04: e.data = 32'(lanes[lane].crc_err);
        'h08: e.data = 32'(lanes[lane].lock_loss);
        'h0C: e.data = 32'(lanes[lane].align_err);
        'h10: e.data = 32'(al_offset[lane]);
        default: e.resp = RESP_DECERR;
      endcase
    end
    return e;
  endfunction

  // Write effects, applied after the model step of the same cycle
  function automatic sae_resp_e write_apply(bit [15:0] addr, bit [31:0] data, bit [3:0] strb);
    int offset;
    int lane;
    int index;
    offset = int'(addr) - 'h1000;
    if (offset == 'h000 || offset == 'h004) begin
      if (strb[0]) begin
        if (offset == 'h000) lock_good_reg = int'(data[3:0]);
        else lock_bad_reg = int'(data[3:0]);
      end
      return RESP_OKAY;
    end
    if (offset == 'h008) return RESP_SLVERR;
    if (offset >= 'h100 && offset < 'h100 + 'h20 * N) begin
      lane  = (offset - 'h100) / 'h20;
      index = (offset - 'h100) % 'h20;
      case (index)
        'h00, 'h10: return RESP_SLVERR;
        'h04: begin
          clears += lanes[lane].crc_err != 0;
          lanes[lane].crc_err = 0;
          return RESP_OKAY;
        end
        'h08: begin
          clears += lanes[lane].lock_loss != 0;
          lanes[lane].lock_loss = 0;
          return RESP_OKAY;
        end
        'h0C: begin
          lanes[lane].align_err = 0;
          return RESP_OKAY;
        end
        default: return RESP_DECERR;
      endcase
    end
    return RESP_DECERR;
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle process: checks, models, schedule and lane stimulus
  // ---------------------------------------------------------------------------

  initial begin
    for (int l = 0; l < N; l++) lanes[l] = new();
    model_reset();
  end

  always @(posedge clk) begin
    int                   word_cycle;
    int                   slot;
    int                   latest;
    int                   w;
    int                   n;
    int                   frame_bx;
    bit           [ 15:0] word;
    bit           [N-1:0] resync_members;
    frame_event_t         events         [N];
    beat_t                beat;
    bit                   crc_event;
    bit                   align_event;
    bit                   loss_event;
    rd_expect_t           rd_e;
    bit           [N-1:0] locked_before;

    if (cycle > WATCHDOG) begin
      $display("ERROR watchdog at cycle %0d", cycle);
      $display("RESULT: FAIL");
      $fatal(1, "watchdog");
    end

    slot = cycle % HISTORY;

    if (!rst_core_n) begin
      // Reset: outputs quiet, models restart. A flop whose reset input starts
      // low only clears at the first edge, so the first cycle is not checked.
      if (cycle > 0) begin
        for (int l = 0; l < N; l++) begin
          if (lane_beat[l].energy_valid || lane_beat[l].commit) fail("beat during reset");
        end
        if (align_req || aligned || rd_req_ready || wr_req_ready)
          fail("output active during reset");
      end
      model_reset();
    end else begin
      // Beats against the model
      for (int l = 0; l < N; l++) begin
        beat = expected[slot][l];
        if (lane_beat[l].energy_valid != beat.energy_valid || lane_beat[l].commit != beat.commit) begin
          fail($sformatf(
               "lane %0d beat kind %0d/%0d, expected %0d/%0d",
               l,
               lane_beat[l].energy_valid,
               lane_beat[l].commit,
               beat.energy_valid,
               beat.commit
               ));
        end else if (beat.energy_valid) begin
          beats_checked++;
          if (int'(lane_beat[l].word) != beat.word || int'(lane_beat[l].energy) != beat.energy ||
              int'(lane_beat[l].slot) != beat.slot || int'(lane_beat[l].bx) != beat.bx)
            fail($sformatf("lane %0d energy beat %p, expected %p", l, lane_beat[l], beat));
        end else if (beat.commit) begin
          commits++;
          if (int'(lane_beat[l].slot) != beat.slot || int'(lane_beat[l].bx) != beat.bx)
            fail($sformatf(
                 "lane %0d commit slot %0d bx %0d, expected slot %0d bx %0d",
                 l,
                 lane_beat[l].slot,
                 lane_beat[l].bx,
                 beat.slot,
                 beat.bx
                 ));
        end
        expected[slot][l] = '{default: 0};
      end

      // Alignment request
      if (align_req) begin
        pulses++;
        last_pulse_cycle = cycle;
        $display("cycle %0d: align_req bx %0d phase %0d, offsets %p", cycle, align_bx, align_phase,
                 al_offset);
        if (exp_pulse_cycle != cycle)
          fail($sformatf("align_req at %0d, expected at %0d", cycle, exp_pulse_cycle));
        else if (int'(align_bx) != exp_pulse_bx || int'(align_phase) != exp_pulse_phase)
          fail($sformatf(
               "align_req bx %0d phase %0d, expected bx %0d phase %0d",
               align_bx,
               align_phase,
               exp_pulse_bx,
               exp_pulse_phase
               ));
        exp_pulse_cycle = -1;
      end else if (exp_pulse_cycle == cycle) begin
        fail("align_req missing");
        exp_pulse_cycle = -1;
      end
      if (aligned != al_aligned && exp_pulse_cycle != cycle)
        fail($sformatf("aligned %0d, expected %0d", aligned, al_aligned));

      // The latest member lane's CRC word falls at phase 9
      if (check_last && sched.last) begin
        latest = -1;
        for (int l = 0; l < N; l++) begin
          if (last_members[l] && crc_time[l][sched.bx] > latest) latest = crc_time[l][sched.bx];
        end
        last_checked++;
        if (latest != cycle)
          fail($sformatf(
               "crossing %0d: latest CRC word at %0d, phase 9 at %0d", sched.bx, latest, cycle));
      end

      // Slow-control requests, answered from the model state of this cycle
      if (rd_req_valid && rd_req_ready) begin
        if (first_access_armed) begin
          first_accesses++;
          if (prev_rst_core_n) fail("first read not accepted in the first cycle after reset");
        end
        rd_expect.push_back(read_expect(rd_req.addr));
      end
      if (rd_rsp_valid && rd_rsp_ready) begin
        if (rd_expect.size() == 0) fail("unexpected read response");
        else begin
          rd_e = rd_expect.pop_front();
          reads_checked++;
          if (rd_rsp.resp != rd_e.resp || (rd_e.resp == RESP_OKAY && rd_rsp.data != rd_e.data))
            fail($sformatf(
                 "read data %08h resp %0d, expected %08h resp %0d",
                 rd_rsp.data,
                 rd_rsp.resp,
                 rd_e.data,
                 rd_e.resp
                 ));
        end
      end
      if (wr_rsp_valid && wr_rsp_ready) begin
        if (wr_expect.size() == 0) fail("unexpected write response");
        else if (wr_rsp.resp != wr_expect.pop_front())
          fail($sformatf("write resp %0d", wr_rsp.resp));
      end

      // Model step on the words of two cycles ago
      word_cycle = cycle - LAG;
      locked_before = locked_mask();
      if (resync) resync_members = N'(cfg_lane_en) & locked_before;
      if (history[word_cycle%HISTORY].live) begin
        for (int l = 0; l < N; l++) begin
          lanes[l].step(history[word_cycle%HISTORY].data[l], history[word_cycle%HISTORY].valid[l],
                        history[word_cycle%HISTORY].bx, history[word_cycle%HISTORY].seq,
                        good_needed(), bad_needed(), beat, events[l], crc_event, align_event,
                        loss_event);
          expected[(word_cycle+BEAT_LAG)%HISTORY][l] = beat;
          if (crc_event) crc_event_cycle[l] = cycle;
          if (align_event) align_event_cycle[l] = cycle;
          if (loss_event) loss_event_cycle[l] = cycle;
        end
        align_step(word_cycle, events, locked_before);
      end
      if (link_reset) begin
        for (int l = 0; l < N; l++) lanes[l].link_reset();
        al_state   = AL_WAIT;
        al_aligned = 0;
        al_arrived = '0;
      end else if (resync) begin
        al_members = resync_members;
        al_arrived = '0;
        al_state   = resync_members == '0 ? AL_WAIT : AL_SEEK;
        al_aligned = 0;
      end

      if (wr_req_valid && wr_req_ready) begin
        if (first_access_armed) begin
          first_accesses++;
          if (prev_rst_core_n) fail("first write not accepted in the first cycle after reset");
        end
        wr_expect.push_back(write_apply(wr_req.addr, wr_req.data, wr_req.strb));
        write_cycle = cycle;
      end
      if (first_accesses >= 2) first_access_armed = 0;
    end

    prev_rst_core_n = rst_core_n;

    // Record this cycle's inputs for the model
    history[cycle%HISTORY].live = rst_core_n;
    history[cycle%HISTORY].bx = int'(sched.bx);
    history[cycle%HISTORY].seq = int'(sched.seq);
    for (int l = 0; l < N; l++) begin
      history[cycle%HISTORY].data[l]  = lane_data[l];
      history[cycle%HISTORY].valid[l] = lane_valid[l];
    end
    if (!rst_core_n) begin
      for (int h = 0; h < HISTORY; h++) history[h].live = 0;
    end

    // Schedule for the next cycle, moved as an alignment asks
    if (!rst_core_n) begin
      s_phase      = 0;
      s_bx         = 0;
      s_seq        = 0;
      s_run        = 1;
      move_pending = 0;
    end else begin
      if (align_req) begin
        move_pending = 1;
        v_phase      = int'(align_phase);
        v_bx         = int'(align_bx);
      end
      if (move_pending) begin
        if (v_phase == 9) begin
          v_phase = 0;
          v_bx    = bx_next(v_bx);
        end else v_phase++;
      end
      if (s_run && s_phase != 9) s_phase++;
      else if (move_pending) begin
        if (v_phase == 0) begin
          s_run        = 1;
          s_phase      = 0;
          s_bx         = v_bx;
          s_seq        = (s_seq + 1) % 8;
          move_pending = 0;
        end else begin
          s_run   = 0;
          s_phase = 9;
        end
      end else begin
        s_phase = 0;
        s_bx    = bx_next(s_bx);
        s_seq   = (s_seq + 1) % 8;
        s_run   = 1;
      end
    end
    sched <= '{
        run: s_run,
        phase: 4'(s_phase),
        last: s_run && s_phase == 9,
        realign: 1'b0,
        bx: 12'(s_bx),
        seq: 3'(s_seq),
        orbit: '0,
        slot: 3'(s_seq),
        short_end: 1'b0,
        short_period: 1'b0
    };

    // Lane words of the next cycle
    for (int l = 0; l < N; l++) begin
      w = cycle + 1 - delay[l];
      if (w < 0) begin
        lane_data[l]  <= 16'h0000;
        lane_valid[l] <= 1'b1;
      end else begin
        n        = w / 10;
        frame_bx = (bx_start + n + bx_shift[l]) % ORBIT_LEN;
        word     = word_of(l, n, w % 10);
        if (w % 10 == 9) begin
          crc_time[l][frame_bx] = cycle + 1;
          if ($urandom_range(999) < crc_fault_permille || (frame_bx == fault_bx && fault_lanes[l]) ||
              (cycle + 1 >= bad_from && cycle + 1 < bad_until))
            word[$urandom_range(15)] ^= 1'b1;
        end
        lane_data[l]  <= dead_lanes[l] ? 16'h0000 : word;
        lane_valid[l] <= !dead_lanes[l] && $urandom_range(999) >= lost_permille;
      end
    end

    if (upset && rst_core_n) upsets++;
    link_reset   <= cycle + 1 == link_reset_cycle;
    resync       <= cycle + 1 == resync_cycle;
    rd_rsp_ready <= $urandom_range(3) != 0;
    wr_rsp_ready <= $urandom_range(3) != 0;

    cycle++;
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic csr_read(bit [15:0] addr);
    rd_req_valid <= 1'b1;
    rd_req.addr  <= addr;
    do @(posedge clk); while (!(rd_req_valid && rd_req_ready));
    rd_req_valid <= 1'b0;
    do @(posedge clk); while (!(rd_rsp_valid && rd_rsp_ready));
  endtask

  task automatic csr_write(bit [15:0] addr, bit [31:0] data, bit [3:0] strb);
    wr_req_valid <= 1'b1;
    wr_req.addr  <= addr;
    wr_req.data  <= data;
    wr_req.strb  <= strb;
    do @(posedge clk); while (!(wr_req_valid && wr_req_ready));
    wr_req_valid <= 1'b0;
    do @(posedge clk); while (!(wr_rsp_valid && wr_rsp_ready));
  endtask

  task automatic read_all();
    csr_read(16'h1000);
    csr_read(16'h1004);
    csr_read(16'h1008);
    for (int l = 0; l < N; l++) begin
      for (int r = 0; r <= 'h10; r += 4) csr_read(16'('h1100 + l * 'h20 + r));
    end
  endtask

  task automatic wait_pulse(int limit);
    int start;
    start = pulses;
    for (int i = 0; i < limit && pulses == start; i++) @(posedge clk);
    if (pulses == start) fail($sformatf("no alignment, model state %s", al_state.name()));
    wait_cycles(4);
  endtask

  // The command is high in cycle at, or in the next free cycle
  task automatic fast_command(bit is_link_reset, int at = 0);
    if (at <= cycle + 1) at = cycle + 2;
    if (is_link_reset) link_reset_cycle = at;
    else resync_cycle = at;
    while (cycle <= at) @(posedge clk);
  endtask

  // Steady phase-9 check over the lanes measured by the last alignment
  task automatic watch_last(bit on);
    if (on) begin
      // Let the period running at the move end first
      wait_cycles(25);
      for (int l = 0; l < N; l++) last_members[l] = al_offset[l] != 255;
    end
    check_last = on;
  endtask

  // Cycle in which lane l's CRC word of crossing bx is on the lane, for the
  // frame nearest to now
  function automatic int crc_cycle(int l, int bx);
    int frame;
    int ahead;
    frame = (cycle - delay[l]) / 10;
    ahead = (bx - (bx_start + frame + bx_shift[l]) % ORBIT_LEN + 2 * ORBIT_LEN) % ORBIT_LEN;
    if (ahead > ORBIT_LEN / 2) ahead -= ORBIT_LEN;
    return 10 * (frame + ahead) + 9 + delay[l];
  endfunction

  // First cycle after the given one in which a frame end of lane l reaches the
  // alignment
  function automatic int next_verdict(int l, int after);
    int at;
    at = after + 1;
    while ((at - LAG - 9 - delay[l]) % 10 != 0) at++;
    return at;
  endfunction

  // Cycle in which the alignment sees the latest member's frame B
  function automatic int last_frame_b();
    int latest;
    latest = -1;
    for (int l = 0; l < N; l++) begin
      if (al_members[l] && crc_cycle(l, al_target) + LAG > latest)
        latest = crc_cycle(l, al_target) + LAG;
    end
    return latest;
  endfunction

  // The enables change in cycle at, as the design and the model see them.
  // They are written at a falling edge, clear of the cycle process.
  task automatic lane_en_at(int at, bit [N-1:0] mask);
    if (clk) @(negedge clk);
    while (cycle < at) @(negedge clk);
    if (cycle != at) fail($sformatf("enables due in cycle %0d changed in %0d", at, cycle));
    cfg_lane_en = MAX_LANES'(mask);
  endtask

  task automatic wait_measure();
    do @(negedge clk); while (al_state != AL_MEASURE);
  endtask

  task automatic expect_left_out(int l, string what);
    if (al_offset[l] != 255 || al_window[l] || !al_aligned)
      fail($sformatf("%s: lane %0d offset %0d window %0d, aligned %0d", what, l, al_offset[l],
                     al_window[l], al_aligned));
  endtask

  task automatic section(string name);
    $display("cycle %0d: %s, %0d errors so far", cycle, name, errors);
  endtask

  task automatic set_lock_counts(int good, int bad);
    csr_write(16'h1000, 32'(good), 4'h1);
    csr_write(16'h1004, 32'(bad), 4'h1);
  endtask

  task automatic set_delays();
    for (int l = 0; l < N; l++) delay[l] = $urandom_range(MAX_DELAY);
    delay[0]   = 0;
    delay[N-1] = MAX_DELAY;
  endtask

  task automatic reset_pulse(int low_cycles);
    @(posedge clk);
    rst_pin_n <= 1'b0;
    wait_cycles(low_cycles);
    // The first accesses are pending when the reset releases
    first_access_armed = 1;
    first_accesses     = 0;
    rd_req_valid <= 1'b1;
    rd_req.addr  <= 16'h1000;
    wr_req_valid <= 1'b1;
    wr_req.addr  <= 16'h1004;
    wr_req.data  <= 32'h3;
    wr_req.strb  <= 4'h1;
    rst_pin_n    <= 1'b1;
    fork
      begin
        do @(posedge clk); while (!(rd_req_valid && rd_req_ready));
        rd_req_valid <= 1'b0;
      end
      begin
        do @(posedge clk); while (!(wr_req_valid && wr_req_ready));
        wr_req_valid <= 1'b0;
      end
    join
    wait_cycles(8);
    if (first_accesses != 2) fail("first accesses after reset not seen");
  endtask

  // ---------------------------------------------------------------------------
  // Counter saturation
  // ---------------------------------------------------------------------------

  localparam bit [31:0] FULL = 32'hFFFF_FFFF;
  localparam int COUNT_LANE = 1;
  localparam int KIND_CRC = 0;
  localparam int KIND_LOSS = 1;
  localparam int KIND_ALIGN = 2;

  bit [31:0] deposit_value;

  function automatic string kind_name(int kind);
    case (kind)
      KIND_CRC:  return "CRC_ERR";
      KIND_LOSS: return "LOCK_LOSS";
      default:   return "ALIGN_ERR";
    endcase
  endfunction

  function automatic bit [15:0] counter_addr(int kind);
    return 16'('h1104 + COUNT_LANE * 'h20 + 4 * kind);
  endfunction

  // All three copies at one falling edge, in the design and in the model
  task automatic preload(int kind, bit [31:0] value);
    @(negedge clk);
    deposit_value = value;
    case (kind)
      KIND_CRC: begin
        force u_dut.u_regs.g_lane[COUNT_LANE].g_count[0].u_count.copy0 = deposit_value;
        force u_dut.u_regs.g_lane[COUNT_LANE].g_count[0].u_count.copy1 = deposit_value;
        force u_dut.u_regs.g_lane[COUNT_LANE].g_count[0].u_count.copy2 = deposit_value;
        release u_dut.u_regs.g_lane[COUNT_LANE].g_count[0].u_count.copy0;
        release u_dut.u_regs.g_lane[COUNT_LANE].g_count[0].u_count.copy1;
        release u_dut.u_regs.g_lane[COUNT_LANE].g_count[0].u_count.copy2;
        lanes[COUNT_LANE].crc_err = value;
      end
      KIND_LOSS: begin
        force u_dut.u_regs.g_lane[COUNT_LANE].g_count[1].u_count.copy0 = deposit_value;
        force u_dut.u_regs.g_lane[COUNT_LANE].g_count[1].u_count.copy1 = deposit_value;
        force u_dut.u_regs.g_lane[COUNT_LANE].g_count[1].u_count.copy2 = deposit_value;
        release u_dut.u_regs.g_lane[COUNT_LANE].g_count[1].u_count.copy0;
        release u_dut.u_regs.g_lane[COUNT_LANE].g_count[1].u_count.copy1;
        release u_dut.u_regs.g_lane[COUNT_LANE].g_count[1].u_count.copy2;
        lanes[COUNT_LANE].lock_loss = value;
      end
      default: begin
        force u_dut.u_regs.g_lane[COUNT_LANE].g_count[2].u_count.copy0 = deposit_value;
        force u_dut.u_regs.g_lane[COUNT_LANE].g_count[2].u_count.copy1 = deposit_value;
        force u_dut.u_regs.g_lane[COUNT_LANE].g_count[2].u_count.copy2 = deposit_value;
        release u_dut.u_regs.g_lane[COUNT_LANE].g_count[2].u_count.copy0;
        release u_dut.u_regs.g_lane[COUNT_LANE].g_count[2].u_count.copy1;
        release u_dut.u_regs.g_lane[COUNT_LANE].g_count[2].u_count.copy2;
        lanes[COUNT_LANE].align_err = value;
      end
    endcase
  endtask

  task automatic read_counter(int kind, output bit [31:0] data);
    rd_req_valid <= 1'b1;
    rd_req.addr  <= counter_addr(kind);
    do @(posedge clk); while (!(rd_req_valid && rd_req_ready));
    rd_req_valid <= 1'b0;
    do @(posedge clk); while (!(rd_rsp_valid && rd_rsp_ready));
    data = rd_rsp.data;
  endtask

  task automatic expect_count(int kind, bit [31:0] value, string what);
    bit [31:0] data;
    read_counter(kind, data);
    if (data != value)
      fail($sformatf("lane %0d %s %s: read %h, expected %h", COUNT_LANE, kind_name(kind), what,
                     data, value));
  endtask

  // One bad frame (CRC flip) or one frame out of the window (BX moved by 7) on
  // the counted lane. The frame is one whose first word is not yet on the lane,
  // so the whole frame carries the moved BX. Its frame end is counted LAG
  // cycles after its CRC word is on the lane. With clear set, a write to the
  // counter is taken in that cycle.
  task automatic lane_event(int kind, bit clear);
    int frame;
    int counted;
    int seen;
    @(negedge clk);
    frame   = (cycle + 3 - delay[COUNT_LANE] + 9) / 10;
    counted = 10 * frame + 9 + delay[COUNT_LANE] + LAG;
    if (kind == KIND_ALIGN) begin
      odd_lane  = COUNT_LANE;
      odd_frame = frame;
    end else begin
      fault_lanes = '0;
      fault_lanes[COUNT_LANE] = 1'b1;
      fault_bx = (bx_start + frame + bx_shift[COUNT_LANE]) % ORBIT_LEN;
    end
    while (cycle != counted) @(negedge clk);
    if (clear) begin
      wr_req_valid = 1'b1;
      wr_req.addr  = counter_addr(kind);
      wr_req.data  = FULL;
      wr_req.strb  = 4'hF;
      do @(posedge clk); while (!(wr_req_valid && wr_req_ready));
      wr_req_valid <= 1'b0;
      do @(posedge clk); while (!(wr_rsp_valid && wr_rsp_ready));
      if (write_cycle != counted)
        fail($sformatf("%s clear taken in cycle %0d, the frame end in %0d", kind_name(kind),
                       write_cycle, counted));
    end
    wait_cycles(40);
    fault_bx    = -1;
    fault_lanes = '1;
    odd_lane    = -1;
    case (kind)
      KIND_CRC:  seen = crc_event_cycle[COUNT_LANE];
      KIND_LOSS: seen = loss_event_cycle[COUNT_LANE];
      default:   seen = align_event_cycle[COUNT_LANE];
    endcase
    if (seen != counted)
      fail($sformatf("%s event of the model in cycle %0d, expected in %0d", kind_name(kind), seen,
                     counted));
  endtask

  task automatic saturate_counter(int kind);
    bit [31:0] value;
    value = FULL - 2;
    preload(kind, value);
    expect_count(kind, value, "after the preload");
    repeat (4) begin
      lane_event(kind, 1'b0);
      if (value != FULL) value++;
      expect_count(kind, value, "stepping to the limit");
    end

    csr_write(counter_addr(kind), FULL, 4'hF);
    expect_count(kind, 0, "after a write");

    preload(kind, FULL);
    lane_event(kind, 1'b1);
    expect_count(kind, 0, "after a write that met a count");

    lane_event(kind, 1'b0);
    expect_count(kind, 1, "after the clear");
    lane_event(kind, 1'b0);
    expect_count(kind, 2, "after the clear");
  endtask

  initial begin
    int         seed;
    int         at;
    int         start;
    int         late;
    int         dead;
    int         crc_word;
    bit [N-1:0] all_lanes;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    rst_pin_n    = 1'b1;
    rd_req_valid = 1'b0;
    wr_req_valid = 1'b0;
    rd_req       = '0;
    wr_req       = '0;
    rd_rsp_ready = 1'b1;
    wr_rsp_ready = 1'b1;
    link_reset   = 1'b0;
    resync       = 1'b0;
    cfg_lane_en  = MAX_LANES'((1 << N) - 1);
    lane_data    = '0;
    lane_valid   = '0;
    sched        = '0;
    bx_start     = ORBIT_LEN - 150;
    for (int l = 0; l < N; l++) bx_shift[l] = 0;
    set_delays();
    $display("delays %p", delay);

    // Reset, with a read and a write waiting for the first cycle
    #1 rst_pin_n = 1'b0;
    wait_cycles(3);
    reset_pulse(3);
    wait_pulse(2000);
    read_all();

    // Traffic with CRC faults and lost words
    watch_last(1);
    crc_fault_permille = 30;
    lost_permille      = 2;
    for (int i = 0; i < 6; i++) begin
      wait_cycles(300);
      read_all();
    end
    crc_fault_permille = 0;
    lost_permille      = 0;
    wait_cycles(200);
    read_all();

    // Slips in both directions, then relock
    watch_last(0);
    delay[1] -= (delay[1] > 0) ? 1 : -1;
    wait_cycles(37);
    delay[N-1] += 1;
    wait_cycles(600);
    read_all();

    // Register checks
    csr_write(16'h1000, 32'h2, 4'h0);
    csr_read(16'h1000);
    csr_write(16'h1000, 32'h2, 4'h1);
    csr_write(16'h1004, 32'h0, 4'h1);
    csr_read(16'h1000);
    csr_read(16'h1004);
    csr_write(16'h1008, 32'h0, 4'hF);
    csr_write(16'h1100, 32'h0, 4'hF);
    csr_write(16'h1110, 32'h0, 4'hF);
    csr_write(16'h100C, 32'h0, 4'hF);
    csr_write(16'h1114, 32'h0, 4'hF);
    csr_read(16'h100C);
    csr_read(16'h1114);
    csr_read(16'h13FC);
    csr_read(16'('h1100 + N * 'h20));
    csr_write(16'('h1104 + N * 'h20), 32'h0, 4'hF);
    csr_read(16'h1001);

    // One lost word now unlocks, two good frames relock
    lost_permille = 20;
    wait_cycles(300);
    lost_permille = 0;
    wait_cycles(200);
    read_all();
    csr_write(16'h1000, 32'h4, 4'h1);
    csr_write(16'h1004, 32'h4, 4'h1);

    // Counter clears
    for (int l = 0; l < N; l++) begin
      csr_write(16'('h1104 + l * 'h20), 32'h0, 4'hF);
      csr_write(16'('h1108 + l * 'h20), 32'h0, 4'hF);
    end
    wait_cycles(5);
    read_all();

    // A lane whose sender runs seven crossings ahead lands outside the window
    bx_shift[2%N] = 7;
    wait_cycles(400);
    read_all();
    bx_shift[2%N] = 0;
    wait_cycles(400);
    read_all();

    // Resync while lane 3 is in hunt after a jump
    delay[3%N] = (delay[3%N] + 5) % (MAX_DELAY + 1);
    wait_cycles(70);
    fast_command(0);
    wait_pulse(2000);
    read_all();
    watch_last(1);
    wait_cycles(1000);
    read_all();

    // Link-reset in mid-traffic with one lane disabled
    watch_last(0);
    set_delays();
    $display("delays %p", delay);
    cfg_lane_en[N-2] = 1'b0;
    wait_cycles(13);
    fast_command(1);
    wait_pulse(4000);
    read_all();
    cfg_lane_en[N-2] = 1'b1;
    watch_last(1);
    wait_cycles(500);
    read_all();

    // Global reset in mid-traffic
    watch_last(0);
    wait_cycles($urandom_range(20));
    reset_pulse(2 + $urandom_range(3));
    wait_pulse(4000);
    read_all();
    watch_last(1);

    // Resync aimed across the orbit wrap
    while (((cycle - delay[0]) / 10 + bx_start) % ORBIT_LEN != ORBIT_LEN - 4) @(posedge clk);
    watch_last(0);
    fast_command(0);
    wait_pulse(2000);
    read_all();
    watch_last(1);
    wait_cycles(2000);
    read_all();

    // Frame B lost on every lane: the measurement starts again
    watch_last(0);
    fast_command(0);
    while (al_state != AL_MEASURE) @(posedge clk);
    fault_bx = al_target;
    wait_pulse(3000);
    fault_bx = -1;
    read_all();
    watch_last(1);
    wait_cycles(500);
    read_all();

    // A member lane without frame B is left out at the timeout
    watch_last(0);
    fault_lanes = '0;
    fault_lanes[N-1] = 1'b1;
    fast_command(0);
    while (al_state != AL_MEASURE) @(posedge clk);
    fault_bx = al_target;
    wait_pulse(3000);
    fault_bx    = -1;
    fault_lanes = '1;
    read_all();

    // Timeout edge: 50 cycles after the first lane is in, 51 is out
    delay[0]   = 0;
    delay[N-2] = TIMEOUT + 1;
    delay[N-1] = TIMEOUT;
    wait_cycles(400);
    fast_command(0, (cycle / 10 + 2) * 10);
    wait_pulse(3000);
    read_all();
    if (al_offset[0] != TIMEOUT || al_window[0] || al_offset[N-1] != 0 || al_offset[N-2] != 255)
      fail($sformatf("timeout edge offsets %p", al_offset));

    // Back to a spread inside the window
    set_delays();
    wait_cycles(400);
    fast_command(0);
    wait_pulse(3000);
    read_all();
    watch_last(1);
    wait_cycles(300);
    read_all();

    // One upset copy of a lane's word position is voted out and repaired
    upsets = 0;
    @(negedge clk);
    upset_value = u_dut.g_lane[0].u_lane.u_pos.copy1 ^ 4'h1;
    force u_dut.g_lane[0].u_lane.u_pos.copy1 = upset_value;
    @(negedge clk);
    release u_dut.g_lane[0].u_lane.u_pos.copy1;
    wait_cycles(200);
    // The forced copy is held over one edge, so the mismatch lasts one or two cycles
    if (upsets < 1 || upsets > 2) fail($sformatf("upset seen in %0d cycles", upsets));
    read_all();

    // Counters of one lane preloaded near the limit. A lock-loss event needs a
    // single bad frame to unlock, and one good frame relocks the lane for the next.
    watch_last(0);
    upsets = 0;
    saturate_counter(KIND_CRC);
    saturate_counter(KIND_ALIGN);
    csr_write(16'h1000, 32'h1, 4'h1);
    csr_write(16'h1004, 32'h1, 4'h1);
    saturate_counter(KIND_LOSS);
    csr_write(16'h1000, 32'h4, 4'h1);
    csr_write(16'h1004, 32'h4, 4'h1);
    wait_cycles(100);
    if (upsets != 0) fail($sformatf("upset seen in %0d cycles around the counter deposits", upsets));
    read_all();

    // -------------------------------------------------------------------------
    // Members and the enables during a measurement
    // -------------------------------------------------------------------------

    all_lanes = '1;
    late      = N - 1;
    dead      = N - 2;

    // Lanes two cycles apart, the last one twenty cycles behind
    watch_last(0);
    for (int l = 0; l < N; l++) delay[l] = 2 * l;
    delay[late] = 2 * (N - 2) + 20;
    wait_cycles(600);
    fast_command(0);
    wait_pulse(3000);
    read_all();

    // The late lane moves two cycles later and is disabled before its frame B,
    // so the schedule stays on the latest enabled lane
    section("member disabled before its frame B");
    delay[late] += 2;
    wait_cycles(600);
    fast_command(0);
    wait_measure();
    lane_en_at(cycle + 1, all_lanes & ~(1 << late));
    if (crc_cycle(late, al_target) + LAG <= cycle) fail("late lane's frame B came before the write");
    wait_pulse(3000);
    expect_left_out(late, "disabled before frame B");
    read_all();
    watch_last(1);
    wait_cycles(300);
    watch_last(0);
    lane_en_at(cycle + 1, all_lanes);
    wait_cycles(100);
    expect_left_out(late, "enabled again after the alignment");
    read_all();

    // Disabled for two cycles and enabled again, still before its frame B
    section("member disabled and enabled again before its frame B");
    fast_command(0);
    wait_measure();
    lane_en_at(cycle + 1, all_lanes & ~(1 << late));
    lane_en_at(cycle + 2, all_lanes);
    if (crc_cycle(late, al_target) + LAG <= cycle) fail("late lane's frame B came before the write");
    wait_pulse(3000);
    expect_left_out(late, "enabled again before frame B");
    read_all();
    watch_last(1);
    wait_cycles(200);
    watch_last(0);

    // Lane 0 disabled in the cycle after its frame B keeps its offset, and
    // disabled in the cycle of its frame B it is left out
    section("member disabled after and at its frame B");
    fast_command(0);
    wait_measure();
    while (!al_arrived[0]) @(negedge clk);
    lane_en_at(cycle, all_lanes & ~1);
    wait_pulse(3000);
    if (al_offset[0] != delay[late] || !al_aligned)
      fail($sformatf("lane 0 disabled after frame B: offset %0d", al_offset[0]));
    read_all();
    lane_en_at(cycle + 1, all_lanes);
    fast_command(0);
    wait_measure();
    lane_en_at(crc_cycle(0, al_target) + LAG, all_lanes & ~1);
    wait_pulse(3000);
    expect_left_out(0, "disabled with frame B");
    read_all();
    lane_en_at(cycle + 1, all_lanes);

    // A lane enabled after the resync does not join
    section("lane enabled after the resync");
    lane_en_at(cycle + 1, all_lanes & ~2);
    fast_command(0);
    wait_measure();
    lane_en_at(cycle + 1, all_lanes);
    wait_pulse(3000);
    expect_left_out(1, "enabled after the resync");
    read_all();

    // Lanes 0 to N-2 in step, the late lane twenty cycles behind
    for (int l = 0; l < N; l++) delay[l] = 5;
    delay[late] = 25;
    wait_cycles(600);
    fast_command(0);
    wait_pulse(3000);
    read_all();

    // The only member is disabled by the write that enables the others. With
    // every enabled lane locked the frames seen in that very cycle start the
    // new measurement.
    section("last member disabled");
    lane_en_at(cycle + 1, N'(1) << late);
    fast_command(0);
    wait_measure();
    at = next_verdict(0, cycle + 1);
    if (crc_cycle(late, al_target) + LAG <= at) fail("late lane's frame B came before the write");
    lane_en_at(at, all_lanes & ~(1 << late));
    @(negedge clk);
    if (al_state != AL_MEASURE || al_seek != at - LAG || al_members != (all_lanes & ~(1 << late)))
      fail($sformatf("no new measurement from cycle %0d: state %s", at, al_state.name()));
    wait_pulse(3000);
    expect_left_out(late, "last member disabled");
    read_all();
    watch_last(1);
    wait_cycles(200);
    watch_last(0);
    lane_en_at(cycle + 1, all_lanes);

    // -------------------------------------------------------------------------
    // A resync or link-reset around the end of a measurement
    // -------------------------------------------------------------------------

    // Resync in the cycle that finishes the measurement: the request still
    // leaves, with aligned low, and the resync's alignment follows
    section("resync in the finishing cycle");
    fast_command(0);
    wait_measure();
    at = last_frame_b();
    fast_command(0, at);
    wait_cycles(3);
    if (last_pulse_cycle != at + 1 || aligned)
      fail($sformatf("request of the measurement ending at %0d seen at %0d", at, last_pulse_cycle));
    wait_pulse(3000);
    read_all();

    // One cycle earlier the measurement is given up
    section("resync one cycle before the finishing cycle");
    fast_command(0);
    wait_measure();
    at = last_frame_b() - 1;
    fast_command(0, at);
    wait_cycles(3);
    if (last_pulse_cycle >= at) fail($sformatf("request of a measurement given up at %0d", at));
    wait_pulse(3000);
    read_all();

    // Link-reset in the finishing cycle
    section("link-reset in the finishing cycle");
    fast_command(0);
    wait_measure();
    at = last_frame_b();
    fast_command(1, at);
    wait_cycles(3);
    if (last_pulse_cycle != at + 1 || aligned)
      fail($sformatf("request of the measurement ending at %0d seen at %0d", at, last_pulse_cycle));
    wait_pulse(4000);
    read_all();

    // Lane 0's CRC word one and two cycles before the link-reset and in its
    // cycle, then one cycle before it with a bad CRC
    foreach (LINK_RESET_GAPS[i]) begin
      section($sformatf("link-reset at lane 0's CRC word plus %0d", LINK_RESET_GAPS[i]));
      crc_word = next_verdict(0, cycle + 20) - LAG;
      if (i == $size(LINK_RESET_GAPS) - 1) begin
        fault_lanes = N'(1);
        fault_bx    = (bx_start + (crc_word - delay[0]) / 10 + bx_shift[0]) % ORBIT_LEN;
      end
      fast_command(1, crc_word + LINK_RESET_GAPS[i]);
      wait_pulse(4000);
      if (fault_bx >= 0 && crc_event_cycle[0] != crc_word + LAG)
        fail($sformatf("bad frame before the link-reset counted in cycle %0d, expected in %0d",
                       crc_event_cycle[0], crc_word + LAG));
      fault_bx    = -1;
      fault_lanes = '1;
      read_all();
    end

    // -------------------------------------------------------------------------
    // A restarted measurement with a dead lane
    // -------------------------------------------------------------------------

    // Nine bad frames on every lane after the first good frame, so frame B
    // never comes and every lane unlocks. One lane stops for good, the others
    // relock and the measurement starts again without it.
    for (int kind = 0; kind < 2; kind++) begin
      section(kind == 0 ? "dead lane after a resync" : "dead lane after a link-reset");
      set_lock_counts(1, 8);
      start   = retries;
      fast_command(kind == 1);
      at = cycle;
      wait_measure();
      bad_from  = cycle + 1;
      bad_until = cycle + 91;
      while (cycle < at + 30) @(negedge clk);
      dead_lanes[dead] = 1'b1;
      wait_pulse(4000);
      if (retries == start) fail("dead lane: the measurement did not start again");
      expect_left_out(dead, "dead lane");
      read_all();
      watch_last(1);
      wait_cycles(200);
      watch_last(0);

      dead_lanes = '0;
      bad_from   = -1;
      bad_until  = -1;
      set_lock_counts(4, 4);
      wait_cycles(600);
      fast_command(0);
      wait_pulse(3000);
      read_all();
    end

    for (int l = 0; l < N; l++) begin
      total_crc_err += lanes[l].crc_err;
      total_lock_loss += lanes[l].lock_loss;
      total_align_err += lanes[l].align_err;
    end
    $display("counters now: CRC_ERR %0d, LOCK_LOSS %0d, ALIGN_ERR %0d, cleared on the way: %0d",
             total_crc_err, total_lock_loss, total_align_err, clears);
    $display("cycles %0d, pulses %0d, commits %0d, energy beats %0d, reads %0d, phase-9 checks %0d",
             cycle, pulses, commits, beats_checked, reads_checked, last_checked);
    $display("measurement retries %0d", retries);
    if (commits == 0 || reads_checked == 0 || last_checked == 0 || retries == 0)
      fail("checks did not run");
    verdict_given = 1'b1;
    if (errors != 0) begin
      $display("RESULT: FAIL");
      $fatal(1, "%0d errors", errors);
    end
    $display("RESULT: PASS");
    $finish;
  end

endmodule
