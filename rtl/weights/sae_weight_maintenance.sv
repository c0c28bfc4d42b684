// Maintenance pipeline for the scrubber and slow control. One operation
// issues per cycle and runs in order through read, correct, and a final stage
// that merges, re-encodes and writes. A younger operation on the same word
// takes the older one's written codeword by forwarding, so an upset is
// corrected and counted once. Registers on this path hold either codewords or
// triplicated data.
module sae_weight_maintenance
  import sae_pkg::*;
  import sae_weight_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] rst_tmr_n,

    // Requests, ranked round robin
    input  logic           read_valid,
    input  sae_maint_req_t read_req,
    output logic           read_grant,
    input  logic           write_valid,
    input  sae_maint_req_t write_req,
    output logic           write_grant,
    input  logic           scrub_valid,
    input  sae_word_addr_t scrub_addr,
    output logic           scrub_grant,

    // Banks the array may have read since the operation issued
    input logic [BANKS-1:0] kill_bank,

    // Bank ports. Each bank picks the read word of the slice that
    // bank_rd_pick names (sae_weight_maint_pick) and returns that one word.
    output logic      [BANKS-1:0] bank_rd_en,
    output slice_t                bank_rd_slice,
    output word_t                 bank_rd_word,
    output slice_t                bank_rd_pick,
    input  codeword_t [BANKS-1:0] bank_rd_data,
    output logic      [BANKS-1:0] bank_wr_en,
    output logic      [BANKS-1:0] bank_wr_sel,
    output slice_t                bank_wr_slice,
    output word_t                 bank_wr_word,
    output codeword_t             bank_wr_data,

    // Results
    output logic                  read_done,
    output logic      [      1:0] read_done_entry,
    output half_t                 read_done_data,
    output sae_resp_e             read_done_resp,
    output logic                  write_done,
    output logic      [      1:0] write_done_entry,
    output sae_resp_e             write_done_resp,
    output logic      [BANKS-1:0] corr_event,
    output logic      [BANKS-1:0] ded_event,

    output logic busy,
    output logic upset
);

  localparam logic [3:0] FULL_STRB = 4'hF;

  typedef enum logic [1:0] {
    GRANT_WRITE = 2'd0,
    GRANT_READ  = 2'd1,
    GRANT_SCRUB = 2'd2
  } grant_e;

  typedef struct packed {
    logic           valid;
    sae_maint_req_t req;
  } stage_t;

  typedef struct packed {
    logic           valid;
    sae_maint_req_t req;
    logic           single_err;
    logic           double_err;
  } final_t;

  typedef struct packed {
    logic           valid;
    sae_word_addr_t addr;
    logic           half;
    half_t          data;
  } staging_t;

  // Everything of a request but its address. It changes far less often than
  // the address, which moves with every scrub, so each stage keeps it in a
  // register of its own.
  typedef struct packed {
    sae_op_e    op;
    logic [1:0] entry;
    logic       half;
    half_t      data;
    logic [3:0] strb;
  } payload_t;

  typedef struct packed {
    sae_word_addr_t addr;
    logic           single_err;
    logic           double_err;
  } final_addr_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic payload_t payload_of(sae_maint_req_t req);
    return '{op: req.op, entry: req.entry, half: req.half, data: req.data, strb: req.strb};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic sae_maint_req_t request(sae_word_addr_t word_addr, payload_t payload);
    sae_maint_req_t joined;
    joined.op    = payload.op;
    joined.entry = payload.entry;
    joined.addr  = word_addr;
    joined.half  = payload.half;
    joined.data  = payload.data;
    joined.strb  = payload.strb;
    return joined;
  endfunction

  // ---------------------------------------------------------------------------
  // Issue
  // ---------------------------------------------------------------------------

  grant_e               last;
  grant_e               last_next;
  logic           [1:0] last_q;
  logic                 last_upset;
  stage_t               issue;
  sae_maint_req_t       scrub_req;

  assign scrub_req = '{
          op: OP_SCRUB,
          entry: '0,
          addr: scrub_addr,
          half: 1'b0,
          data: '0,
          strb: '0
      };

  // The requester after the last granted one goes first
  always_comb begin
    read_grant  = 1'b0;
    write_grant = 1'b0;
    scrub_grant = 1'b0;
    case (last)
      GRANT_WRITE: begin
        if (read_valid) read_grant = 1'b1;
        else if (scrub_valid) scrub_grant = 1'b1;
        else if (write_valid) write_grant = 1'b1;
      end
      GRANT_READ: begin
        if (scrub_valid) scrub_grant = 1'b1;
        else if (write_valid) write_grant = 1'b1;
        else if (read_valid) read_grant = 1'b1;
      end
      default: begin
        if (write_valid) write_grant = 1'b1;
        else if (read_valid) read_grant = 1'b1;
        else if (scrub_valid) scrub_grant = 1'b1;
      end
    endcase

    last_next = last;
    if (write_grant) last_next = GRANT_WRITE;
    if (read_grant) last_next = GRANT_READ;
    if (scrub_grant) last_next = GRANT_SCRUB;

    issue.valid = read_grant || write_grant || scrub_grant;
    issue.req   = scrub_req;
    if (read_grant) issue.req = read_req;
    if (write_grant) issue.req = write_req;
  end

  sae_tmr_reg #(
      .T    (logic [1:0]),
      .RESET(2'(GRANT_SCRUB))
  ) u_last (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (issue.valid),
      .d        (2'(last_next)),
      .q        (last_q),
      .upset    (last_upset)
  );

  assign last = grant_e'(last_q);

  for (genvar b = 0; b < BANKS; b++) begin : g_rd_en
    assign bank_rd_en[b] = issue.valid && (issue.req.addr.bank == 1'(b));
  end

  assign bank_rd_slice = issue.req.addr.slice;
  assign bank_rd_word  = issue.req.addr.word;

  // ---------------------------------------------------------------------------
  // Read stage
  // ---------------------------------------------------------------------------

  stage_t    read_stage;
  logic      read_stage_upset;
  stage_t    correct_stage;
  logic      correct_stage_upset;
  final_t    final_stage;
  logic      final_single;
  logic      final_double;
  logic      final_stage_upset;
  codeword_t raw_code;
  codeword_t raw_word;
  codeword_t fixed_code;
  codeword_t fixed_word;
  logic      write_fire;
  codeword_t write_code;

  typedef struct packed {
    logic           valid;
    sae_word_addr_t addr;
  } history_t;

  history_t       history;
  history_t       history_next;
  logic           history_we;
  logic           history_upset;
  codeword_t      history_code;

  // Stage registers. A stage loads the payload only when it differs from the
  // one it holds. The payload compare of the issue is made per requester, so
  // that the late grant only picks a result.
  logic           read_stage_valid;
  sae_word_addr_t read_stage_addr;
  payload_t       read_stage_payload;
  payload_t       read_payload;
  payload_t       write_payload;
  payload_t       scrub_payload;
  logic           issue_payload_new;

  assign read_payload = payload_of(read_req);
  assign write_payload = payload_of(write_req);
  assign scrub_payload = payload_of(scrub_req);

  assign issue_payload_new = (read_grant && read_payload != read_stage_payload) ||
                             (write_grant && write_payload != read_stage_payload) ||
                             (scrub_grant && scrub_payload != read_stage_payload);

  sae_weight_maint_stage #(
      .addr_t   (sae_word_addr_t),
      .payload_t(payload_t)
  ) u_read_stage (
      .clk        (clk),
      .rst_tmr_n  (rst_tmr_n),
      .in_valid   (issue.valid),
      .in_addr    (issue.req.addr),
      .in_payload (payload_of(issue.req)),
      .payload_new(issue_payload_new),
      .valid      (read_stage_valid),
      .addr       (read_stage_addr),
      .payload    (read_stage_payload),
      .upset      (read_stage_upset)
  );

  assign read_stage = '{
          valid: read_stage_valid,
          req: request(read_stage_addr, read_stage_payload)
      };

  // The banks pick their read word with the slice of this stage, which is
  // triplicated and voted, so that no plain register selects the word
  assign bank_rd_pick = read_stage_addr.slice;

  // Writes of the final stage in this cycle and the last one are not yet in
  // the word that this stage read, so take them instead
  always_comb begin
    raw_word = bank_rd_data[read_stage.req.addr.bank];
    if (write_fire && (read_stage.req.addr == final_stage.req.addr)) begin
      raw_word = write_code;
    end else if (history.valid && history.addr == read_stage.req.addr) begin
      raw_word = history_code;
    end
  end

  // Raw codeword
  sae_gated_reg #(
      .T(codeword_t)
  ) u_raw_code (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (read_stage.valid),
      .d    (raw_word),
      .q    (raw_code)
  );

  logic           correct_stage_valid;
  sae_word_addr_t correct_stage_addr;
  payload_t       correct_stage_payload;

  sae_weight_maint_stage #(
      .addr_t   (sae_word_addr_t),
      .payload_t(payload_t)
  ) u_correct_stage (
      .clk        (clk),
      .rst_tmr_n  (rst_tmr_n),
      .in_valid   (read_stage_valid),
      .in_addr    (read_stage_addr),
      .in_payload (read_stage_payload),
      .payload_new(read_stage_valid && read_stage_payload != correct_stage_payload),
      .valid      (correct_stage_valid),
      .addr       (correct_stage_addr),
      .payload    (correct_stage_payload),
      .upset      (correct_stage_upset)
  );

  assign correct_stage = '{
          valid: correct_stage_valid,
          req: request(correct_stage_addr, correct_stage_payload)
      };

  // ---------------------------------------------------------------------------
  // Correct stage
  // ---------------------------------------------------------------------------

  codeword_t decoded;
  dataword_t unused_data;
  codeword_t unused_corrected;
  logic      unused_single;
  logic      unused_double;
  logic      err_single;
  logic      err_double;

  sae_secded_dec u_dec (
      .code      (raw_code),
      .data      (unused_data),
      .corrected (decoded),
      .err_single(err_single),
      .err_double(err_double)
  );

  // A freshly written codeword has no error to count
  always_comb begin
    final_single = err_single;
    final_double = err_double;
    fixed_word   = decoded;
    if (write_fire && (correct_stage.req.addr == final_stage.req.addr)) begin
      fixed_word   = write_code;
      final_single = 1'b0;
      final_double = 1'b0;
    end
  end

  // Fixed codeword
  sae_gated_reg #(
      .T(codeword_t)
  ) u_fixed_code (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (correct_stage.valid),
      .d    (fixed_word),
      .q    (fixed_code)
  );

  // The error flags are held with the address and count only while the stage
  // is valid
  logic        final_stage_valid;
  final_addr_t final_stage_addr;
  final_addr_t final_addr_next;
  payload_t    final_stage_payload;

  assign final_addr_next = '{
          addr: correct_stage_addr,
          single_err: final_single,
          double_err: final_double
      };

  sae_weight_maint_stage #(
      .addr_t   (final_addr_t),
      .payload_t(payload_t)
  ) u_final_stage (
      .clk        (clk),
      .rst_tmr_n  (rst_tmr_n),
      .in_valid   (correct_stage_valid),
      .in_addr    (final_addr_next),
      .in_payload (correct_stage_payload),
      .payload_new(correct_stage_valid && correct_stage_payload != final_stage_payload),
      .valid      (final_stage_valid),
      .addr       (final_stage_addr),
      .payload    (final_stage_payload),
      .upset      (final_stage_upset)
  );

  assign final_stage = '{
          valid: final_stage_valid,
          req: request(final_stage_addr.addr, final_stage_payload),
          single_err: final_stage_valid && final_stage_addr.single_err,
          double_err: final_stage_valid && final_stage_addr.double_err
      };

  // ---------------------------------------------------------------------------
  // Merge, re-encode and write
  // ---------------------------------------------------------------------------

  staging_t       staging;
  staging_t       staging_next;
  logic           staging_we;
  logic           staging_upset;
  dataword_t      merged;
  dataword_t      word_data;
  sae_maint_req_t op;
  logic           killed;
  logic           full_strb;
  logic           pair;
  sae_resp_e      write_resp;

  assign op = final_stage.req;

  // The held codeword is decoded again, so that an upset in it cannot be
  // encoded into a valid wrong word
  sae_secded_dec u_final_dec (
      .code      (fixed_code),
      .data      (word_data),
      .corrected (unused_corrected),
      .err_single(unused_single),
      .err_double(unused_double)
  );

  assign killed    = kill_bank[op.addr.bank] && (op.op != OP_WRITE);
  assign full_strb = op.strb == FULL_STRB;
  assign pair      = staging.valid && (staging.addr == op.addr) && (staging.half != op.half);

  // A write over an uncorrectable word needs both halves of it
  always_comb begin
    merged       = word_data;
    staging_next = staging;
    write_resp   = RESP_OKAY;

    for (int k = 0; k < 4; k++) begin
      if (op.strb[k]) merged[HALF_W*op.half+8*k+:8] = op.data[8*k+:8];
    end

    if (final_stage.valid && op.op == OP_WRITE && final_stage.double_err) begin
      if (!full_strb) begin
        write_resp = RESP_SLVERR;
      end else if (pair) begin
        // Both halves are known, so the word gets new check bits
        merged[HALF_W*staging.half+:HALF_W] = staging.data;
        staging_next.valid                  = 1'b0;
      end else begin
        staging_next = '{valid: 1'b1, addr: op.addr, half: op.half, data: op.data};
      end
    end
  end

  sae_secded_enc u_enc (
      .data(merged),
      .code(write_code)
  );

  sae_tmr_reg #(
      .T    (staging_t),
      .RESET(staging_t'(0))
  ) u_staging (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (staging_we),
      .d        (staging_next),
      .q        (staging),
      .upset    (staging_upset)
  );

  // Write decision and bank write enables. The enables equal write_fire on
  // the addressed bank, but take kill_bank last because it follows array_en
  // of this cycle. The
  // select picks the write address and data in the banks from registered
  // state only, so a killed scrub write may drive them with wr_en low.
  logic write_sure;
  logic write_unless_killed;
  logic write_armed;

  assign write_sure = final_stage.valid && (op.op == OP_WRITE) &&
                      (!final_stage.double_err || (full_strb && pair));
  assign write_unless_killed = final_stage.valid && (op.op != OP_WRITE) && final_stage.single_err;
  assign write_armed = final_stage.valid && ((op.op == OP_WRITE) || final_stage.single_err);
  assign write_fire = write_sure || (write_unless_killed && !killed);

  for (genvar b = 0; b < BANKS; b++) begin : g_wr_en
    assign bank_wr_en[b]  = (op.addr.bank == 1'(b)) &&
                            (write_sure || (write_unless_killed && !kill_bank[b]));
    assign bank_wr_sel[b] = write_armed && (op.addr.bank == 1'(b));
    assign corr_event[b] = final_stage.single_err && !killed && (op.addr.bank == 1'(b));
    assign ded_event[b] = final_stage.double_err && (op.addr.bank == 1'(b));
  end

  assign bank_wr_slice = op.addr.slice;
  assign bank_wr_word  = op.addr.word;
  assign bank_wr_data  = write_code;

  // Last cycle's write, for the read stage. The address is held while no
  // write fires, so the history is clocked only around a write.
  assign history_next  = '{valid: write_fire, addr: write_fire ? op.addr : history.addr};
  assign history_we    = history_next != history;
  assign staging_we    = staging_next != staging;

  sae_tmr_reg #(
      .T    (history_t),
      .RESET(history_t'(0))
  ) u_history (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (history_we),
      .d        (history_next),
      .q        (history),
      .upset    (history_upset)
  );

  // Written codeword
  sae_gated_reg #(
      .T(codeword_t)
  ) u_history_code (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (write_fire),
      .d    (write_code),
      .q    (history_code)
  );

  // Results
  assign read_done = final_stage.valid && (op.op == OP_READ);
  assign read_done_entry = op.entry;
  assign read_done_data = word_data[HALF_W*op.half+:HALF_W];
  assign read_done_resp = final_stage.double_err ? RESP_SLVERR : RESP_OKAY;
  assign write_done = final_stage.valid && (op.op == OP_WRITE);
  assign write_done_entry = op.entry;
  assign write_done_resp = write_resp;

  // Requests come from the slow-control queues and the scrub pacing, which
  // hold the root gate open themselves, so only the stages count here
  assign busy = read_stage.valid || correct_stage.valid || final_stage.valid || history.valid;
  assign upset = last_upset || read_stage_upset || correct_stage_upset || final_stage_upset ||
                 staging_upset || history_upset;

`ifndef SYNTHESIS
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {read_grant, write_grant, scrub_grant}
  ));
  a_grant_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!read_grant || read_valid) && (!write_grant || write_valid) && (!scrub_grant || scrub_valid));
  a_busy_covers_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
    (read_stage.valid || correct_stage.valid || final_stage.valid || staging_we || history_we ||
     write_fire) |-> busy);
  a_wr_en_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
    bank_wr_en == (write_fire ? BANKS'(1) << op.addr.bank : '0));
  a_wr_sel_covers :
  assert property (@(posedge clk) disable iff (!rst_n) (bank_wr_en & ~bank_wr_sel) == '0);
  a_write_not_killed :
  assert property (@(posedge clk) disable iff (!rst_n)
    final_stage.valid && op.op == OP_WRITE |-> !kill_bank[op.addr.bank]);
`endif

endmodule
