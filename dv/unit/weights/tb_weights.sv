// Unit testbench of the weight store
module tb_weights #(
    parameter int CHANNELS = 64,
    parameter int LATENT   = 16
);
  import sae_pkg::sae_cfg_t;
  import sae_pkg::sae_build;
  import sae_pkg::DATA_W;
  import sae_pkg::seq_t;
  import sae_pkg::sae_rd_req_t;
  import sae_pkg::sae_rd_rsp_t;
  import sae_pkg::sae_wr_req_t;
  import sae_pkg::sae_wr_rsp_t;
  import sae_pkg::sae_wt_rd_t;
  import sae_pkg::sae_bias_rd_t;
  import sae_pkg::sae_resp_e;
  import sae_pkg::RESP_OKAY;
  import sae_pkg::RESP_SLVERR;
  import sae_pkg::RESP_DECERR;

  localparam sae_cfg_t CFG = sae_build(CHANNELS, LATENT);
  localparam int MAX_CYC = 60000;
  localparam int RSP_WAIT = 3000;

  // Bank layout
  localparam int WEIGHT_SLICES = 32;
  localparam int WEIGHT_WORDS  = 10;
  localparam int BIAS_SLICES   = 8;
  localparam int BIAS_WORDS    = 6;
  localparam int SLICES        = WEIGHT_SLICES + BIAS_SLICES;
  localparam int NWORDS        = WEIGHT_SLICES * WEIGHT_WORDS + BIAS_SLICES * BIAS_WORDS;
  localparam int SCRUB_RESET   = 2;

  // Swap release and the old crossings each read class can still start after swap_go
  localparam int DRAIN_CYCLES = 43;
  localparam int OLD_WINDOW[4] = '{1, 2, 1, 2};

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------

  logic                                       clk = 1'b0;
  logic                                       rst_n = 1'b1;
  bit                                         debug = 0;
  logic         [            2:0]             rst_tmr_n;
  logic                                       rd_req_valid = 1'b0;
  logic                                       rd_req_ready;
  sae_rd_req_t                                rd_req = '0;
  logic                                       rd_rsp_valid;
  logic                                       rd_rsp_ready = 1'b0;
  sae_rd_rsp_t                                rd_rsp;
  logic                                       wr_req_valid = 1'b0;
  logic                                       wr_req_ready;
  sae_wr_req_t                                wr_req = '0;
  logic                                       wr_rsp_valid;
  logic                                       wr_rsp_ready = 1'b0;
  sae_wr_rsp_t                                wr_rsp;
  logic                                       array_en = 1'b1;
  logic                                       array_en_req = 1'b1;
  logic                                       array_en_next;
  sae_wt_rd_t                                 wt_rd = '0;
  logic         [  WEIGHT_SLICES-1:0][DATA_W-1:0] wt_data;
  logic                                       wt_ded;
  sae_bias_rd_t                               bias_rd = '0;
  logic         [BIAS_SLICES-1:0][DATA_W-1:0] bias_data;
  logic                                       bias_ded;
  logic                                       swap_cutoff = 1'b0;
  logic                                       swap_go = 1'b0;
  seq_t                                       swap_seq = '0;
  logic                                       full_cycle = 1'b1;  // no schedule moves here
  logic                                       init_done;
  logic                                       active_bank;
  logic                                       upset;

  assign rst_tmr_n = {3{rst_n}};

  always #5 clk = ~clk;

  sae_weight_store #(
      .CFG(CFG)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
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
      .array_en    (array_en),
      .wt_rd       (wt_rd),
      .wt_data     (wt_data),
      .wt_ded      (wt_ded),
      .bias_rd     (bias_rd),
      .bias_data   (bias_data),
      .bias_ded    (bias_ded),
      .swap_cutoff (swap_cutoff),
      .swap_go     (swap_go),
      .swap_seq    (swap_seq),
      .swap_armed  (1'b0),
      .full_cycle  (full_cycle),
      .init_done   (init_done),
      .status_bank (active_bank),
      .upset       (upset)
  );

  // ---------------------------------------------------------------------------
  // Reference model of the banks
  // ---------------------------------------------------------------------------

  logic [ 7:0] hsiao_column[64];
  logic [63:0] model_data  [ 2] [SLICES][WEIGHT_WORDS];
  logic [71:0] model_ded   [ 2] [SLICES][WEIGHT_WORDS];  // flips of an uncorrectable word
  int          busy        [ 2] [SLICES][WEIGHT_WORDS];  // outstanding slow-control accesses
  int          expect_corr [ 2];
  int          errors = 0;
  bit          verdict_given = 1'b0;
  int          cyc = 0;

  typedef struct packed {
    logic        valid;
    logic        bank;
    logic [5:0]  slice;
    logic [3:0]  word;
    logic        half;
    logic [31:0] data;
  } staged_t;

  staged_t staged;

  // Check matrix columns as listed in the specification
  initial begin
    int n;
    n = 0;
    for (int a = 0; a < 8; a++) begin
      for (int b = a + 1; b < 8; b++) begin
        for (int c = b + 1; c < 8; c++) begin
          hsiao_column[n] = 8'((1 << a) | (1 << b) | (1 << c));
          n++;
        end
      end
    end
    for (int i = 0; i < 8; i++) begin
      hsiao_column[56+i] = '0;
      for (int k = 0; k < 5; k++) hsiao_column[56+i][(i+k)%8] = 1'b1;
    end
  end

  function automatic logic [71:0] encode(logic [63:0] data);
    logic [7:0] check;
    check = '0;
    for (int d = 0; d < 64; d++) if (data[d]) check ^= hsiao_column[d];
    return {check, data};
  endfunction

  function automatic int words_of(int slice);
    return (slice < WEIGHT_SLICES) ? WEIGHT_WORDS : BIAS_WORDS;
  endfunction

  function automatic bit mapped(int slice, int word);
    if (slice < WEIGHT_SLICES) begin
      if (word < CFG.n_channels / 8) return 1;
      if (word == 8 || word == 9)
        return (slice % 4 < 2 ? 8 * (slice % 4) : 8 * (slice % 4 - 2)) < CFG.n_latent;
      return 0;
    end
    if (slice < SLICES) begin
      if (word < 4) return 1;
      if (word == 4 || word == 5) return 8 * (word - 4) + (slice - WEIGHT_SLICES) < CFG.n_latent;
    end
    return 0;
  endfunction

  // Data bits the store returns for a word: corrected, or raw when uncorrectable
  function automatic logic [63:0] read_value(int bank, int slice, int word);
    return model_data[bank][slice][word] ^ model_ded[bank][slice][word][63:0];
  endfunction

  task automatic fail(string msg);
    errors++;
    $display("%0t cycle %0d ERROR: %s", $time, cyc, msg);
    if (errors > 20) begin
      $display("RESULT: FAIL");
      $fatal(1, "too many errors");
    end
    if (verdict_given) begin
      $display("RESULT: FAIL");
      $fatal(1, "error after the verdict");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Storage access for upsets
  // ---------------------------------------------------------------------------

  logic [71:0] peek             [2][SLICES][WEIGHT_WORDS];
  logic        inject_go = 1'b0;
  int          inject_bank;
  int          inject_slice;
  int          inject_word;
  logic [71:0] inject_value;

  for (genvar b = 0; b < 2; b++) begin : g_pb
    for (genvar s = 0; s < SLICES; s++) begin : g_ps
      for (genvar w = 0; w < ((s < WEIGHT_SLICES) ? WEIGHT_WORDS : BIAS_WORDS); w++) begin : g_pw
        assign peek[b][s][w] = dut.g_bank[b].u_bank.g_slice[s].u_slice.u_regfile.g_word[w].word_q;
        always @(negedge clk) begin
          if (inject_go && inject_bank == b && inject_slice == s && inject_word == w) begin
            force dut.g_bank[b].u_bank.g_slice[s].u_slice.u_regfile.g_word[w].word_q = inject_value;
            #1;
            release dut.g_bank[b].u_bank.g_slice[s].u_slice.u_regfile.g_word[w].word_q;
          end
        end
      end
    end
  end

  function automatic bit clean(int bank, int slice, int word);
    return peek[bank][slice][word] == encode(model_data[bank][slice][word]);
  endfunction

  typedef struct {
    int          bank;
    int          slice;
    int          word;
    logic [71:0] mask;
    bit          ded;
    bit          zero_reads;
  } inject_t;

  inject_t inject_queue[$];

  // Flip bits of a stored word in the falling edge of the next cycle, before
  // any read driven in that cycle samples it
  task automatic flip(int bank, int slice, int word, logic [71:0] mask, bit ded = 0,
                      bit zero_reads = 0);
    inject_queue.push_back('{bank, slice, word, mask, ded, zero_reads});
    wait (inject_queue.size() == 0);
    @(posedge clk);
  endtask

  task automatic apply_inject();
    inject_t x;
    inject_go = 1'b0;
    if (inject_queue.size() == 0) return;
    x = inject_queue.pop_front();
    inject_bank  = x.bank;
    inject_slice = x.slice;
    inject_word  = x.word;
    inject_value = peek[x.bank][x.slice][x.word] ^ x.mask;
    inject_go    = 1'b1;
    if (x.ded) model_ded[x.bank][x.slice][x.word] = x.mask;
    if (x.zero_reads) array_reads[x.bank][x.slice][x.word] = 0;
    if (debug) $display("cycle %0d flip bank %0d slice %0d word %0d", cyc, x.bank, x.slice, x.word);
  endtask

  function automatic logic [71:0] one_bit();
    return 72'(1) << ($urandom % 72);
  endfunction

  function automatic logic [71:0] two_bits();
    int a;
    int b;
    a = $urandom % 72;
    b = (a + 1 + $urandom % 71) % 72;
    return (72'(1) << a) | (72'(1) << b);
  endfunction

  // ---------------------------------------------------------------------------
  // Array schedule and swap roles
  // ---------------------------------------------------------------------------

  // Crossing c reads its layer-one weights from cycle F of its period
  // (F = start + 10c) and its layer-one bias words 0 to 3 in F+2..F+5. Layer
  // two of c-1 reads its weights and bias words 4 and 5 in F+8 and F+9. The
  // schedule period that carries seq c ends at phase 9 in cycle F-11, and the
  // periods follow without gaps.
  int   sched_start;
  int   en_density = 50;
  bit   repeat_bias = 1;
  int   swap_go_cyc = 0;
  logic class_bank                                                     [4];
  int   swap_state;  // 0 idle, 1 after cutoff, 2 switching until the release
  int   swap_crossing = -1;
  int   last_old_crossing;
  seq_t model_swap_seq;
  int   drain_count;
  int   crossing_count;  // layer-one first reads since reset
  int   refresh_crossing = -1;
  int   array_reads                                                    [2] [SLICES][WEIGHT_WORDS];

  typedef struct {
    bit                           valid;
    logic [WEIGHT_SLICES-1:0]         wt_en;
    logic [BIAS_SLICES-1:0]       bias_en;
    logic [WEIGHT_SLICES-1:0][63:0]   wt_expect;
    logic [BIAS_SLICES-1:0][63:0] bias_expect;
    bit                           wt_ded;
    bit                           bias_ded;
  } array_expect_t;

  array_expect_t pending_expect[4];

  function automatic logic [WEIGHT_SLICES-1:0] random_en();
    logic [WEIGHT_SLICES-1:0] en;
    for (int s = 0; s < WEIGHT_SLICES; s++) en[s] = ($urandom % 100) < en_density;
    return en;
  endfunction

  // Classes: 0 layer-one weights, 1 layer-two weights, 2 layer-one bias, 3 layer-two bias
  logic swap_new_bank;

  function automatic int schedule_seq(int cycle);
    return (cycle - sched_start + 20) / 10;
  endfunction

  // A class moves at its first read of a crossing outside its window of old ones
  task automatic switch_class(int cls, bit first, seq_t seq);
    seq_t distance;
    distance = seq - model_swap_seq;
    if (swap_state == 2 && cyc > swap_go_cyc && class_bank[cls] != swap_new_bank && first &&
        int'(distance) < 8 - OLD_WINDOW[cls]) begin
      class_bank[cls] = swap_new_bank;
    end
  endtask

  // During a swap the class bank of a read is the bank of its crossing
  task automatic check_crossing_bank(int cls, int crossing);
    logic expected;
    if (swap_state == 0 || crossing < 0) return;
    expected = (crossing > last_old_crossing) ? swap_new_bank : !swap_new_bank;
    if (class_bank[cls] != expected) begin
      fail($sformatf("model reads crossing %0d of class %0d from bank %0d", crossing, cls,
                     class_bank[cls]));
    end
  endtask

  function automatic bit refresh_of(int crossing);
    return crossing >= 0 && crossing == refresh_crossing;
  endfunction

  task automatic drive_array();
    int                              rel;
    int                              c;
    int                              ph;
    sae_wt_rd_t                      wt;
    sae_bias_rd_t                    bias;
    logic          [  WEIGHT_SLICES-1:0] wt_force;
    logic          [BIAS_SLICES-1:0] bias_force;
    int                              wt_crossing;
    int                              bias_crossing;
    array_expect_t                   e;

    wt   = '0;
    bias = '0;
    e    = '{default: '0};
    rel  = cyc - sched_start;
    array_en_next = array_en_req;
    array_en <= array_en_next;
    wt_crossing   = -1;
    bias_crossing = -1;
    if (rel >= 0 && array_en_next) begin
      c  = rel / 10;
      ph = rel % 10;
      if (ph < CFG.n_channels / 8) begin
        wt.word = 4'(ph);
        wt.first = ph == 0;
        wt.layer2 = 0;
        wt.seq = seq_t'(c);
        wt.en = random_en();
        wt_crossing = c;
      end else if (ph >= 8) begin
        wt.word = 4'(ph);
        wt.first = ph == 8;
        wt.layer2 = 1;
        wt.seq = seq_t'(c - 1);
        wt.en = (c >= 1) ? random_en() : '0;
        wt_crossing = c - 1;
      end
      if (ph >= 2 && ph <= 5) begin
        bias.word = 3'(ph - 2);
        bias.first = ph == 2;
        bias.layer2 = 0;
        bias.seq = seq_t'(c);
        bias.en = 8'(random_en());
        bias_crossing = c;
      end else if (ph >= 8) begin
        bias.word = 3'(ph - 4);
        bias.first = ph == 8;
        bias.layer2 = 1;
        bias.seq = seq_t'(c - 1);
        bias.en = (c >= 1) ? 8'(random_en()) : '0;
        bias_crossing = c - 1;
      end else if (repeat_bias && ph < 2 && c >= 2) begin
        // Stress: word 5 stays on the port, so it is read in three cycles running
        bias.word = 3'd5;
        bias.layer2 = 1;
        bias.seq = seq_t'(c - 2);
        bias.en = 8'(random_en());
      end
    end

    // Class banks, with the switch of this cycle
    switch_class(wt.layer2 ? 1 : 0, wt.first, wt.seq);
    switch_class(bias.layer2 ? 3 : 2, bias.first, bias.seq);
    check_crossing_bank(wt.layer2 ? 1 : 0, wt_crossing);
    check_crossing_bank(bias.layer2 ? 3 : 2, bias_crossing);

    // Refresh: every 64th crossing reads all its mapped words
    wt_force   = '0;
    bias_force = '0;
    if (array_en_next && wt.first && !wt.layer2 && rel >= 0) begin
      if (crossing_count % 64 == 0) refresh_crossing = wt_crossing;
      crossing_count++;
    end
    if (array_en_next && wt_crossing >= 0 && refresh_of(wt_crossing)) begin
      for (int s = 0; s < WEIGHT_SLICES; s++) wt_force[s] = mapped(s, wt.word);
    end
    if (array_en_next && bias_crossing >= 0 && refresh_of(bias_crossing)) begin
      for (int l = 0; l < BIAS_SLICES; l++) bias_force[l] = mapped(WEIGHT_SLICES + l, bias.word);
    end

    wt_rd   <= wt;
    bias_rd <= bias;

    if (array_en_next && rel >= 0) begin
      int wb;
      int bb;
      wb = class_bank[wt.layer2?1 : 0];
      bb = class_bank[bias.layer2?3 : 2];
      e.valid = 1;
      e.wt_en = wt.en;
      e.bias_en = bias.en;
      for (int s = 0; s < WEIGHT_SLICES; s++) begin
        if (wt.en[s] || wt_force[s]) array_reads[wb][s][wt.word]++;
        if (wt.en[s]) begin
          e.wt_expect[s] = read_value(wb, s, wt.word);
          if (model_ded[wb][s][wt.word] != '0) e.wt_ded = 1;
        end
      end
      for (int l = 0; l < BIAS_SLICES; l++) begin
        if (bias.en[l] || bias_force[l]) array_reads[bb][WEIGHT_SLICES+l][bias.word]++;
        if (bias.en[l]) begin
          e.bias_expect[l] = read_value(bb, WEIGHT_SLICES + l, bias.word);
          if (model_ded[bb][WEIGHT_SLICES+l][bias.word] != '0) e.bias_ded = 1;
        end
      end
    end
    pending_expect[cyc%4] = e;
  endtask

  // Data for the request of cycle n is visible in cycle n+2
  task automatic check_array();
    array_expect_t e;
    e = pending_expect[(cyc+1)%4];
    if (!e.valid) return;
    for (int s = 0; s < WEIGHT_SLICES; s++) begin
      if (e.wt_en[s] && wt_data[s] !== e.wt_expect[s]) begin
        fail($sformatf("wt_data[%0d] %h expected %h", s, wt_data[s], e.wt_expect[s]));
      end
    end
    for (int l = 0; l < BIAS_SLICES; l++) begin
      if (e.bias_en[l] && bias_data[l] !== e.bias_expect[l]) begin
        fail($sformatf("bias_data[%0d] %h expected %h", l, bias_data[l], e.bias_expect[l]));
      end
    end
    if (wt_ded !== e.wt_ded) fail($sformatf("wt_ded %b expected %b", wt_ded, e.wt_ded));
    if (bias_ded !== e.bias_ded) fail($sformatf("bias_ded %b expected %b", bias_ded, e.bias_ded));
  endtask

  // Swap events, in cycles of the crossing schedule
  task automatic drive_swap();
    int cutoff_cyc;
    swap_cutoff <= 1'b0;
    swap_go     <= 1'b0;
    swap_seq    <= seq_t'(schedule_seq(cyc));

    // Release after D, the 43rd full-period cycle after the cutoff
    if (swap_state != 0) begin
      if (drain_count == DRAIN_CYCLES) begin
        for (int k = 0; k < 4; k++) class_bank[k] = swap_new_bank;
        swap_state = 0;
      end else if (full_cycle) begin
        drain_count++;
      end
    end

    if (swap_crossing < 0) return;
    cutoff_cyc = sched_start + 10 * swap_crossing - 11;
    if (cyc == cutoff_cyc) begin
      swap_cutoff <= 1'b1;
      swap_state        = 1;
      swap_new_bank     = !class_bank[0];
      last_old_crossing = swap_crossing;
      drain_count       = 0;
    end
    if (cyc == cutoff_cyc + 10) begin
      swap_go <= 1'b1;
      model_swap_seq = seq_t'(swap_crossing + 1);
      swap_state     = 2;
      swap_go_cyc    = cyc;
      swap_crossing  = -1;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Slow control
  // ---------------------------------------------------------------------------

  typedef struct {
    bit          check_data;
    logic [31:0] data;
    sae_resp_e   resp;
    bit          any_resp;
    int          bank;
    int          slice;
    int          word;
    int          issued;
  } sc_expect_t;

  sc_expect_t        rd_queue           [$];
  sc_expect_t        wr_queue           [$];
  sc_expect_t        rd_pending;
  sc_expect_t        wr_pending;
  int                rd_rate = 30;
  int                wr_rate = 30;
  int                ready_rate = 60;
  bit                sc_random = 1'b0;
  bit                writes_hold = 1'b0;
  int                active_share = 30;
  logic       [15:0] scrub_value;
  int                rd_done_count = 0;
  int                wr_done_count = 0;

  function automatic logic [15:0] bank_addr(int bank, int slice, int word, int half);
    return 16'(32'h8000 + bank * 32'h2000 + slice * 32'h80 + word * 8 + half * 4);
  endfunction

  function automatic bit write_role_ok(int bank);
    return swap_state == 0 && !swap_cutoff_now && bank != class_bank[0];
  endfunction

  bit swap_cutoff_now;

  // Expected outcome of a write accepted now, applied to the model in order
  function automatic sc_expect_t accept_write(logic [15:0] addr, logic [31:0] data,
                                              logic [3:0] strb);
    sc_expect_t x;
    x = '{
        check_data: 0,
        data: '0,
        resp: RESP_OKAY,
        any_resp: 0,
        bank: -1,
        slice: 0,
        word: 0,
        issued: 0
    };
    x.bank = -1;
    x.issued = cyc;
    if (addr >= 16'h8000 && addr < 16'hC000) begin
      int b;
      int s;
      int w;
      int h;
      logic [63:0] word_data;
      b = addr[13];
      s = addr[12:7];
      w = addr[6:3];
      h = addr[2];
      if (!mapped(s, w)) begin
        x.resp = RESP_DECERR;
        return x;
      end
      x.bank  = b;
      x.slice = s;
      x.word  = w;
      if (!write_role_ok(b)) begin
        x.resp = RESP_SLVERR;
        return x;
      end
      if (model_ded[b][s][w] != '0) begin
        if (strb != 4'hF) begin
          x.resp = RESP_SLVERR;
        end else if (staged.valid && staged.bank == b && staged.slice == s && staged.word == w &&
                     staged.half != h) begin
          word_data = '0;
          word_data[32*h+:32] = data;
          word_data[32*staged.half+:32] = staged.data;
          model_data[b][s][w] = word_data;
          model_ded[b][s][w] = '0;
          staged.valid = 0;
        end else begin
          staged = '{valid: 1, bank: b, slice: 6'(s), word: 4'(w), half: h, data: data};
        end
        return x;
      end
      word_data = model_data[b][s][w];
      for (int k = 0; k < 4; k++) if (strb[k]) word_data[32*h+8*k+:8] = data[8*k+:8];
      model_data[b][s][w] = word_data;
      return x;
    end
    case (addr)
      16'h2000: x.resp = RESP_SLVERR;
      16'h2004: begin
        if (strb[0]) scrub_value[7:0] = data[7:0];
        if (strb[1]) scrub_value[15:8] = data[15:8];
      end
      16'h2008, 16'h200C, 16'h2010, 16'h2014: ;
      default: x.resp = RESP_DECERR;
    endcase
    return x;
  endfunction

  function automatic sc_expect_t accept_read(logic [15:0] addr);
    sc_expect_t x;
    x = '{
        check_data: 0,
        data: '0,
        resp: RESP_OKAY,
        any_resp: 0,
        bank: -1,
        slice: 0,
        word: 0,
        issued: 0
    };
    x.bank = -1;
    x.issued = cyc;
    if (addr >= 16'h8000 && addr < 16'hC000) begin
      int b;
      int s;
      int w;
      int h;
      b = addr[13];
      s = addr[12:7];
      w = addr[6:3];
      h = addr[2];
      if (!mapped(s, w)) begin
        x.resp = RESP_DECERR;
        return x;
      end
      x.bank = b;
      x.slice = s;
      x.word = w;
      x.check_data = 1;
      x.data = read_value(b, s, w) >> (32 * h);
      if (model_ded[b][s][w] != '0) x.resp = RESP_SLVERR;
      return x;
    end
    case (addr)
      16'h2004: begin
        x.check_data = 1;
        x.data       = {16'h0, scrub_value};
      end
      16'h2000, 16'h2008, 16'h200C, 16'h2010, 16'h2014: ;
      default: x.resp = RESP_DECERR;
    endcase
    return x;
  endfunction

  // Random bank address whose word has no access of the other direction in flight
  function automatic logic [15:0] random_addr(bit for_write);
    int b;
    int s;
    int w;
    int tries;
    if ($urandom % 20 == 0) return 16'(16'h2000 + 4 * ($urandom % 8));
    if ($urandom % 30 == 0) return 16'(16'h8000 + 16'h80 * (40 + $urandom % 24));
    if ($urandom % 30 == 0)
      return 16'(16'h8000 + 16'h80 * ($urandom % 32) + 8 * (10 + $urandom % 6));
    for (tries = 0; tries < 20; tries++) begin
      b = (($urandom % 100) < active_share) ? int'(class_bank[0]) : int'(!class_bank[0]);
      s = $urandom % SLICES;
      w = $urandom % words_of(s);
      if (busy[b][s][w] == 0) return bank_addr(b, s, w, $urandom % 2);
    end
    return 16'h2004;
  endfunction

  logic [15:0] forced_rd_addr;
  bit          forced_rd = 0;
  logic [15:0] forced_wr_addr;
  logic [31:0] forced_wr_data;
  logic [ 3:0] forced_wr_strb;
  bit          forced_wr = 0;

  task automatic drive_sc();
    // Read request channel
    if (rd_req_valid && rd_req_ready) begin
      rd_queue.push_back(accept_read(rd_req.addr));
      if (rd_pending.bank >= 0) busy[rd_pending.bank][rd_pending.slice][rd_pending.word]--;
      if (rd_queue[$].bank >= 0) busy[rd_queue[$].bank][rd_queue[$].slice][rd_queue[$].word]++;
      rd_req_valid <= 1'b0;
    end
    if (!(rd_req_valid && !rd_req_ready)) begin
      logic [15:0] a;
      bit go;
      go = 0;
      if (forced_rd) begin
        a = forced_rd_addr;
        go = 1;
        forced_rd = 0;
      end else if (sc_random && ($urandom % 100) < rd_rate) begin
        a  = random_addr(0);
        go = 1;
      end
      if (go) begin
        int b;
        rd_req_valid <= 1'b1;
        rd_req.addr  <= a;
        rd_pending.bank = -1;
        if (a >= 16'h8000 && a < 16'hC000 && mapped(a[12:7], a[6:3])) begin
          b = a[13];
          rd_pending.bank = b;
          rd_pending.slice = a[12:7];
          rd_pending.word = a[6:3];
          busy[b][a[12:7]][a[6:3]]++;
        end
      end
    end

    // Write request channel
    if (wr_req_valid && wr_req_ready) begin
      wr_queue.push_back(accept_write(wr_req.addr, wr_req.data, wr_req.strb));
      if (debug && (swap_state != 0 || swap_cutoff_now)) begin
        $display("cycle %0d write %h accepted, cutoff %b, expected resp %0d", cyc - 1, wr_req.addr,
                 swap_cutoff_now, wr_queue[$].resp);
      end
      if (wr_pending.bank >= 0) busy[wr_pending.bank][wr_pending.slice][wr_pending.word]--;
      if (wr_queue[$].bank >= 0) busy[wr_queue[$].bank][wr_queue[$].slice][wr_queue[$].word]++;
      wr_req_valid <= 1'b0;
    end
    if (!(wr_req_valid && !wr_req_ready)) begin
      logic [15:0] a;
      logic [31:0] d;
      logic [3:0] st;
      bit go;
      go = 0;
      if (forced_wr) begin
        a = forced_wr_addr;
        d = forced_wr_data;
        st = forced_wr_strb;
        go = 1;
        forced_wr = 0;
      end else if (sc_random && !writes_hold && ($urandom % 100) < wr_rate) begin
        a = random_addr(1);
        if (a == 16'h2004 || a[15:10] == 6'b001000) a = 16'h2018;
        d  = $urandom;
        st = 4'($urandom);
        go = 1;
        if ($urandom % 2) st = 4'hF;
      end
      if (go) begin
        wr_req_valid <= 1'b1;
        wr_req.addr  <= a;
        wr_req.data  <= d;
        wr_req.strb  <= st;
        wr_pending.bank = -1;
        if (a >= 16'h8000 && a < 16'hC000 && mapped(a[12:7], a[6:3])) begin
          wr_pending.bank  = a[13];
          wr_pending.slice = a[12:7];
          wr_pending.word  = a[6:3];
          busy[a[13]][a[12:7]][a[6:3]]++;
        end
      end
    end

    // Responses
    if (rd_rsp_valid && rd_rsp_ready) begin
      sc_expect_t x;
      if (rd_queue.size() == 0) begin
        fail("read response without request");
      end else begin
        x = rd_queue.pop_front();
        if (x.bank >= 0) busy[x.bank][x.slice][x.word]--;
        if (rd_rsp.resp !== x.resp)
          fail($sformatf(
               "read resp %0d expected %0d (bank %0d slice %0d word %0d)",
               rd_rsp.resp,
               x.resp,
               x.bank,
               x.slice,
               x.word
               ));
        else if (x.check_data && rd_rsp.data !== x.data)
          fail($sformatf(
               "read data %h expected %h (bank %0d slice %0d word %0d)",
               rd_rsp.data,
               x.data,
               x.bank,
               x.slice,
               x.word
               ));
        rd_done_count++;
        last_rd_data = rd_rsp.data;
      end
    end
    if (wr_rsp_valid && wr_rsp_ready) begin
      sc_expect_t x;
      if (wr_queue.size() == 0) begin
        fail("write response without request");
      end else begin
        x = wr_queue.pop_front();
        if (x.bank >= 0) busy[x.bank][x.slice][x.word]--;
        if (wr_rsp.resp !== x.resp)
          fail($sformatf(
               "write resp %0d expected %0d (bank %0d slice %0d word %0d)",
               wr_rsp.resp,
               x.resp,
               x.bank,
               x.slice,
               x.word
               ));
        wr_done_count++;
      end
    end
    if (rd_queue.size() > 0 && cyc - rd_queue[0].issued > RSP_WAIT) begin
      fail("read response timeout");
      rd_queue[0].issued = cyc;
    end
    if (wr_queue.size() > 0 && cyc - wr_queue[0].issued > RSP_WAIT) begin
      fail("write response timeout");
      wr_queue[0].issued = cyc;
    end
    rd_rsp_ready <= ($urandom % 100) < ready_rate;
    wr_rsp_ready <= ($urandom % 100) < ready_rate;
  endtask

  logic [31:0] last_rd_data;

  // ---------------------------------------------------------------------------
  // Cycle loop
  // ---------------------------------------------------------------------------

  bit running = 0;

  always @(posedge clk) begin
    if (running) begin
      cyc++;
      check_array();
      swap_cutoff_now = swap_cutoff;
      drive_sc();
      drive_swap();
      apply_inject();
      drive_array();
      if (cyc > MAX_CYC) begin
        $display("RESULT: FAIL");
        $fatal(1, "cycle watchdog");
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequences
  // ---------------------------------------------------------------------------

  task automatic model_reset();
    for (int b = 0; b < 2; b++) begin
      expect_corr[b] = 0;
      for (int s = 0; s < SLICES; s++) begin
        for (int w = 0; w < WEIGHT_WORDS; w++) begin
          model_data[b][s][w]  = '0;
          model_ded[b][s][w]   = '0;
          busy[b][s][w]        = 0;
          array_reads[b][s][w] = 0;
        end
      end
    end
    for (int k = 0; k < 4; k++) begin
      class_bank[k]     = 1'b0;
      pending_expect[k] = '{default: '0};
    end
    staged           = '0;
    swap_state       = 0;
    swap_crossing    = -1;
    crossing_count   = 0;
    refresh_crossing = -1;
    scrub_value      = 16'(SCRUB_RESET);
    rd_queue.delete();
    wr_queue.delete();
    rd_pending.bank = -1;
    wr_pending.bank = -1;
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_idle();
    int limit;
    limit = 0;
    while ((rd_queue.size() != 0 || wr_queue.size() != 0 || rd_req_valid || wr_req_valid ||
            forced_rd || forced_wr) && limit < 5000) begin
      @(posedge clk);
      limit++;
    end
    wait_cycles(4);
  endtask

  task automatic sc_read(logic [15:0] addr);
    wait (!forced_rd);
    forced_rd_addr = addr;
    forced_rd      = 1;
    @(posedge clk);
  endtask

  task automatic sc_write(logic [15:0] addr, logic [31:0] data, logic [3:0] strb);
    wait (!forced_wr);
    forced_wr_addr = addr;
    forced_wr_data = data;
    forced_wr_strb = strb;
    forced_wr      = 1;
    @(posedge clk);
  endtask

  task automatic read_counter(logic [15:0] addr, output logic [31:0] value);
    sc_read(addr);
    wait_idle();
    value = last_rd_data;
  endtask

  task automatic check_counters(string where);
    logic [31:0] value;
    $display("cycle %0d %s: corrections expected %0d %0d, reads %0d writes %0d", cyc, where,
             expect_corr[0], expect_corr[1], rd_done_count, wr_done_count);
    for (int b = 0; b < 2; b++) begin
      read_counter(16'(16'h2008 + 4 * b), value);
      if (value != 32'(expect_corr[b]))
        fail($sformatf("%s: CORR%0d %0d expected %0d", where, b, value, expect_corr[b]));
    end
  endtask

  // Every stored word equals its model codeword, apart from uncorrectable ones
  task automatic check_storage(string where);
    logic [71:0] expected;
    for (int b = 0; b < 2; b++) begin
      for (int s = 0; s < SLICES; s++) begin
        for (int w = 0; w < words_of(s); w++) begin
          expected = encode(model_data[b][s][w]) ^ model_ded[b][s][w];
          if (peek[b][s][w] !== expected) begin
            fail($sformatf(
                 "%s: bank %0d slice %0d word %0d holds %h expected %h",
                 where,
                 b,
                 s,
                 w,
                 peek[b][s][w],
                 expected
                 ));
          end
        end
      end
    end
  endtask

  // Single upsets in clean words of the given banks, no access in flight
  task automatic inject_singles(int count, bit active_ok, bit shadow_ok);
    int b;
    int s;
    int w;
    int done;
    done = 0;
    while (done < count) begin
      b = $urandom % 2;
      s = $urandom % SLICES;
      w = $urandom % words_of(s);
      if ((b == class_bank[0] ? active_ok : shadow_ok) && swap_state == 0 && mapped(
              s, w
          ) && busy[b][s][w] == 0 && clean(
              b, s, w
          ) && !(staged.valid && staged.bank == b && staged.slice == s && staged.word == w)) begin
        flip(b, s, w, one_bit());
        expect_corr[b]++;
        done++;
      end
      wait_cycles(1 + $urandom % 20);
    end
  endtask

  task automatic do_reset(int hold);
    running = 0;
    rst_n   = 1'b0;
    rd_req_valid <= 1'b0;
    wr_req_valid <= 1'b0;
    wt_rd        <= '0;
    bias_rd      <= '0;
    swap_cutoff  <= 1'b0;
    swap_go      <= 1'b0;
    forced_rd = 0;
    forced_wr = 0;
    wait_cycles(hold);
    model_reset();
    @(negedge clk);
    rst_n       = 1'b1;
    cyc         = 0;
    sched_start = 14;
    running     = 1;
  endtask

  // Coverage of the interesting paths, from the design's internal strobes
  int   cover_capture = 0;
  int   cover_moved = 0;
  int   cover_forward = 0;
  int   cover_staged = 0;
  int   cover_killed = 0;
  int   cover_slverr = 0;
  int   cover_decerr = 0;
  int   cover_swaps = 0;
  int   cover_writeback = 0;
  int   cover_moved_drain = 0;
  int   cover_moved_gate = 0;
  logic draining_seen = 1'b0;
  logic quiet_seen = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      cover_capture += $countones(dut.u_csr.capture_hit);
      if (dut.u_maintenance.read_grant && !dut.draining && dut.array_quiet) cover_moved++;
      if (dut.u_maintenance.write_fire &&
          (dut.u_maintenance.read_stage.valid &&
           dut.u_maintenance.read_stage.req.addr == dut.u_maintenance.final_stage.req.addr ||
           dut.u_maintenance.correct_stage.valid &&
           dut.u_maintenance.correct_stage.req.addr == dut.u_maintenance.final_stage.req.addr))
        cover_forward++;
      if (dut.u_maintenance.staging_next.valid && !dut.u_maintenance.staging.valid) cover_staged++;
      if (dut.u_maintenance.final_stage.valid && dut.u_maintenance.killed &&
          dut.u_maintenance.final_stage.single_err)
        cover_killed++;
      if (wr_rsp_valid && wr_rsp_ready && wr_rsp.resp == RESP_SLVERR) cover_slverr++;
      if (rd_rsp_valid && rd_rsp_ready && rd_rsp.resp == RESP_DECERR) cover_decerr++;
      if (swap_go) cover_swaps++;
      cover_writeback += $countones(dut.array_wb_en);
      if (debug) begin
        for (int b = 0; b < 2; b++) begin
          for (int s = 0; s < SLICES; s++) begin
            if (dut.array_wb_en[b][s]) begin
              $display("cycle %0d array correction bank %0d slice %0d word %0d", cyc, b, s,
                       s < WEIGHT_SLICES ? dut.array_wb_wt_word : dut.array_wb_bias_word);
            end
          end
          if (dut.maint_corr[b]) begin
            $display("cycle %0d maintenance correction bank %0d slice %0d word %0d", cyc, b,
                     dut.u_maintenance.op.addr.slice, dut.u_maintenance.op.addr.word);
          end
        end
      end
      // Size of the store's own read queue, for the cover points only
      for (int i = 0; i < CFG.queue_depth; i++) begin
        if (dut.u_csr.rd_valid[i] && dut.u_csr.rd_entry[i].state == 0) begin
          if (draining_seen && !dut.draining && dut.u_csr.rd_entry[i].bank != dut.active_bank)
            cover_moved_drain++;
          if (!quiet_seen && dut.u_swap.array_quiet && dut.u_csr.rd_entry[i].bank == dut.active_bank)
            cover_moved_gate++;
        end
      end
      draining_seen = dut.draining;
      quiet_seen    = dut.u_swap.array_quiet;
    end
  end

  // ---------------------------------------------------------------------------
  // Counter saturation
  // ---------------------------------------------------------------------------

  localparam logic [31:0] FULL = 32'hFFFF_FFFF;
  localparam int KIND_CORR = 0;
  localparam int KIND_DED = 1;

  // Words read by slow control to make one event: a single flip made before
  // each correction, and a double flip that stays
  localparam int CORR_SLICE = 9;
  localparam int CORR_WORD = 2;
  localparam int DED_SLICE = 11;
  localparam int DED_WORD = 3;

  logic [31:0] deposit_value;
  bit          watch_counters = 1'b0;
  int          counter_upsets = 0;
  int          watch_kind;
  int          watch_bank;
  bit          race_seen;
  bit          crossing_seen;

  function automatic logic [15:0] counter_addr(int kind, int bank);
    return 16'(16'h2008 + 8 * kind + 4 * bank);
  endfunction

  function automatic string counter_name(int kind, int bank);
    return $sformatf("%s%0d", kind == KIND_CORR ? "CORR" : "DED", bank);
  endfunction

  // Race and limit crossing are seen at the counter cell's inputs, only to
  // tell whether the stimulus reached the case
  always @(posedge clk) begin
    if (watch_counters) begin
      logic [31:0] count;
      int          step;
      bit          clear;
      if (upset) counter_upsets++;
      if (watch_kind == KIND_CORR) begin
        count = dut.u_counters.corr[watch_bank];
        step  = int'(dut.u_counters.array_corr[watch_bank]) + int'(dut.u_counters.maint_corr[watch_bank]);
        clear = dut.u_counters.clear_corr[watch_bank];
      end else begin
        count = dut.u_counters.ded[watch_bank];
        step  = int'(dut.u_counters.array_ded[watch_bank]) + int'(dut.u_counters.maint_ded[watch_bank]);
        clear = dut.u_counters.clear_ded[watch_bank];
      end
      if (clear && step != 0) race_seen = 1'b1;
      if (!clear && step >= 2 && count != FULL && longint'(count) + step > longint'(FULL))
        crossing_seen = 1'b1;
    end
  end

  `define SAE_DEPOSIT(cell) \
    begin \
      force cell.copy0 = deposit_value; \
      force cell.copy1 = deposit_value; \
      force cell.copy2 = deposit_value; \
      release cell.copy0; \
      release cell.copy1; \
      release cell.copy2; \
    end

  // All three copies at one falling edge
  task automatic preload(int kind, int bank, logic [31:0] value);
    @(negedge clk);
    deposit_value = value;
    case ({kind[0], bank[0]})
      2'b00:   `SAE_DEPOSIT(dut.u_counters.g_bank[0].u_corr)
      2'b01:   `SAE_DEPOSIT(dut.u_counters.g_bank[1].u_corr)
      2'b10:   `SAE_DEPOSIT(dut.u_counters.g_bank[0].u_ded)
      default: `SAE_DEPOSIT(dut.u_counters.g_bank[1].u_ded)
    endcase
  endtask

  `undef SAE_DEPOSIT

  task automatic expect_count(int kind, int bank, logic [31:0] expected, string what);
    logic [31:0] count;
    read_counter(counter_addr(kind, bank), count);
    if (count != expected)
      fail($sformatf("%s %s: read %h, expected %h", counter_name(kind, bank), what, count,
                     expected));
  endtask

  // Word read by slow control for one event, with a fresh single flip for a correction
  task automatic prepare_event(int kind, int bank);
    if (kind == KIND_CORR) begin
      if (!clean(bank, CORR_SLICE, CORR_WORD)) fail("word for the correction events not clean");
      flip(bank, CORR_SLICE, CORR_WORD, one_bit());
      wait_cycles(2);
    end
  endtask

  function automatic logic [15:0] event_addr(int kind, int bank);
    return kind == KIND_CORR ? bank_addr(bank, CORR_SLICE, CORR_WORD, 0) :
                               bank_addr(bank, DED_SLICE, DED_WORD, 1);
  endfunction

  task automatic counter_event(int kind, int bank);
    prepare_event(kind, bank);
    sc_read(event_addr(kind, bank));
    wait_idle();
  endtask

  // The read and the clear are started a few cycles apart until they meet at the cell
  task automatic race_clear(int kind, int bank);
    bit met;
    met = 0;
    for (int offset = -8; offset <= 8 && !met; offset++) begin
      preload(kind, bank, FULL);
      prepare_event(kind, bank);
      watch_kind = kind;
      watch_bank = bank;
      race_seen  = 0;
      @(negedge clk);
      fork
        begin
          repeat (offset > 0 ? offset : 0) @(negedge clk);
          forced_rd_addr = event_addr(kind, bank);
          forced_rd      = 1;
        end
        begin
          repeat (offset < 0 ? -offset : 0) @(negedge clk);
          forced_wr_addr = counter_addr(kind, bank);
          forced_wr_data = FULL;
          forced_wr_strb = 4'hF;
          forced_wr      = 1;
        end
      join
      wait_idle();
      met = race_seen;
    end
    if (!met) fail($sformatf("%s: no clear met an event", counter_name(kind, bank)));
    else expect_count(kind, bank, 0, "after a write that met an event");
  endtask

  task automatic saturate_counter(int kind, int bank);
    logic [31:0] expected;
    expected = FULL - 2;
    preload(kind, bank, expected);
    expect_count(kind, bank, expected, "after the preload");
    repeat (4) begin
      counter_event(kind, bank);
      if (expected != FULL) expected++;
      expect_count(kind, bank, expected, "stepping to the limit");
    end

    sc_write(counter_addr(kind, bank), FULL, 4'hF);
    wait_idle();
    expect_count(kind, bank, 0, "after a write");

    race_clear(kind, bank);

    counter_event(kind, bank);
    expect_count(kind, bank, 1, "after the clear");
    counter_event(kind, bank);
    expect_count(kind, bank, 2, "after the clear");
  endtask

  // Several slices of one word corrected or detected in one array read. Each
  // single flip is corrected and counted once, and each detection counts at
  // every read. Every slice is enabled, so the first read of the word takes
  // all its flipped slices at once.
  task automatic array_steps(int kind);
    int          bank;
    int          slices;
    int          reads;
    int          density;
    logic [31:0] start;
    bank    = class_bank[0];
    slices  = kind == KIND_CORR ? 16 : 6;
    start   = FULL - 1;
    density = en_density;
    wait_idle();
    preload(kind, bank, start);
    watch_kind    = kind;
    watch_bank    = bank;
    crossing_seen = 0;
    for (int s = 0; s < slices; s++) begin
      if (kind == KIND_CORR) flip(bank, s, 0, one_bit());
      else flip(bank, 16 + s, 1, two_bits(), 1, 1);
    end
    en_density   = 100;
    array_en_req = 1;
    wait_cycles(66 * 10);
    array_en_req = 0;
    en_density   = density;
    wait_cycles(10);
    if (kind == KIND_CORR) begin
      for (int s = 0; s < slices; s++) if (!clean(bank, s, 0)) fail("array correction missing");
      expect_count(kind, bank, FULL, "after array corrections across the limit");
    end else begin
      reads = 0;
      for (int s = 0; s < slices; s++) reads += array_reads[bank][16+s][1];
      if (reads < 3) fail($sformatf("only %0d array reads of uncorrectable words", reads));
      expect_count(kind, bank, longint'(start) + reads > longint'(FULL) ? FULL : start + reads,
                   "after array detections across the limit");
    end
    if (!crossing_seen)
      fail($sformatf("%s: no step of two or more crossed the limit", counter_name(kind, bank)));
  endtask

  task automatic test_counter_saturation();
    // Slow scrubbing and a quiet array, so slow-control reads make every event
    sc_write(16'h2004, 32'hFFFF, 4'h3);
    array_en_req = 0;
    wait_idle();
    wait_cycles(20);
    for (int b = 0; b < 2; b++) begin
      if (!clean(b, DED_SLICE, DED_WORD)) fail("word for the detection events not clean");
      flip(b, DED_SLICE, DED_WORD, two_bits(), 1);
    end
    wait_cycles(2);
    counter_upsets = 0;
    watch_kind     = KIND_CORR;
    watch_bank     = 0;
    watch_counters = 1;

    for (int kind = KIND_CORR; kind <= KIND_DED; kind++) begin
      for (int b = 0; b < 2; b++) saturate_counter(kind, b);
    end
    array_steps(KIND_CORR);
    array_steps(KIND_DED);

    watch_counters = 0;
    if (counter_upsets != 0)
      fail($sformatf("upset seen in %0d cycles around the counter deposits", counter_upsets));
    sc_write(16'h2004, 32'h2, 4'h3);
    array_en_req = 1;
    wait_idle();
  endtask

  logic [31:0] value;
  int          b_act;
  int          b_sh;
  int          cutoff;

  initial begin
    if (!$value$plusargs("en=%d", en_density)) en_density = 50;
    debug = $test$plusargs("debug");
    #1 rst_n = 1'b0;
    model_reset();
    do_reset(5);

    // Access in the first cycle after reset, answered after the init
    sc_read(bank_addr(1, 3, 2, 0));
    sc_read(16'h2000);
    wait_idle();
    if (!init_done) fail("init not done");
    read_counter(16'h2000, value);
    if (value != 32'h8) fail($sformatf("STATUS %h after init", value));
    check_storage("after init");

    // Random traffic in encoder mode with upsets
    sc_random = 1;
    fork
      inject_singles(40, 1, 1);
      wait_cycles(3000);
      begin
        for (int k = 0; k < 40; k++) begin
          int l;
          int w;
          b_act = class_bank[0];
          l = $urandom % BIAS_SLICES;
          w = 4 + $urandom % 2;
          if (swap_state == 0 && mapped(
                  WEIGHT_SLICES + l, w
              ) && clean(
                  b_act, WEIGHT_SLICES + l, w
              ) && busy[b_act][WEIGHT_SLICES+l][w] == 0) begin
            flip(b_act, WEIGHT_SLICES + l, w, one_bit());
            expect_corr[b_act]++;
          end
          wait_cycles(40 + $urandom % 40);
        end
      end
    join
    sc_random = 0;
    wait_idle();
    wait_cycles(64 * 10 + 1000);
    check_counters("encoder mode");
    check_storage("encoder mode");

    // Uncorrectable word in the shadow bank: read, partial write, staged halves
    b_sh = !class_bank[0];
    sc_write(16'h2004, 32'hFFFF, 4'h3);
    wait_idle();
    sc_write(bank_addr(b_sh, 5, 3, 0), 32'h1111_2222, 4'hF);
    sc_write(bank_addr(b_sh, 5, 3, 1), 32'h3333_4444, 4'hF);
    wait_idle();
    flip(b_sh, 5, 3, 72'h3 << 10, 1);
    sc_write(16'h2010 + 16'(4 * b_sh), 32'h0, 4'hF);
    sc_read(bank_addr(b_sh, 5, 3, 0));
    sc_read(bank_addr(b_sh, 5, 3, 1));
    wait_idle();
    read_counter(16'h2010 + 16'(4 * b_sh), value);
    if (value != 2) fail($sformatf("DED count %0d expected 2", value));
    sc_write(bank_addr(b_sh, 5, 3, 0), 32'hAAAA_5555, 4'h3);
    sc_write(bank_addr(b_sh, 5, 3, 1), 32'h0BAD_F00D, 4'hF);
    sc_read(bank_addr(b_sh, 5, 3, 1));
    wait_idle();
    sc_write(bank_addr(b_sh, 5, 3, 0), 32'hC0DE_CAFE, 4'hF);
    sc_read(bank_addr(b_sh, 5, 3, 0));
    sc_read(bank_addr(b_sh, 5, 3, 1));
    wait_idle();
    check_storage("staged repair");

    // Uncorrectable word in the active bank, read by the array
    b_act = class_bank[0];
    sc_write(16'h2010 + 16'(4 * b_act), 32'h0, 4'hF);
    wait_idle();
    flip(b_act, 7, 2, 72'h5 << 30, 1, 1);
    flip(b_act, 34, 1, 72'h9 << 60, 1, 1);
    wait_cycles(80 * 10);
    begin
      int reads;
      array_en_req = 0;
      wait_cycles(10);
      reads = array_reads[b_act][7][2] + array_reads[b_act][34][1];
      read_counter(16'h2010 + 16'(4 * b_act), value);
      if (value != 32'(reads)) fail($sformatf("array DED count %0d expected %0d", value, reads));
      array_en_req = 1;
    end
    sc_write(16'h2004, 32'h2, 4'h3);
    wait_idle();

    // Swap with a shadow write the cycle before the cutoff and one at the cutoff,
    // and old-bank writes at the release and the cycle after it
    b_sh = !class_bank[0];
    swap_crossing = (cyc - sched_start) / 10 + 6;
    cutoff = sched_start + 10 * swap_crossing - 11;
    wait (cyc == cutoff - 2);
    sc_write(bank_addr(b_sh, 12, 3, 1), 32'hFEED_BEEF, 4'hF);
    wait (cyc == cutoff - 1);
    sc_write(bank_addr(b_sh, 13, 3, 1), 32'hDEAD_BEEF, 4'hF);
    sc_read(bank_addr(!b_sh, 2, 1, 0));
    sc_read(bank_addr(!b_sh, 2, 9, 1));
    wait_cycles(12);
    sc_read(bank_addr(!b_sh, 3, 0, 0));
    sc_read(bank_addr(!b_sh, 33, 0, 1));
    sc_read(bank_addr(b_sh, 4, 8, 0));
    wait_cycles(10);
    sc_read(bank_addr(!b_sh, 3, 1, 1));
    wait (cyc == cutoff + DRAIN_CYCLES - 1);
    sc_write(bank_addr(!b_sh, 14, 3, 0), 32'h0123_4567, 4'hF);
    sc_write(bank_addr(!b_sh, 15, 3, 0), 32'h89AB_CDEF, 4'hF);
    wait_idle();
    wait_cycles(100);
    if (active_bank !== b_sh[0]) fail("active bank after swap");
    read_counter(16'h2000, value);
    if (value != {28'h0, 3'b100, b_sh[0]}) fail($sformatf("STATUS %h after swap", value));

    // Random traffic across two more swaps
    sc_random   = 1;
    writes_hold = 0;
    for (int k = 0; k < 2; k++) begin
      swap_crossing = (cyc - sched_start) / 10 + 20;
      wait (swap_state == 0 && swap_crossing < 0);
      wait_cycles(200);
    end
    sc_random = 0;
    wait_idle();

    // Active-bank read just before the array is gated
    b_act = class_bank[0];
    sc_read(bank_addr(b_act, 20, 3, 1));
    sc_read(bank_addr(b_act, 37, 4, 0));
    array_en_req = 0;
    wait_idle();

    // Bypass: the scrubber covers both banks, and a swap moves every class at the release
    sc_random = 1;
    b_act = class_bank[0];
    swap_crossing = (cyc - sched_start) / 10 + 10;
    fork
      inject_singles(20, 1, 1);
      wait_cycles(1500);
    join
    if (class_bank[0] == b_act || active_bank !== class_bank[0]) fail("swap in bypass");
    sc_random = 0;
    wait_idle();
    wait_cycles(2 * NWORDS * 2 + 200);
    check_counters("bypass");

    // Array switched on while the scrubber works on the active bank
    sc_write(16'h2004, 32'h1, 4'h3);
    wait_idle();
    array_en_req = 1;
    for (int k = 0; k < 40; k++) begin
      int s;
      int w;
      b_act = class_bank[0];
      array_en_req = 0;
      wait_cycles(6 + $urandom % 4);
      s = int'(dut.u_scrubber.pointer.slice);
      w = int'(dut.u_scrubber.pointer.word);
      if (mapped(s, w) && clean(b_act, s, w) && busy[b_act][s][w] == 0) begin
        flip(b_act, s, w, one_bit());
        expect_corr[b_act]++;
      end
      wait_cycles($urandom % 3);
      array_en_req = 1;
      wait_cycles(12);
    end
    sc_write(16'h2004, 32'h2, 4'h3);
    wait_idle();
    wait_cycles(66 * 10 + 100);
    check_counters("array switched on");
    check_storage("array switched on");

    // Scrub and slow-control write on the same word
    sc_write(16'h2004, 32'h1, 4'h3);
    wait_idle();
    for (int k = 0; k < 20; k++) begin
      int s;
      int w;
      int lead;
      b_sh = !class_bank[0];
      lead = 2 + $urandom % 6;
      s = int'(dut.u_scrubber.pointer.slice);
      w = int'(dut.u_scrubber.pointer.word) + lead;
      if (w >= words_of(s)) begin
        w = w - words_of(s);
        s = (s + 1) % SLICES;
      end
      if (mapped(s, w) && clean(b_sh, s, w) && busy[b_sh][s][w] == 0) begin
        flip(b_sh, s, w, one_bit());
        expect_corr[b_sh]++;
        sc_write(bank_addr(b_sh, s, w, $urandom % 2), $urandom, 4'($urandom));
      end
      wait_idle();
    end
    sc_write(16'h2004, 32'h2, 4'h3);
    wait_idle();
    wait_cycles(2 * NWORDS + 64 * 10 + 200);
    check_counters("scrub and write");
    check_storage("scrub and write");

    // Upset in the swap state is voted out and reported
    begin
      logic [$bits(dut.u_swap.regs)-1:0] copy;
      logic                              seen;
      b_act = active_bank;
      copy  = dut.u_swap.u_regs.copy1;
      @(negedge clk);
      force dut.u_swap.u_regs.copy1 = copy ^ (1 << 4);
      #1;
      release dut.u_swap.u_regs.copy1;
      #1;
      seen = upset;
      @(negedge clk);
      seen |= upset;
      if (!seen) fail("upset not reported");
      if (active_bank !== b_act[0]) fail("upset changed the active bank");
      if (dut.u_swap.u_regs.copy1 !== dut.u_swap.u_regs.copy0) fail("upset copy not repaired");
    end

    // Upset in a correction counter is voted out and reported
    begin
      logic [$bits(dut.u_counters.g_bank[0].u_corr.copy2)-1:0] copy;
      logic                                                    seen;
      copy = dut.u_counters.g_bank[0].u_corr.copy2;
      @(negedge clk);
      force dut.u_counters.g_bank[0].u_corr.copy2 = copy ^ 1;
      #1;
      release dut.u_counters.g_bank[0].u_corr.copy2;
      #1;
      seen = upset;
      @(negedge clk);
      seen |= upset;
      if (!seen) fail("counter upset not reported");
      if (dut.u_counters.g_bank[0].u_corr.copy2 !== dut.u_counters.g_bank[0].u_corr.copy0)
        fail("counter upset copy not repaired");
    end

    // Counters preloaded near the limit
    test_counter_saturation();

    // Reset in mid-traffic, then an access in the first cycle
    sc_random = 1;
    wait_cycles(300 + $urandom % 50);
    do_reset(3);
    sc_random = 0;
    sc_write(bank_addr(1, 0, 0, 0), 32'h1234_5678, 4'hF);
    sc_read(bank_addr(1, 0, 1, 0));
    wait_idle();
    sc_read(bank_addr(1, 0, 0, 0));
    wait_idle();
    check_storage("after reset");

    $display("coverage: captures %0d, moved reads %0d, forwards %0d, staged %0d, killed %0d",
             cover_capture, cover_moved, cover_forward, cover_staged, cover_killed);
    $display("coverage: slverr writes %0d, decerr %0d, swaps %0d, array write-backs %0d",
             cover_slverr, cover_decerr, cover_swaps, cover_writeback);
    $display("coverage: reads moved at drain end %0d, at array gating %0d", cover_moved_drain,
             cover_moved_gate);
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
