// Unit testbench of the timing unit, trigger and clock controller
module tb_control
  import sae_pkg::sae_cfg_t;
  import sae_pkg::sae_build;
  import sae_pkg::csr_addr_t;
  import sae_pkg::bx_t;
  import sae_pkg::seq_t;
  import sae_pkg::MAX_LANES;
  import sae_pkg::ENERGY_W;
  import sae_pkg::PHASE_W;
  import sae_pkg::sae_rd_req_t;
  import sae_pkg::sae_rd_rsp_t;
  import sae_pkg::sae_wr_req_t;
  import sae_pkg::sae_wr_rsp_t;
  import sae_pkg::sae_resp_e;
  import sae_pkg::RESP_OKAY;
  import sae_pkg::RESP_SLVERR;
  import sae_pkg::RESP_DECERR;
  import sae_pkg::sae_sched_t;
  import sae_pkg::sae_mode_e;
  import sae_pkg::sae_clk_en_t;
  import sae_pkg::sae_q_beat_t;
  import sae_pkg::sae_enc_result_t;
  import tb_control_models::*;
#(
  parameter int unsigned CHANNELS = 64,
  parameter int unsigned LATENT   = 16
);

  localparam sae_cfg_t    CFG       = sae_build(CHANNELS, LATENT);
  localparam logic [31:0] ALL_LANES = (1 << (CHANNELS / 8)) - 1;
  localparam int unsigned L         = ORBIT_LEN;
  localparam int unsigned DRAIN     = LATENCY + 40;
  localparam longint      WATCHDOG  = 3_000_000;
  localparam int          N_CHILD   = 3;
  localparam int          GLOBAL    = 0;
  localparam int          TIMING    = 1;
  localparam int          TRIGGER   = 2;

  // Register map
  localparam csr_addr_t ADDR_ID            = 16'h0000;
  localparam csr_addr_t ADDR_BUILD         = 16'h0004;
  localparam csr_addr_t ADDR_MODE          = 16'h0008;
  localparam csr_addr_t ADDR_OUT_LANES     = 16'h000C;
  localparam csr_addr_t ADDR_LANE_EN       = 16'h0010;
  localparam csr_addr_t ADDR_CLK_EN        = 16'h0014;
  localparam csr_addr_t ADDR_SWAP          = 16'h0018;
  localparam csr_addr_t ADDR_STATUS        = 16'h001C;
  localparam csr_addr_t ADDR_SCRATCH       = 16'h0020;
  localparam csr_addr_t ADDR_UPSET         = 16'h0400;
  localparam csr_addr_t ADDR_TIMING        = 16'h0800;
  localparam csr_addr_t ADDR_BX            = 16'h0800;
  localparam csr_addr_t ADDR_ORBIT         = 16'h0804;
  localparam csr_addr_t ADDR_TIMING_STATUS = 16'h0808;
  localparam csr_addr_t ADDR_OZ_MISS       = 16'h080C;
  localparam csr_addr_t ADDR_ALIGNS        = 16'h0810;
  localparam csr_addr_t ADDR_SKIPS         = 16'h0814;
  localparam csr_addr_t ADDR_THR_HI        = 16'h1800;
  localparam csr_addr_t ADDR_THR_LO        = 16'h1804;
  localparam csr_addr_t ADDR_PRESCALE      = 16'h1808;
  localparam csr_addr_t ADDR_CNT_HI        = 16'h180C;
  localparam csr_addr_t ADDR_CNT_LO        = 16'h1810;
  localparam csr_addr_t ADDR_ZS_THR        = 16'h1814;

  // Upset counter units
  localparam int UPSET_GLOBAL  = 0;
  localparam int UPSET_TIMING  = 1;
  localparam int UPSET_LINK    = 2;
  localparam int UPSET_TRIGGER = 9;
  localparam int UPSET_DECODER = 12;

  // ---------------------------------------------------------------------------
  // Clock, resets and the units
  // ---------------------------------------------------------------------------

  logic       clk = 1'b0;
  logic       rst_n = 1'b0;
  logic [2:0] rst_first_stages;
  logic [2:0] rst_tmr_n;
  logic       rst_core_n;

  always #1 clk = ~clk;

  for (genvar i = 0; i < 3; i++) begin : g_reset
    sae_reset_sync u_reset_sync (
      .clk          (clk),
      .rst_n        (rst_n),
      .first_stages (rst_first_stages),
      .first_stage  (rst_first_stages[i]),
      .rst_sync_n   (rst_tmr_n[i])
    );
  end

  assign rst_core_n = (rst_tmr_n[0] & rst_tmr_n[1]) | (rst_tmr_n[0] & rst_tmr_n[2]) |
                      (rst_tmr_n[1] & rst_tmr_n[2]);

  logic [N_CHILD-1:0] rd_req_valid = '0;
  logic [N_CHILD-1:0] rd_req_ready;
  sae_rd_req_t        rd_req [N_CHILD];
  logic [N_CHILD-1:0] rd_rsp_valid;
  logic [N_CHILD-1:0] rd_rsp_ready = '1;
  sae_rd_rsp_t        rd_rsp [N_CHILD];
  logic [N_CHILD-1:0] wr_req_valid = '0;
  logic [N_CHILD-1:0] wr_req_ready;
  sae_wr_req_t        wr_req [N_CHILD];
  logic [N_CHILD-1:0] wr_rsp_valid;
  logic [N_CHILD-1:0] wr_rsp_ready = '1;
  sae_wr_rsp_t        wr_rsp [N_CHILD];

  logic               fc_valid = 1'b0;
  logic [1:0]         fc_cmd = '0;
  logic               align_req = 1'b0;
  bx_t                align_bx = '0;
  logic [PHASE_W-1:0] align_phase = '0;
  logic               init_done = 1'b0;
  logic               aligned = 1'b0;
  logic               active_bank = 1'b0;
  logic [UPSET_UNITS-1:0] extra_upset = '0;
  sae_q_beat_t        q_beat = '0;

  sae_sched_t           sched;
  logic                 link_reset;
  logic                 resync;
  logic                 swap_req;
  logic                 swap_pending;
  logic                 swap_cutoff;
  logic                 swap_go;
  seq_t                 swap_seq;
  sae_mode_e            cfg_mode;
  logic [2:0]           cfg_out_lanes;
  logic [MAX_LANES-1:0] cfg_lane_en;
  sae_clk_en_t          clk_en;
  sae_enc_result_t      enc_result;
  logic [ENERGY_W-1:0]  zs_threshold;
  logic                 timing_upset;
  logic                 trigger_upset;
  logic                 global_upset;
  logic [UPSET_UNITS-1:0]   unit_upset;

  always_comb begin
    unit_upset = extra_upset;
    unit_upset[UPSET_GLOBAL]  = global_upset;
    unit_upset[UPSET_TIMING]  = timing_upset;
    unit_upset[UPSET_TRIGGER] = trigger_upset;
  end

  sae_clock_ctrl #(
    .CFG (CFG)
  ) u_clock_ctrl (
    .clk           (clk),
    .rst_n         (rst_core_n),
    .rst_tmr_n     (rst_tmr_n),
    .rd_req_valid  (rd_req_valid[GLOBAL]),
    .rd_req_ready  (rd_req_ready[GLOBAL]),
    .rd_req        (rd_req[GLOBAL]),
    .rd_rsp_valid  (rd_rsp_valid[GLOBAL]),
    .rd_rsp_ready  (rd_rsp_ready[GLOBAL]),
    .rd_rsp        (rd_rsp[GLOBAL]),
    .wr_req_valid  (wr_req_valid[GLOBAL]),
    .wr_req_ready  (wr_req_ready[GLOBAL]),
    .wr_req        (wr_req[GLOBAL]),
    .wr_rsp_valid  (wr_rsp_valid[GLOBAL]),
    .wr_rsp_ready  (wr_rsp_ready[GLOBAL]),
    .wr_rsp        (wr_rsp[GLOBAL]),
    .unit_upset    (unit_upset),
    .init_done     (init_done),
    .aligned       (aligned),
    .swap_pending  (swap_pending),
    .active_bank   (active_bank),
    .sched         (sched),
    .cfg_mode      (cfg_mode),
    .cfg_out_lanes (cfg_out_lanes),
    .cfg_lane_en   (cfg_lane_en),
    .swap_req      (swap_req),
    .clk_en        (clk_en),
    .upset         (global_upset)
  );

  sae_timing #(
    .CFG (CFG)
  ) u_timing (
    .clk          (clk),
    .rst_n        (rst_core_n),
    .rst_tmr_n    (rst_tmr_n),
    .rd_req_valid (rd_req_valid[TIMING]),
    .rd_req_ready (rd_req_ready[TIMING]),
    .rd_req       (rd_req[TIMING]),
    .rd_rsp_valid (rd_rsp_valid[TIMING]),
    .rd_rsp_ready (rd_rsp_ready[TIMING]),
    .rd_rsp       (rd_rsp[TIMING]),
    .wr_req_valid (wr_req_valid[TIMING]),
    .wr_req_ready (wr_req_ready[TIMING]),
    .wr_req       (wr_req[TIMING]),
    .wr_rsp_valid (wr_rsp_valid[TIMING]),
    .wr_rsp_ready (wr_rsp_ready[TIMING]),
    .wr_rsp       (wr_rsp[TIMING]),
    .fc_valid     (fc_valid),
    .fc_cmd       (fc_cmd),
    .align_req    (align_req),
    .align_bx     (align_bx),
    .align_phase  (align_phase),
    .swap_req     (swap_req),
    .sched        (sched),
    .link_reset   (link_reset),
    .resync       (resync),
    .swap_pending (swap_pending),
    .swap_cutoff  (swap_cutoff),
    .swap_go      (swap_go),
    .swap_seq     (swap_seq),
    .upset        (timing_upset)
  );

  sae_trigger #(
    .CFG (CFG)
  ) u_trigger (
    .clk          (clk),
    .rst_n        (rst_core_n),
    .rst_tmr_n    (rst_tmr_n),
    .rd_req_valid (rd_req_valid[TRIGGER]),
    .rd_req_ready (rd_req_ready[TRIGGER]),
    .rd_req       (rd_req[TRIGGER]),
    .rd_rsp_valid (rd_rsp_valid[TRIGGER]),
    .rd_rsp_ready (rd_rsp_ready[TRIGGER]),
    .rd_rsp       (rd_rsp[TRIGGER]),
    .wr_req_valid (wr_req_valid[TRIGGER]),
    .wr_req_ready (wr_req_ready[TRIGGER]),
    .wr_req       (wr_req[TRIGGER]),
    .wr_rsp_valid (wr_rsp_valid[TRIGGER]),
    .wr_rsp_ready (wr_rsp_ready[TRIGGER]),
    .wr_rsp       (wr_rsp[TRIGGER]),
    .clk_en       (clk_en.trigger),
    .q_beat       (q_beat),
    .enc_result   (enc_result),
    .zs_threshold (zs_threshold),
    .upset        (trigger_upset)
  );

  // ---------------------------------------------------------------------------
  // Checking
  // ---------------------------------------------------------------------------

  int     errors = 0;
  bit     verdict_given = 1'b0;
  longint now = -1;

  task automatic check(bit condition, string message);
    if (!condition) begin
      errors++;
      if (errors <= 20) $display("ERROR at cycle %0d: %s", now, message);
      if (verdict_given) begin
        $display("RESULT: FAIL");
        $fatal(1, "error after the verdict");
      end
    end
  endtask

  typedef struct {
    logic [31:0] data;
    sae_resp_e   resp;
  } expected_t;

  timing_model  tm;
  trigger_model tr;
  global_model  gm;
  expected_t    expect_rd [N_CHILD][$];
  expected_t    expect_wr [N_CHILD][$];
  longint       rd_handshake [N_CHILD];
  longint       wr_handshake [N_CHILD];

  // Observed schedule events, for the directed checks
  longint       last_start = -1;
  longint       run_low = 0;
  longint       short_cycles = 0;
  int           last_stretch = 0;
  int           previous_period_bx = 0;
  int           cutoff_count = 0;
  int           go_count = 0;
  longint       cutoff_cycle = -1;
  longint       go_cycle = -1;
  int           cutoff_bx = -1;
  int           go_bx = -1;
  int           go_seq = -1;
  int           realign_count = 0;
  int           result_count = 0;
  longint       result_cycle = -1;
  longint       upset_seen = -1;
  bit           replaced = 1'b0;

  initial begin
    tm = new(L);
    tr = new(CFG.n_latent);
    gm = new(CFG);
  end

  function automatic void model_read(int child, csr_addr_t addr, output logic [31:0] data,
                                     output sae_resp_e resp);
    data = '0;
    resp = RESP_OKAY;
    if (child == GLOBAL) begin
      gm.read(addr, {active_bank, tm.armed, aligned, init_done}, data, resp);
    end else if (child == TIMING) begin
      case (addr)
        16'h0800: data = 32'(tm.bx);
        16'h0804: data = tm.orbit[31:0];
        16'h0808: data = {27'd0, tm.armed, 4'(tm.phase)};
        16'h080C: data = tm.oz_miss[31:0];
        16'h0810: data = tm.aligns[31:0];
        16'h0814: data = tm.skips[31:0];
        default:  resp = RESP_DECERR;
      endcase
    end else begin
      case (addr)
        16'h1800: data = 32'(tr.thr_hi);
        16'h1804: data = 32'(tr.thr_lo);
        16'h1808: data = 32'(tr.prescale);
        16'h180C: data = tr.cnt_hi[31:0];
        16'h1810: data = tr.cnt_lo[31:0];
        16'h1814: data = 32'(tr.zs_thr);
        default:  resp = RESP_DECERR;
      endcase
    end
  endfunction

  function automatic sae_resp_e model_write(int child, csr_addr_t addr, logic [31:0] data,
                                            logic [3:0] strb);
    if (child == GLOBAL) return gm.write(addr, data, strb);
    if (child == TIMING) begin
      case (addr)
        16'h0800, 16'h0804, 16'h0808: return RESP_SLVERR;
        16'h080C: tm.counter_clear(0);
        16'h0810: tm.counter_clear(1);
        16'h0814: tm.counter_clear(2);
        default:  return RESP_DECERR;
      endcase
      return RESP_OKAY;
    end
    case (addr)
      16'h1800: tr.thr_hi = int'(merge_strobes(32'(tr.thr_hi), data, strb) & 32'hFFFFF);
      16'h1804: tr.thr_lo = int'(merge_strobes(32'(tr.thr_lo), data, strb) & 32'hFFFFF);
      16'h1808: tr.prescale = int'(merge_strobes(32'(tr.prescale), data, strb) & 32'hFFFF);
      16'h1814: tr.zs_thr = int'(merge_strobes(32'(tr.zs_thr), data, strb) & 32'hFFFF);
      16'h180C: tr.cnt_hi = 0;
      16'h1810: tr.cnt_lo = 0;
      default:  return RESP_DECERR;
    endcase
    return RESP_OKAY;
  endfunction

  always @(posedge clk) begin
    if (!rst_core_n) begin
      now = -1;
    end else begin
      expected_t e;
      logic [4:0] enables;
      now++;
      if (now > WATCHDOG) begin
        $display("ERROR: watchdog expired");
        $display("RESULT: FAIL");
        $fatal(1, "watchdog");
      end

      // Schedule
      tm.decide(now, fc_valid, fc_cmd, align_req, int'(align_bx), int'(align_phase));
      check(sched.run == tm.run, $sformatf("run %0d, expected %0d", sched.run, tm.run));
      check(!tm.run || sched.phase == 4'(tm.phase),
            $sformatf("phase %0d, expected %0d", sched.phase, tm.phase));
      check(sched.last == tm.last(), "last");
      check(sched.realign == (tm.last() && tm.realign), "realign flag");
      check(sched.bx == 12'(tm.bx), $sformatf("bx %0d, expected %0d", sched.bx, tm.bx));
      check(sched.seq == 3'(tm.seq), "seq");
      check(sched.orbit == tm.orbit[31:0],
            $sformatf("orbit %0d, expected %0d", sched.orbit, tm.orbit));
      check(resync == tm.resync_out, "resync pulse");
      check(link_reset == tm.link_reset_out, "link_reset pulse");
      check(swap_pending == (tm.armed), "swap_pending");
      check(swap_cutoff == tm.cutoff, "swap_cutoff");
      check(swap_go == tm.go, "swap_go");
      check(!swap_go || swap_seq == 3'(tm.seq), "swap_seq");

      // Directed observations
      if (sched.run && sched.phase == 0) begin
        if (last_start >= 0) begin
          check(now - last_start >= PERIOD, "shortened period");
          check(now - last_start - short_cycles <= 2 * PERIOD - 1 || replaced,
                "period too long");
        end
        last_stretch = int'(run_low);
        run_low = 0;
        short_cycles = 0;
        last_start = now;
        replaced = 1'b0;
      end
      if (!sched.run && align_req) replaced = 1'b1;
      if (!sched.run) run_low++;
      if (sched.short_end) short_cycles += 2;
      if (sched.last) previous_period_bx = int'(sched.bx);
      if (sched.realign) realign_count++;
      if (swap_cutoff) begin
        cutoff_count++;
        cutoff_cycle = now;
        cutoff_bx = int'(sched.bx);
      end
      if (swap_go) begin
        go_count++;
        go_cycle = now;
        go_bx = int'(sched.bx);
        go_seq = int'(swap_seq);
      end

      // Global outputs
      enables = gm.enables();
      check(clk_en == enables, $sformatf("clk_en %b, expected %b", clk_en, enables));
      check(cfg_mode == sae_mode_e'(gm.mode), "cfg_mode");
      check(cfg_out_lanes == 3'(gm.out_lanes), "cfg_out_lanes");
      check(cfg_lane_en == 8'(gm.lane_en), "cfg_lane_en");
      check(swap_req == gm.swap_req, "swap_req");

      // Trigger result
      if (tr.pending.size() != 0 && tr.pending[0].due == now) begin
        result_t r;
        r = tr.pending.pop_front();
        check(enc_result.valid, "missing trigger result");
        check(enc_result.seq == 3'(r.seq), "result seq");
        check(enc_result.latent == r.latent, "result latent");
        check(enc_result.score == 20'(r.score),
              $sformatf("score %0d, expected %0d", enc_result.score, r.score));
        check(enc_result.trig == {r.hi, r.lo},
              $sformatf("trig %b, expected %b", enc_result.trig, {r.hi, r.lo}));
        check(enc_result.ded == r.ded, "result ded");
        if (r.hi) tr.cnt_hi = saturate_add(tr.cnt_hi, 1);
        if (r.lo_pass) tr.cnt_lo = saturate_add(tr.cnt_lo, 1);
        result_count++;
        result_cycle = now;
      end else begin
        check(!enc_result.valid, "unexpected trigger result");
      end
      check(zs_threshold == 16'(tr.zs_thr), "zs_threshold");

      // Responses leaving this cycle
      for (int c = 0; c < N_CHILD; c++) begin
        if (rd_rsp_valid[c] && rd_rsp_ready[c]) begin
          if (expect_rd[c].size() == 0) check(0, "unexpected read response");
          else begin
            e = expect_rd[c].pop_front();
            check(rd_rsp[c].data == e.data && rd_rsp[c].resp == e.resp,
                  $sformatf("child %0d read %h/%s, expected %h/%s", c, rd_rsp[c].data,
                            rd_rsp[c].resp.name(), e.data, e.resp.name()));
          end
        end
        if (wr_rsp_valid[c] && wr_rsp_ready[c]) begin
          if (expect_wr[c].size() == 0) check(0, "unexpected write response");
          else begin
            e = expect_wr[c].pop_front();
            check(wr_rsp[c].resp == e.resp,
                  $sformatf("child %0d write %s, expected %s", c, wr_rsp[c].resp.name(),
                            e.resp.name()));
          end
        end
      end

      // Reads see the state before this edge
      for (int c = 0; c < N_CHILD; c++) begin
        if (rd_req_valid[c] && rd_req_ready[c]) begin
          model_read(c, rd_req[c].addr, e.data, e.resp);
          expect_rd[c].push_back(e);
          rd_handshake[c] = now;
        end
      end

      // Counts of this edge, then clears and writes, which win
      tm.apply_counter_steps();
      for (int u = 0; u < UPSET_UNITS; u++) begin
        if (unit_upset[u]) gm.upset_count[u] = saturate_add(gm.upset_count[u], 1);
        if (unit_upset[u] && u == UPSET_DECODER) upset_seen = now;
      end
      for (int c = 0; c < N_CHILD; c++) begin
        if (wr_req_valid[c] && wr_req_ready[c]) begin
          e.data = '0;
          e.resp = model_write(c, wr_req[c].addr, wr_req[c].data, wr_req[c].strb);
          expect_wr[c].push_back(e);
          wr_handshake[c] = now;
        end
      end

      // Trigger beats
      if (q_beat.valid && q_beat.encode && q_beat.layer2 && enables[1]) begin
        tr.beat(now, int'(q_beat.seq), q_beat.value, q_beat.ded);
      end

      tm.advance(now, gm.swap_req);
      gm.swap_req = gm.swap_req_next;
      gm.swap_req_next = 0;
      gm.advance_idle();
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus helpers, all driven at the falling edge
  // ---------------------------------------------------------------------------

  task automatic csr_read(int child, csr_addr_t addr, output logic [31:0] data,
                          output sae_resp_e resp);
    @(negedge clk);
    rd_req_valid[child] = 1'b1;
    rd_req[child].addr  = addr;
    do @(posedge clk); while (!rd_req_ready[child]);
    @(negedge clk);
    rd_req_valid[child] = 1'b0;
    while (!rd_rsp_valid[child]) @(negedge clk);
    data = rd_rsp[child].data;
    resp = rd_rsp[child].resp;
  endtask

  task automatic csr_write(int child, csr_addr_t addr, logic [31:0] data, logic [3:0] strb,
                           output sae_resp_e resp);
    @(negedge clk);
    wr_req_valid[child] = 1'b1;
    wr_req[child].addr  = addr;
    wr_req[child].data  = data;
    wr_req[child].strb  = strb;
    do @(posedge clk); while (!wr_req_ready[child]);
    @(negedge clk);
    wr_req_valid[child] = 1'b0;
    while (!wr_rsp_valid[child]) @(negedge clk);
    resp = wr_rsp[child].resp;
  endtask

  // Read and compare with a value of the test itself
  task automatic read_expect(int child, csr_addr_t addr, logic [31:0] value, string what);
    logic [31:0] data;
    sae_resp_e   resp;
    csr_read(child, addr, data, resp);
    check(resp == RESP_OKAY && data == value,
          $sformatf("%s read %h, expected %h", what, data, value));
  endtask

  task automatic write(int child, csr_addr_t addr, logic [31:0] data);
    sae_resp_e resp;
    csr_write(child, addr, data, 4'hF, resp);
  endtask

  task automatic cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  // Falling edge of the next cycle that is in the given phase
  task automatic wait_phase(int phase);
    do @(negedge clk); while (!(sched.run && sched.phase == 4'(phase)));
  endtask

  task automatic wait_bx_phase(int bx, int phase);
    do @(negedge clk);
    while (!(sched.run && sched.phase == 4'(phase) && sched.bx == 12'(bx)));
  endtask

  task automatic command(logic [1:0] cmd);
    fc_valid = 1'b1;
    fc_cmd   = cmd;
    @(negedge clk);
    fc_valid = 1'b0;
  endtask

  // Ask for the schedule shifted by delta cycles (positive is later)
  task automatic request_shift(int delta);
    int position;
    position = (int'(sched.bx) * PERIOD + int'(sched.phase) - delta + 16 * L * PERIOD) %
               (L * PERIOD);
    align_req   = 1'b1;
    align_bx    = 12'(position / PERIOD);
    align_phase = 4'(position % PERIOD);
    @(negedge clk);
    align_req = 1'b0;
  endtask

  task automatic request_position(int bx, int phase);
    align_req   = 1'b1;
    align_bx    = 12'(bx);
    align_phase = 4'(phase);
    @(negedge clk);
    align_req = 1'b0;
  endtask

  task automatic send_crossing(int seq, logic [15:0][7:0] latent, bit ded);
    q_beat        = '0;
    q_beat.valid  = 1'b1;
    q_beat.encode = 1'b1;
    q_beat.layer2 = 1'b1;
    q_beat.first  = 1'b1;
    q_beat.seq    = 3'(seq);
    q_beat.ded    = ded;
    q_beat.value  = latent;
    @(negedge clk);
    q_beat = '0;
  endtask

  function automatic logic [15:0][7:0] random_latent(int spread);
    logic [15:0][7:0] latent;
    for (int k = 0; k < 16; k++) latent[k] = 8'($urandom_range(2 * spread, 0) - spread);
    return latent;
  endfunction

  function automatic int score_of(logic [15:0][7:0] latent);
    int score;
    score = 0;
    for (int k = 0; k < int'(LATENT); k++) begin
      score += int'($signed(latent[k])) * int'($signed(latent[k]));
    end
    return score;
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  logic [31:0] rd_data;
  sae_resp_e   rd_resp;
  sae_resp_e   wr_resp;

  // Move the schedule so that the next period is the given BX
  task automatic jump_to(int bx, bit strict = 1'b1);
    wait_phase(5);
    // A target one to four crossings past the next one would give short
    // periods, so we go there by way of the far side of the orbit
    if ((bx - int'(sched.bx) - 2 + 2 * L) % L < 4) begin
      request_position((bx - 1 + L / 2) % L, 5);
      wait_phase(0);
      wait_phase(5);
    end
    request_position((bx - 1 + L) % L, 5);
    wait_phase(0);
    check(!strict || sched.bx == 12'(bx), $sformatf("jump to %0d landed at %0d", bx, sched.bx));
  endtask

  task automatic wait_swap_go(int limit);
    int start;
    start = go_count;
    for (int i = 0; i < limit && go_count == start; i++) @(negedge clk);
    check(go_count == start + 1, "swap_go did not come");
  endtask

  // ---------------------------------------------------------------------------
  // Reset and the first cycle
  // ---------------------------------------------------------------------------

  task automatic test_reset();
    logic [31:0] id;
    logic [31:0] bx;
    logic [31:0] thr;
    sae_resp_e   r0;
    sae_resp_e   r1;
    sae_resp_e   r2;
    sae_resp_e   r3;
    rst_n = 1'b0;
    cycles(4);
    fork
      csr_read(GLOBAL, ADDR_ID, id, r0);
      csr_read(TIMING, ADDR_BX, bx, r1);
      csr_read(TRIGGER, ADDR_THR_HI, thr, r2);
      csr_write(GLOBAL, ADDR_SCRATCH, 32'hCAFE_F00D, 4'hF, r3);
      begin
        @(negedge clk);
        rst_n = 1'b1;
      end
    join
    check(rd_handshake[GLOBAL] == 0 && rd_handshake[TIMING] == 0 &&
          rd_handshake[TRIGGER] == 0 && wr_handshake[GLOBAL] == 0,
          "requests not taken in the first cycle after reset");
    check(id == 32'h5341_4531 && r0 == RESP_OKAY, "ID after reset");
    check(bx == 0 && r1 == RESP_OKAY, "BX after reset");
    check(thr == 32'hFFFFF && r2 == RESP_OKAY, "THR_HI after reset");
    check(r3 == RESP_OKAY, "SCRATCH write after reset");
    read_expect(GLOBAL, ADDR_SCRATCH, 32'hCAFE_F00D, "SCRATCH");
  endtask

  // ---------------------------------------------------------------------------
  // Register maps
  // ---------------------------------------------------------------------------

  task automatic test_registers();
    csr_addr_t holes[$];

    // Reset values and read-only registers
    read_expect(GLOBAL, ADDR_BUILD, {8'd1, 8'(ACCUMULATOR_WIDTH), 8'(LATENT), 8'(CHANNELS)}, "BUILD");
    read_expect(GLOBAL, ADDR_MODE, 0, "MODE");
    read_expect(GLOBAL, ADDR_OUT_LANES, 2, "OUT_LANES");
    read_expect(GLOBAL, ADDR_LANE_EN, ALL_LANES, "LANE_EN");
    read_expect(GLOBAL, ADDR_CLK_EN, 32'h1F, "CLK_EN");
    read_expect(GLOBAL, ADDR_SWAP, 0, "SWAP");
    read_expect(TRIGGER, ADDR_PRESCALE, 1, "PRESCALE");
    read_expect(TRIGGER, ADDR_ZS_THR, 0, "ZS_THR");
    foreach (gm.upset_count[u]) csr_read(GLOBAL, ADDR_UPSET + 16'(4 * u), rd_data, rd_resp);
    for (int a = 0; a <= 'h20; a += 4) csr_write(GLOBAL, 16'(a), 32'h0, 4'h0, wr_resp);
    for (int a = 0; a <= 'h14; a += 4) csr_read(TIMING, ADDR_TIMING + 16'(a), rd_data, rd_resp);

    // Status inputs
    init_done = 1'b1;
    read_expect(GLOBAL, ADDR_STATUS, 32'h1, "STATUS init");
    aligned = 1'b1;
    active_bank = 1'b1;
    read_expect(GLOBAL, ADDR_STATUS, 32'hB, "STATUS");
    active_bank = 1'b0;

    // Byte strobes
    csr_write(GLOBAL, ADDR_SCRATCH, 32'h1234_5678, 4'hF, wr_resp);
    csr_write(GLOBAL, ADDR_SCRATCH, 32'hAABB_CCDD, 4'b0101, wr_resp);
    read_expect(GLOBAL, ADDR_SCRATCH, 32'h12BB_56DD, "SCRATCH strobes");
    csr_write(TRIGGER, ADDR_THR_HI, 32'h000A_BCDE, 4'b0011, wr_resp);
    read_expect(TRIGGER, ADDR_THR_HI, 32'hFBCDE, "THR_HI strobes");
    csr_write(TRIGGER, ADDR_THR_LO, 32'hFFFF_FFFF, 4'hF, wr_resp);
    csr_write(TRIGGER, ADDR_PRESCALE, 32'h0003_0102, 4'b0010, wr_resp);
    csr_write(TRIGGER, ADDR_ZS_THR, 32'h0001_1234, 4'hF, wr_resp);
    read_expect(TRIGGER, ADDR_ZS_THR, 32'h1234, "ZS_THR");

    // Legal and illegal values
    csr_write(GLOBAL, ADDR_MODE, 3, 4'hF, wr_resp);
    check(wr_resp == RESP_SLVERR, "MODE 3 accepted");
    csr_write(GLOBAL, ADDR_MODE, 3, 4'h0, wr_resp);
    check(wr_resp == RESP_OKAY, "MODE write without strobes");
    for (int n = 0; n < 8; n++) csr_write(GLOBAL, ADDR_OUT_LANES, n, 4'hF, wr_resp);
    csr_write(GLOBAL, ADDR_OUT_LANES, 32'h0000_0103, 4'hF, wr_resp);
    check(wr_resp == RESP_OKAY, "OUT_LANES 3 with upper bits");
    read_expect(GLOBAL, ADDR_OUT_LANES, 3, "OUT_LANES");
    csr_write(GLOBAL, ADDR_LANE_EN, 32'hFFFF_FF5A, 4'hF, wr_resp);
    csr_write(GLOBAL, ADDR_CLK_EN, 32'hFFFF_FFEA, 4'hF, wr_resp);
    cycles(3);
    csr_write(GLOBAL, ADDR_CLK_EN, 32'h1F, 4'hF, wr_resp);
    csr_write(GLOBAL, ADDR_LANE_EN, 32'hFF, 4'hF, wr_resp);
    csr_write(GLOBAL, ADDR_OUT_LANES, 2, 4'hF, wr_resp);

    // Read-only writes and holes
    csr_write(GLOBAL, ADDR_ID, 0, 4'hF, wr_resp);
    check(wr_resp == RESP_SLVERR, "ID write");
    csr_write(TIMING, ADDR_ORBIT, 0, 4'hF, wr_resp);
    check(wr_resp == RESP_SLVERR, "ORBIT write");
    holes = '{16'h0024, 16'h0002, 16'h03FC, 16'h0434, 16'h0402, 16'h07FC};
    foreach (holes[i]) begin
      csr_read(GLOBAL, holes[i], rd_data, rd_resp);
      check(rd_resp == RESP_DECERR, $sformatf("read of hole %h", holes[i]));
      csr_write(GLOBAL, holes[i], 0, 4'hF, wr_resp);
      check(wr_resp == RESP_DECERR, $sformatf("write of hole %h", holes[i]));
    end
    holes = '{16'h0818, 16'h0BFC, 16'h0801};
    foreach (holes[i]) begin
      csr_read(TIMING, holes[i], rd_data, rd_resp);
      csr_write(TIMING, holes[i], 0, 4'hF, wr_resp);
    end
    holes = '{16'h1818, 16'h1BFC, 16'h1806};
    foreach (holes[i]) begin
      csr_read(TRIGGER, holes[i], rd_data, rd_resp);
      csr_write(TRIGGER, holes[i], 0, 4'hF, wr_resp);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Fast commands
  // ---------------------------------------------------------------------------

  task automatic test_fast_commands();
    logic [1:0] commands[3] = '{CMD_RESYNC, CMD_LINK_RESET, CMD_ORBIT_ZERO};
    longint  orbit_before;
    foreach (commands[c]) begin
      for (int p = 0; p < PERIOD; p++) begin
        // Leave the orbit counter above zero so that a clear shows
        if (commands[c] != CMD_ORBIT_ZERO) begin
          wait_phase(3);
          command(CMD_ORBIT_ZERO);
          wait_phase(0);
          check(sched.orbit != 0, "orbit counter did not move");
        end
        wait_phase(p);
        orbit_before = longint'(sched.orbit);
        command(commands[c]);
        if (p != PERIOD - 1) wait_phase(0);
        case (commands[c])
          CMD_RESYNC: begin
            check(resync && !link_reset, "resync pulse missing at period start");
            check(sched.orbit == 0, "orbit not cleared by resync");
          end
          CMD_LINK_RESET: begin
            check(resync && link_reset, "link-reset pulses missing at period start");
            check(sched.orbit == 0, "orbit not cleared by link-reset");
          end
          default: begin
            check(sched.bx == 0, "orbit-zero did not give BX 0");
            check(sched.orbit == 32'(orbit_before + 1), "orbit-zero did not count an orbit");
          end
        endcase
        @(negedge clk);
        check(!resync && !link_reset, "pulse longer than one cycle");
        cycles($urandom_range(15, 0));
      end
    end

    // Two commands in one period
    wait_phase(1);
    command(CMD_RESYNC);
    wait_phase(6);
    command(CMD_ORBIT_ZERO);
    wait_phase(0);
    check(resync && sched.bx == 0 && sched.orbit == 0, "resync with orbit-zero");
    wait_phase(3);
    command(CMD_LINK_RESET);
    command(CMD_RESYNC);
    wait_phase(0);
    check(resync && link_reset, "link-reset with resync");
  endtask

  task automatic test_orbit_zero();
    int realigns;

    // Mismatch
    jump_to(100);
    wait_phase(4);
    command(CMD_ORBIT_ZERO);
    wait_phase(0);
    check(sched.bx == 0, "orbit-zero BX");
    wait_phase(PERIOD - 1);
    check(sched.realign, "realign flag after an orbit-zero miss");
    read_expect(TIMING, ADDR_OZ_MISS, 32'(tm.oz_miss), "OZ_MISS");

    // Counter already at the wrap
    jump_to(L - 3);
    wait_bx_phase(L - 1, 7);
    realigns = realign_count;
    command(CMD_ORBIT_ZERO);
    wait_phase(0);
    check(sched.bx == 0, "orbit-zero at the wrap");
    cycles(PERIOD);
    check(realign_count == realigns, "realign flag without a miss");
    csr_read(TIMING, ADDR_OZ_MISS, rd_data, rd_resp);
  endtask

  task automatic test_orbit_wrap();
    logic [31:0] orbit;
    jump_to(L - 4);
    orbit = sched.orbit;
    wait_bx_phase(0, 0);
    check(sched.orbit == orbit + 1, "orbit counter at the wrap");
    read_expect(TIMING, ADDR_ORBIT, orbit + 1, "ORBIT");

    // One whole orbit by counting
    wait_bx_phase(L - 1, 9);
    wait_bx_phase(0, 0);
    check(sched.orbit == orbit + 2, "orbit counter after a full orbit");
    read_expect(TIMING, ADDR_ORBIT, orbit + 2, "ORBIT");
    csr_read(TIMING, ADDR_BX, rd_data, rd_resp);
  endtask

  // ---------------------------------------------------------------------------
  // Moving the schedule
  // ---------------------------------------------------------------------------

  localparam int EARLIER[6] = '{10, 25, 39, 40, 49, 50};

  task automatic test_alignment();
    int bx_before;
    int expect_bx;
    logic [31:0] aligns;
    logic [31:0] skips;

    write(TIMING, ADDR_ALIGNS, 0);
    write(TIMING, ADDR_SKIPS, 0);
    for (int d = -9; d <= 9; d++) begin
      int p;
      p = $urandom_range(PERIOD - 1, 0);
      csr_read(TIMING, ADDR_ALIGNS, aligns, rd_resp);
      csr_read(TIMING, ADDR_SKIPS, skips, rd_resp);
      wait_phase(p);
      bx_before = int'(sched.bx);
      request_shift(d);
      wait_phase(0);
      @(negedge clk);
      if (d > 0) begin
        expect_bx = (bx_before + 1) % L;
        check(last_stretch == d, $sformatf("later by %0d: stretch %0d", d, last_stretch));
      end else if (d < 0) begin
        // Short periods for P+1 (and P+2 when 9 earlier), then the requested phase 0
        expect_bx = (bx_before + (d == -9 ? 3 : 2)) % L;
        check(last_stretch == (d == -9 ? 7 : d == -8 ? 0 : PERIOD - 2 + d),
              $sformatf("earlier by %0d: stretch %0d", -d, last_stretch));
      end else begin
        expect_bx = (bx_before + 1) % L;
        check(last_stretch == 0, "identical request stretched the period");
      end
      check(sched.bx == 12'(expect_bx), $sformatf("shift %0d: BX %0d, expected %0d", d,
                                                  sched.bx, expect_bx));
      wait_phase(PERIOD - 1);
      check(!sched.realign, $sformatf("shift %0d: realign %0d", d, sched.realign));
      read_expect(TIMING, ADDR_ALIGNS, aligns + (d != 0), "ALIGNS");
      read_expect(TIMING, ADDR_SKIPS, skips, "SKIPS");
    end

    // A request while the period is stretched replaces the first
    wait_phase(8);
    request_shift(7);
    cycles(3);
    check(!sched.run, "no stretch");
    request_shift(-3);
    wait_phase(0);
    cycles(30);

    // Moves earlier than one period, checked cycle by cycle against the model
    foreach (EARLIER[i]) begin
      int shorts;
      csr_read(TIMING, ADDR_SKIPS, skips, rd_resp);
      wait_phase($urandom_range(PERIOD - 1, 0));
      shorts = 0;
      request_shift(-EARLIER[i]);
      do begin
        @(negedge clk);
        if (sched.short_end) shorts++;
      end while (!(sched.run && sched.phase == 0));
      check((shorts != 0) == (EARLIER[i] <= 49), $sformatf("earlier by %0d: %0d short periods",
                                                           EARLIER[i], shorts));
      read_expect(TIMING, ADDR_SKIPS, skips + (EARLIER[i] > 49 ? 5 : 0),
                  "SKIPS");
      cycles(30);
    end

    // Two requests in one period, and a jump across many crossings
    wait_phase(2);
    request_shift(4);
    cycles(2);
    request_shift(2);
    cycles(30);
    jump_to(2000);
    jump_to(10);

    // Clearing one counter leaves the others
    write(TIMING, ADDR_OZ_MISS, 0);
    write(TIMING, ADDR_BX, 0);
    csr_read(TIMING, ADDR_SKIPS, rd_data, rd_resp);
    check(rd_data > 1000, "SKIPS lost its count");
    csr_read(TIMING, ADDR_ALIGNS, rd_data, rd_resp);
    check(rd_data != 0, "ALIGNS lost its count");
  endtask

  // ---------------------------------------------------------------------------
  // Bank swap
  // ---------------------------------------------------------------------------

  // Falling edge before cycle C+offset of the coming wrap, with C its cutoff
  // cycle. Stimulus driven now lands in C+offset.
  task automatic wait_cutoff_offset(int offset, output longint cutoff);
    int position;
    position = ((L - 1) * PERIOD + PERIOD - 1 + offset + L * PERIOD) % (L * PERIOD);
    wait_bx_phase(position / PERIOD, position % PERIOD);
    cutoff = now + 1 - offset;
  endtask

  task automatic test_swap();
    int          cutoffs;
    int          seq_zero;
    int          realigns;
    longint      cutoff;
    logic [31:0] misses;

    // Register arm well before the cutoff
    jump_to(L - 8);
    cutoffs = cutoff_count;
    write(GLOBAL, ADDR_SWAP, 1);
    @(negedge clk);
    check(swap_pending, "SWAP write did not arm");
    csr_read(TIMING, ADDR_TIMING_STATUS, rd_data, rd_resp);
    check(rd_data[4], "timing STATUS without the pending swap");
    wait_bx_phase(0, 0);
    seq_zero = int'(sched.seq);
    check(cutoff_count == cutoffs + 1 && cutoff_bx == L - 1, "cutoff at the wrap");
    wait_swap_go(30);
    check(go_bx == 0 && go_seq == seq_zero && go_cycle == cutoff_cycle + PERIOD,
          "swap_go at the end of the first period of the orbit");
    @(negedge clk);
    check(!swap_pending, "swap still pending after swap_go");

    // Register arm between the cutoff and swap_go waits for the next orbit
    jump_to(L - 6);
    write(GLOBAL, ADDR_SWAP, 1);
    wait_bx_phase(0, 1);
    write(GLOBAL, ADDR_SWAP, 32'hFFFF_FFFF);
    wait_swap_go(30);
    @(negedge clk);
    check(swap_pending, "late arm was lost");
    jump_to(L - 5);
    cutoffs = cutoff_count;
    wait_swap_go(100);
    check(cutoff_count == cutoffs + 1, "late arm did not swap at the next wrap");
    @(negedge clk);
    check(!swap_pending, "pending after the second swap");

    // A SWAP write without bit 0 does nothing
    csr_write(GLOBAL, ADDR_SWAP, 32'hFFFF_FFFE, 4'hF, wr_resp);
    csr_write(GLOBAL, ADDR_SWAP, 32'h1, 4'hE, wr_resp);
    cycles(3);
    check(!swap_pending, "SWAP write without bit 0 armed");

    // Command arm before the cutoff
    jump_to(L - 6);
    wait_bx_phase(L - 2, 3);
    command(CMD_BANK_SWAP);
    cutoffs = cutoff_count;
    wait_swap_go(40);
    check(cutoff_count == cutoffs + 1, "command arm before the cutoff");

    // Command from C-12 to C+1 with nothing armed. Up to C it joins the swap
    // at C and leaves nothing pending, from C+1 it arms the next wrap.
    for (int offset = -12; offset <= 1; offset++) begin
      // A swap left over from a failed case would hide the next one
      if (swap_pending) begin
        check(0, $sformatf("armed before the command at C%0d", offset));
        jump_to(L - 3);
        wait_swap_go(60);
      end
      jump_to(L - 4);
      cutoffs = cutoff_count;
      wait_cutoff_offset(offset, cutoff);
      command(CMD_BANK_SWAP);
      if (offset <= 0) begin
        wait_swap_go(3 * PERIOD);
        check(cutoff_count == cutoffs + 1 && cutoff_cycle == cutoff &&
              go_cycle == cutoff + PERIOD,
              $sformatf("command at C%0d: cutoff at %0d, expected %0d", offset, cutoff_cycle,
                        cutoff));
        @(negedge clk);
        check(!swap_pending, $sformatf("command at C%0d: pending after the swap", offset));
        csr_read(TIMING, ADDR_TIMING_STATUS, rd_data, rd_resp);
        check(!rd_data[4], $sformatf("command at C%0d: timing STATUS pending", offset));
      end else begin
        wait_bx_phase(0, PERIOD - 1);
        check(!swap_pending, "command at C+1: pending before the next period");
        @(negedge clk);
        check(cutoff_count == cutoffs && swap_pending, "command at C+1: not armed at C+11");
        jump_to(L - 3);
        wait_swap_go(60);
        check(cutoff_count == cutoffs + 1, "command at C+1: no swap at the next wrap");
        @(negedge clk);
        check(!swap_pending, "command at C+1: pending after the swap");
      end
    end

    // With an orbit-zero the command still joins the swap, with a resync it
    // arms the next wrap
    jump_to(L - 4);
    cutoffs = cutoff_count;
    wait_cutoff_offset(-6, cutoff);
    command(CMD_BANK_SWAP);
    wait_cutoff_offset(-2, cutoff);
    command(CMD_ORBIT_ZERO);
    wait_swap_go(3 * PERIOD);
    check(cutoff_count == cutoffs + 1 && cutoff_cycle == cutoff, "command with an orbit-zero");
    jump_to(L - 4);
    cutoffs = cutoff_count;
    wait_cutoff_offset(-6, cutoff);
    command(CMD_BANK_SWAP);
    wait_cutoff_offset(-2, cutoff);
    command(CMD_RESYNC);
    wait_phase(0);
    check(cutoff_count == cutoffs && swap_pending, "command with a resync");
    jump_to(L - 3);
    wait_swap_go(60);
    check(cutoff_count == cutoffs + 1, "command with a resync: no swap at the next wrap");

    // Command and SWAP write in the cutoff period give one swap
    jump_to(L - 5);
    wait_bx_phase(L - 1, 0);
    write(GLOBAL, ADDR_SWAP, 1);
    command(CMD_BANK_SWAP);
    cutoffs = cutoff_count;
    wait_swap_go(40);
    check(cutoff_count == cutoffs + 1, "merged arm");
    @(negedge clk);
    check(!swap_pending, "command and write gave two swaps");

    // Orbit-zero from C-9 to C finds the counter at 0 and leaves the cutoff
    for (int distance = 0; distance < PERIOD; distance++) begin
      csr_read(TIMING, ADDR_OZ_MISS, misses, rd_resp);
      jump_to(L - 4);
      write(GLOBAL, ADDR_SWAP, 1);
      cutoffs = cutoff_count;
      wait_cutoff_offset(-distance, cutoff);
      realigns = realign_count;
      command(CMD_ORBIT_ZERO);
      wait_swap_go(3 * PERIOD);
      check(cutoff_count == cutoffs + 1 && cutoff_cycle == cutoff &&
            go_cycle == cutoff + PERIOD,
            $sformatf("orbit-zero at C-%0d: cutoff at %0d, expected %0d", distance, cutoff_cycle,
                      cutoff));
      @(negedge clk);
      check(!swap_pending, $sformatf("orbit-zero at C-%0d: pending after the swap", distance));
      check(realign_count == realigns, $sformatf("orbit-zero at C-%0d: realign flag", distance));
      read_expect(TIMING, ADDR_OZ_MISS, misses, "OZ_MISS after an orbit-zero at the wrap");
    end

    // Orbit-zero at C-10 gives BX 0 in place of the cutoff's period
    jump_to(L - 4);
    write(GLOBAL, ADDR_SWAP, 1);
    cutoffs = cutoff_count;
    wait_cutoff_offset(-10, cutoff);
    command(CMD_ORBIT_ZERO);
    cycles(3 * PERIOD);
    check(cutoff_count == cutoffs && swap_pending, "swap after an orbit-zero miss");

    // Orbit-zero in mid orbit, then the natural wrap
    wait_phase(4);
    command(CMD_ORBIT_ZERO);
    cycles(3 * PERIOD);
    check(cutoff_count == cutoffs && swap_pending, "swap at a mid-orbit orbit-zero");

    // Resync at the wrap
    jump_to(L - 3);
    wait_bx_phase(L - 1, 2);
    command(CMD_RESYNC);
    cycles(3 * PERIOD);
    check(cutoff_count == cutoffs && swap_pending, "swap at a resync");

    // Wrap reached by a move
    jump_to(L - 1);
    cycles(3 * PERIOD);
    check(cutoff_count == cutoffs && swap_pending, "swap after a move to the last BX");

    // Move due at the wrap
    jump_to(L - 3);
    wait_bx_phase(L - 1, 4);
    request_shift(3);
    cycles(3 * PERIOD);
    check(cutoff_count == cutoffs && swap_pending, "swap with a move at the wrap");

    jump_to(L - 3);
    wait_swap_go(60);
    check(cutoff_count == cutoffs + 1, "natural wrap after the special cases");
    @(negedge clk);
    check(!swap_pending, "pending after the last swap");

    // Bank-swap command in every phase
    for (int p = 0; p < PERIOD; p++) begin
      wait_phase(p);
      command(CMD_BANK_SWAP);
    end
    jump_to(L - 2);
    cutoffs = cutoff_count;
    wait_swap_go(60);
    @(negedge clk);
    check(cutoff_count == cutoffs + 1 && !swap_pending, "commands in every phase");
  endtask

  // ---------------------------------------------------------------------------
  // Trigger
  // ---------------------------------------------------------------------------

  task automatic test_trigger();
    logic [15:0][7:0] latent;
    int score;
    int seq;
    int prescales[4] = '{0, 1, 2, 7};
    logic [31:0] count;

    seq = 0;
    write(TRIGGER, ADDR_PRESCALE, 1);

    // Thresholds at and around the score
    repeat (6) begin
      latent = random_latent(90);
      score = score_of(latent);
      for (int delta = -1; delta <= 1; delta++) begin
        write(TRIGGER, ADDR_THR_HI, 32'(score + delta));
        write(TRIGGER, ADDR_THR_LO, 32'(score - delta));
        cycles(2);
        send_crossing(seq++, latent, $urandom_range(1, 0) == 1);
        cycles(2);
        check(enc_result.valid, "result not three cycles after the beat");
        check(enc_result.trig[1] == (score >= score + delta), "high bit at the threshold");
        cycles(4);
      end
    end

    csr_read(TRIGGER, ADDR_CNT_HI, rd_data, rd_resp);
    csr_read(TRIGGER, ADDR_CNT_LO, rd_data, rd_resp);

    // Largest and smallest scores
    for (int k = 0; k < 16; k++) latent[k] = 8'h80;
    write(TRIGGER, ADDR_THR_HI, 32'h40000);
    cycles(2);
    send_crossing(seq++, latent, 1'b1);
    cycles(8);
    latent = '0;
    write(TRIGGER, ADDR_THR_HI, 0);
    write(TRIGGER, ADDR_THR_LO, 0);
    cycles(2);
    send_crossing(seq++, latent, 1'b0);
    cycles(8);

    // Prescaler with passing and failing data
    write(TRIGGER, ADDR_THR_HI, 32'hFFFFF);
    write(TRIGGER, ADDR_THR_LO, 60000);
    foreach (prescales[i]) begin
      write(TRIGGER, ADDR_PRESCALE, prescales[i]);
      cycles(2);
      repeat (24) begin
        send_crossing(seq++, random_latent(85), 1'b0);
        cycles($urandom_range(9, 1));
      end
      cycles(6);
    end

    // Crossings at the closest spacing that keeps the results apart. The
    // encoder sends one layer-two beat per period, so the trigger never sees
    // two beats in adjacent cycles.
    repeat (8) begin
      send_crossing(seq++, random_latent(85), 1'b0);
      cycles(1);
    end
    cycles(6);

    // Bypass beats are ignored
    q_beat        = '0;
    q_beat.valid  = 1'b1;
    q_beat.layer2 = 1'b1;
    q_beat.value  = random_latent(50);
    @(negedge clk);
    q_beat = '0;
    cycles(6);

    // Counter clears racing a count
    write(TRIGGER, ADDR_THR_HI, 0);
    write(TRIGGER, ADDR_THR_LO, 0);
    cycles(2);
    send_crossing(seq++, random_latent(20), 1'b0);
    cycles(6);
    fork
      send_crossing(seq++, random_latent(20), 1'b0);
      begin
        cycles(2);
        csr_write(TRIGGER, ADDR_CNT_HI, 0, 4'h0, wr_resp);
      end
    join
    cycles(4);
    check(wr_handshake[TRIGGER] == result_cycle, "CNT_HI clear did not meet the count");
    read_expect(TRIGGER, ADDR_CNT_HI, 0, "CNT_HI after the race");
    fork
      send_crossing(seq++, random_latent(20), 1'b0);
      begin
        cycles(2);
        write(TRIGGER, ADDR_CNT_LO, 32'h1234);
      end
    join
    cycles(4);
    check(wr_handshake[TRIGGER] == result_cycle, "CNT_LO clear did not meet the count");
    read_expect(TRIGGER, ADDR_CNT_LO, 0, "CNT_LO after the race");
    send_crossing(seq++, random_latent(20), 1'b0);
    cycles(6);
    read_expect(TRIGGER, ADDR_CNT_HI, 2, "CNT_HI after the race and two counts");

    // Saturation
    @(negedge clk);
    force u_trigger.u_cnt_hi.u_count.copy0 = 32'hFFFF_FFFD;
    force u_trigger.u_cnt_hi.u_count.copy1 = 32'hFFFF_FFFD;
    force u_trigger.u_cnt_hi.u_count.copy2 = 32'hFFFF_FFFD;
    release u_trigger.u_cnt_hi.u_count.copy0;
    release u_trigger.u_cnt_hi.u_count.copy1;
    release u_trigger.u_cnt_hi.u_count.copy2;
    tr.cnt_hi = 64'hFFFF_FFFD;
    repeat (4) begin
      send_crossing(seq++, random_latent(20), 1'b0);
      cycles(5);
      csr_read(TRIGGER, ADDR_CNT_HI, count, rd_resp);
    end
    check(count == 32'hFFFF_FFFF, "CNT_HI did not saturate");
    write(TRIGGER, ADDR_CNT_HI, 0);
    read_expect(TRIGGER, ADDR_CNT_HI, 0, "CNT_HI after clear");
    write(TRIGGER, ADDR_PRESCALE, 1);
  endtask

  // ---------------------------------------------------------------------------
  // Mode changes and clock enables
  // ---------------------------------------------------------------------------

  task automatic test_clock_enables();
    int on_cycles;

    write(GLOBAL, ADDR_MODE, ZERO_SUPPRESSION_MODE);
    check(clk_en.bypass && clk_en.encoder, "enables right after the change to bypass");
    on_cycles = 0;
    while (clk_en.encoder) begin
      on_cycles++;
      @(negedge clk);
    end
    check(on_cycles == DRAIN, $sformatf("encoder drain %0d cycles", on_cycles));
    check(!clk_en.trigger, "trigger still clocked after the drain");

    // Trigger gated in bypass
    send_crossing(0, random_latent(50), 1'b0);
    cycles(6);

    write(GLOBAL, ADDR_MODE, TOP12_MODE);
    cycles(10);
    write(GLOBAL, ADDR_MODE, 3);
    check(cfg_mode == TOP12_MODE, "MODE 3 changed the mode");
    write(GLOBAL, ADDR_MODE, ENCODER_MODE);
    check(clk_en.encoder && clk_en.trigger && clk_en.bypass, "enables after the change back");
    on_cycles = 0;
    while (clk_en.bypass) begin
      on_cycles++;
      @(negedge clk);
    end
    check(on_cycles == DRAIN, $sformatf("bypass drain %0d cycles", on_cycles));

    // A short visit to bypass
    write(GLOBAL, ADDR_MODE, ZERO_SUPPRESSION_MODE);
    cycles(20);
    write(GLOBAL, ADDR_MODE, ENCODER_MODE);
    cycles(DRAIN + 10);

    // Register enables
    for (int b = 0; b < 5; b++) begin
      write(GLOBAL, ADDR_CLK_EN, 32'h1F ^ (1 << b));
      cycles(3);
    end
    write(GLOBAL, ADDR_CLK_EN, 32'h1F);
    send_crossing(1, random_latent(50), 1'b0);
    cycles(6);
  endtask

  // ---------------------------------------------------------------------------
  // Upsets
  // ---------------------------------------------------------------------------

  task automatic test_upsets();
    logic [31:0] flipped;
    @(negedge clk);
    flipped = ~u_timing.u_orbit.copy0;
    force u_timing.u_orbit.copy1 = flipped;
    release u_timing.u_orbit.copy1;
    @(negedge clk);
    check(!timing_upset && u_timing.u_orbit.copy1 == u_timing.u_orbit.copy0,
          "timing copy not repaired");
    read_expect(GLOBAL, ADDR_UPSET + 4 * UPSET_TIMING, 1, "timing upset count");

    force u_trigger.u_thr_hi.copy2 = 20'h12345;
    release u_trigger.u_thr_hi.copy2;
    @(negedge clk);
    check(!trigger_upset && u_trigger.u_thr_hi.copy2 == u_trigger.u_thr_hi.copy0,
          "trigger copy not repaired");
    read_expect(GLOBAL, ADDR_UPSET + 4 * UPSET_TRIGGER, 1, "trigger upset count");

    force u_clock_ctrl.u_scratch.copy0 = 32'h0BAD_0BAD;
    release u_clock_ctrl.u_scratch.copy0;
    @(negedge clk);
    check(u_clock_ctrl.u_scratch.copy0 == u_clock_ctrl.u_scratch.copy1,
          "global copy not repaired");
    read_expect(GLOBAL, ADDR_UPSET + 4 * UPSET_GLOBAL, 1, "global upset count");

    // Upsets of other units, and a clear racing a count
    extra_upset[UPSET_LINK] = 1'b1;
    cycles(7);
    extra_upset[UPSET_LINK] = 1'b0;
    read_expect(GLOBAL, ADDR_UPSET + 4 * UPSET_LINK, 7, "link upset count");
    fork
      write(GLOBAL, ADDR_UPSET + 4 * UPSET_DECODER, 0);
      begin
        @(negedge clk);
        extra_upset[UPSET_DECODER] = 1'b1;
        @(negedge clk);
        extra_upset[UPSET_DECODER] = 1'b0;
      end
    join
    check(wr_handshake[GLOBAL] == upset_seen, "decoder upset did not meet the clear");
    read_expect(GLOBAL, ADDR_UPSET + 4 * UPSET_DECODER, 0, "decoder count after the race");
    for (int u = 0; u < UPSET_UNITS; u++) csr_read(GLOBAL, ADDR_UPSET + 16'(4 * u), rd_data, rd_resp);
  endtask

  // ---------------------------------------------------------------------------
  // Counter saturation
  // ---------------------------------------------------------------------------

  localparam logic [31:0] FULL = 32'hFFFF_FFFF;

  localparam int COUNTER_OZ_MISS     = 0;
  localparam int COUNTER_ALIGNS      = 1;
  localparam int COUNTER_SKIPS       = 2;
  localparam int COUNTER_CNT_HI      = 3;
  localparam int COUNTER_CNT_LO      = 4;
  localparam int COUNTER_UPSET_LINK  = 5;
  localparam int COUNTER_UPSET_DECODER = 6;
  localparam int COUNTERS            = 7;

  bit          watch_deposits = 1'b0;
  int          deposit_upsets = 0;
  int          counter_seq = 0;
  logic [31:0] deposit_value;

  // A deposit that left the copies apart would show here as an upset
  always @(posedge clk) begin
    if (watch_deposits && (timing_upset || trigger_upset || global_upset)) deposit_upsets++;
  end

  // All three copies in one step, so the voters see no disagreement
  `define SAE_DEPOSIT(cell) \
    begin \
      force cell.u_count.copy0 = deposit_value; \
      force cell.u_count.copy1 = deposit_value; \
      force cell.u_count.copy2 = deposit_value; \
      release cell.u_count.copy0; \
      release cell.u_count.copy1; \
      release cell.u_count.copy2; \
    end

  function automatic string counter_name(int counter);
    case (counter)
      COUNTER_OZ_MISS:    return "OZ_MISS";
      COUNTER_ALIGNS:     return "ALIGNS";
      COUNTER_SKIPS:      return "SKIPS";
      COUNTER_CNT_HI:     return "CNT_HI";
      COUNTER_CNT_LO:     return "CNT_LO";
      COUNTER_UPSET_LINK: return "link upset counter";
      default:            return "decoder upset counter";
    endcase
  endfunction

  function automatic int counter_child(int counter);
    case (counter)
      COUNTER_OZ_MISS, COUNTER_ALIGNS, COUNTER_SKIPS: return TIMING;
      COUNTER_CNT_HI, COUNTER_CNT_LO:                 return TRIGGER;
      default:                                        return GLOBAL;
    endcase
  endfunction

  function automatic csr_addr_t counter_addr(int counter);
    case (counter)
      COUNTER_OZ_MISS:    return ADDR_OZ_MISS;
      COUNTER_ALIGNS:     return ADDR_ALIGNS;
      COUNTER_SKIPS:      return ADDR_SKIPS;
      COUNTER_CNT_HI:     return ADDR_CNT_HI;
      COUNTER_CNT_LO:     return ADDR_CNT_LO;
      COUNTER_UPSET_LINK: return ADDR_UPSET + 4 * UPSET_LINK;
      default:            return ADDR_UPSET + 4 * UPSET_DECODER;
    endcase
  endfunction

  // Crossings skipped by one move 50 cycles earlier, (b - c) mod ORBIT_LEN with b = c + 5
  function automatic int unsigned counter_step(int counter);
    return counter == COUNTER_SKIPS ? 5 : 1;
  endfunction

  // Preload at a falling taken, in the design and in the model
  task automatic preload(int counter, logic [31:0] value);
    @(negedge clk);
    deposit_value = value;
    case (counter)
      COUNTER_OZ_MISS: begin
        `SAE_DEPOSIT(u_timing.u_oz_miss)
        tm.oz_miss = value;
      end
      COUNTER_ALIGNS: begin
        `SAE_DEPOSIT(u_timing.u_aligns)
        tm.aligns = value;
      end
      COUNTER_SKIPS: begin
        `SAE_DEPOSIT(u_timing.u_skips)
        tm.skips = value;
      end
      COUNTER_CNT_HI: begin
        `SAE_DEPOSIT(u_trigger.u_cnt_hi)
        tr.cnt_hi = value;
      end
      COUNTER_CNT_LO: begin
        `SAE_DEPOSIT(u_trigger.u_cnt_lo)
        tr.cnt_lo = value;
      end
      COUNTER_UPSET_LINK: begin
        `SAE_DEPOSIT(u_clock_ctrl.g_upset[UPSET_LINK].u_counter)
        gm.upset_count[UPSET_LINK] = value;
      end
      default: begin
        `SAE_DEPOSIT(u_clock_ctrl.g_upset[UPSET_DECODER].u_counter)
        gm.upset_count[UPSET_DECODER] = value;
      end
    endcase
  endtask

  // Write at the rising taken right after this falling taken, and tell whether it was taken there
  task automatic write_next_edge(int child, csr_addr_t addr, output longint taken);
    longint target;
    target = now + 1;
    wr_req_valid[child] = 1'b1;
    wr_req[child].addr  = addr;
    wr_req[child].data  = FULL;
    wr_req[child].strb  = 4'hF;
    do @(posedge clk); while (!wr_req_ready[child]);
    @(negedge clk);
    wr_req_valid[child] = 1'b0;
    taken = wr_handshake[child];
    check(taken == target, $sformatf("write taken at %0d, wanted at %0d", taken, target));
    while (!wr_rsp_valid[child]) @(negedge clk);
  endtask

  // Orbit-zero away from the wrap, so the counter would not have been 0
  task automatic orbit_zero_miss();
    do wait_phase(4); while (sched.bx == 12'(L - 1));
    command(CMD_ORBIT_ZERO);
    wait_phase(0);
  endtask

  // One event of the counter, counted by the time this returns. With clear
  // set, a write to the counter is taken at the taken that counts the event.
  task automatic counter_event(int counter, bit clear = 1'b0);
    longint taken;
    longint event_cycle;
    case (counter)
      COUNTER_OZ_MISS, COUNTER_ALIGNS, COUNTER_SKIPS: begin
        if (counter == COUNTER_OZ_MISS) orbit_zero_miss();
        else begin
          wait_phase(3);
          request_shift(counter == COUNTER_ALIGNS ? 3 : -50);
          wait_phase(0);
        end
        if (clear) begin
          write_next_edge(TIMING, counter_addr(counter), taken);
          event_cycle = last_start;
        end
        if (counter == COUNTER_OZ_MISS) begin
          wait_phase(PERIOD - 1);
          check(sched.realign, "orbit-zero miss without the realign flag");
        end
        cycles(2);
      end
      COUNTER_CNT_HI, COUNTER_CNT_LO: begin
        fork
          send_crossing(counter_seq++, random_latent(20), 1'b0);
          if (clear) begin
            cycles(3);
            write_next_edge(TRIGGER, counter_addr(counter), taken);
          end
        join
        cycles(5);
        event_cycle = result_cycle;
      end
      default: begin
        int upset_unit;
        upset_unit = counter == COUNTER_UPSET_LINK ? UPSET_LINK : UPSET_DECODER;
        @(negedge clk);
        event_cycle = now + 1;
        extra_upset[upset_unit] = 1'b1;
        if (clear) begin
          fork
            write_next_edge(GLOBAL, counter_addr(counter), taken);
            begin
              @(negedge clk);
              extra_upset[upset_unit] = 1'b0;
            end
          join
        end else begin
          @(negedge clk);
          extra_upset[upset_unit] = 1'b0;
        end
        cycles(2);
      end
    endcase
    if (clear) begin
      check(taken == event_cycle, $sformatf("%s: write at %0d missed the event at %0d",
                                          counter_name(counter), taken, event_cycle));
    end
  endtask

  task automatic expect_count(int counter, logic [31:0] value, string what);
    read_expect(counter_child(counter), counter_addr(counter), value,
                $sformatf("%s %s", counter_name(counter), what));
  endtask

  task automatic saturate_counter(int counter);
    int unsigned step;
    logic [31:0] value;
    step = counter_step(counter);

    // Single steps up to the limit, then events at the limit
    value = FULL - 2 * step;
    preload(counter, value);
    expect_count(counter, value, "after the preload");
    repeat (4) begin
      counter_event(counter);
      value = (FULL - value < step) ? FULL : value + step;
      expect_count(counter, value, "stepping to the limit");
    end
    expect_count(counter, FULL, "held");

    // A write clears the saturated count
    write(counter_child(counter), counter_addr(counter), FULL);
    expect_count(counter, 0, "after a write");

    // A step that would pass the limit. The preloads only ever raise the
    // count, because the counter cell asserts that it never falls without a clear.
    if (step > 1) begin
      preload(counter, FULL - step + 2);
      counter_event(counter);
      expect_count(counter, FULL, "after a step across the limit");
    end

    // Write and event at one taken leave 0
    preload(counter, FULL);
    counter_event(counter, 1'b1);
    expect_count(counter, 0, "after a write that met an event");

    // Counting resumes
    counter_event(counter);
    expect_count(counter, step, "after the clear");
    counter_event(counter);
    expect_count(counter, 2 * step, "after the clear");
  endtask

  task automatic test_counter_saturation();
    logic [31:0] upsets_before[3];
    int units[3] = '{UPSET_GLOBAL, UPSET_TIMING, UPSET_TRIGGER};

    foreach (units[i]) csr_read(GLOBAL, ADDR_UPSET + 16'(4 * units[i]), upsets_before[i], rd_resp);
    write(TRIGGER, ADDR_THR_HI, 0);
    write(TRIGGER, ADDR_THR_LO, 0);
    write(TRIGGER, ADDR_PRESCALE, 1);
    watch_deposits = 1'b1;
    deposit_upsets = 0;

    for (int counter = 0; counter < COUNTERS; counter++) saturate_counter(counter);

    watch_deposits = 1'b0;
    check(deposit_upsets == 0, $sformatf("upset seen in %0d cycles around the deposits",
                                         deposit_upsets));
    foreach (units[i]) begin
      read_expect(GLOBAL, ADDR_UPSET + 16'(4 * units[i]), upsets_before[i],
                  $sformatf("upset count of upset_unit %0d after the deposits", units[i]));
    end
    write(TRIGGER, ADDR_THR_HI, 32'hFFFFF);
    write(TRIGGER, ADDR_THR_LO, 32'hFFFFF);
  endtask

  `undef SAE_DEPOSIT

  // ---------------------------------------------------------------------------
  // Random traffic
  // ---------------------------------------------------------------------------

  // Commands, moves and swap arms at random, checked cycle by cycle by the model
  task automatic test_random_schedule(int steps);
    for (int i = 0; i < steps; i++) begin
      case ($urandom_range(9, 0))
        0, 1: begin
          fc_valid = 1'b1;
          fc_cmd   = 2'($urandom_range(3, 0));
          @(negedge clk);
          fc_valid = 1'b0;
        end
        2: request_shift(int'($urandom_range(18, 0)) - 9);
        3: request_position($urandom_range(L - 1, 0), $urandom_range(PERIOD - 1, 0));
        4: write(GLOBAL, ADDR_SWAP, 1);
        5: jump_to(L - 1 - $urandom_range(3, 0), 1'b0);
        6: csr_read(TIMING, ADDR_TIMING + 16'(4 * $urandom_range(5, 0)), rd_data, rd_resp);
        default: cycles($urandom_range(25, 1));
      endcase
    end
    cycles(3 * PERIOD);
  endtask

  // Crossings at random spacing with random thresholds and prescale
  task automatic test_random_trigger(int crossings);
    int seq;
    seq = 0;
    repeat (crossings / 16) begin
      write(TRIGGER, ADDR_THR_HI, $urandom_range(120000, 0));
      write(TRIGGER, ADDR_THR_LO, $urandom_range(60000, 0));
      write(TRIGGER, ADDR_PRESCALE, $urandom_range(9, 0));
      cycles(3);
      repeat (16) begin
        send_crossing(seq++, random_latent($urandom_range(127, 1)), $urandom_range(1, 0) == 0);
        cycles($urandom_range(12, 1));
      end
      cycles(4);
      csr_read(TRIGGER, ADDR_CNT_HI, rd_data, rd_resp);
      csr_read(TRIGGER, ADDR_CNT_LO, rd_data, rd_resp);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    void'($urandom(32'd20261));
    test_reset();
    test_registers();
    test_fast_commands();
    test_orbit_zero();
    test_orbit_wrap();
    test_alignment();
    test_swap();
    test_trigger();
    test_clock_enables();
    test_upsets();
    test_counter_saturation();
    test_random_schedule(3000);
    test_random_trigger(400);
    cycles(20);
    for (int c = 0; c < N_CHILD; c++) begin
      check(expect_rd[c].size() == 0 && expect_wr[c].size() == 0, "responses missing");
    end
    check(tr.pending.size() == 0, "trigger results missing");
    $display("cycles %0d, trigger results %0d, swaps %0d", now, result_count, go_count);
    verdict_given = 1'b1;
    if (errors == 0) begin
      $display("RESULT: PASS");
      $finish;
    end else begin
      $display("RESULT: FAIL");
      $fatal(1, "%0d errors", errors);
    end
  end

endmodule
