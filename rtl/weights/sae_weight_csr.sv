// Slow-control child of the weight store. Reads and writes each have an order
// queue and leave in acceptance order, whichever path served them. Shadow-bank
// accesses go through the maintenance pipeline. A read of a bank that the
// array is reading waits for the array's next corrected read of that word,
// forcing it if needed, and falls back to the maintenance pipeline once the
// array stops reading that bank. Responses wait in triplicated entries.
module sae_weight_csr
  import sae_pkg::*;
  import sae_weight_pkg::*;
#(
    parameter sae_cfg_t CFG      = SAE_CFG_DEFAULT,
    parameter type      rd_req_t = sae_rd_req_t,
    parameter type      rd_rsp_t = sae_rd_rsp_t,
    parameter type      wr_req_t = sae_wr_req_t,
    parameter type      wr_rsp_t = sae_wr_rsp_t
) (
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] rst_tmr_n,

    input  logic    rd_req_valid,
    output logic    rd_req_ready,
    input  rd_req_t rd_req,
    output logic    rd_rsp_valid,
    input  logic    rd_rsp_ready,
    output rd_rsp_t rd_rsp,
    input  logic    wr_req_valid,
    output logic    wr_req_ready,
    input  wr_req_t wr_req,
    output logic    wr_rsp_valid,
    input  logic    wr_rsp_ready,
    output wr_rsp_t wr_rsp,

    // Store state
    input  logic                            init_done,
    input  logic                            active_bank,
    input  logic                            swap_pending,
    input  logic                            draining,
    input  logic [  BANKS-1:0]              write_ok,
    input  logic                            write_issue_ok,
    input  logic                            array_quiet,
    output logic [SCRUB_W-1:0]              scrub_interval,
    input  logic [  BANKS-1:0][COUNT_W-1:0] corr,
    input  logic [  BANKS-1:0][COUNT_W-1:0] ded,
    output logic [  BANKS-1:0]              clear_corr,
    output logic [  BANKS-1:0]              clear_ded,

    // Array reads of this cycle and their decoded words one cycle later
    input  logic                        array_on,
    input  word_t                       wt_word,
    input  logic                        wt_layer2,
    input  logic                        wt_bank,
    input  word_t                       bias_word,
    input  logic                        bias_layer2,
    input  logic                        bias_bank,
    output logic      [  WT_SLICES-1:0] capture_wt,
    output logic      [BIAS_SLICES-1:0] capture_bias,
    input  logic      [     SLICES-1:0] slice_valid,
    input  dataword_t [     SLICES-1:0] slice_data,
    input  logic      [     SLICES-1:0] slice_ded,

    // Maintenance pipeline
    output logic                 maint_read_valid,
    output sae_maint_req_t       maint_read_req,
    input  logic                 maint_read_grant,
    output logic                 maint_write_valid,
    output sae_maint_req_t       maint_write_req,
    input  logic                 maint_write_grant,
    input  logic                 read_done,
    input  logic           [1:0] read_done_entry,
    input  half_t                read_done_data,
    input  sae_resp_e            read_done_resp,
    input  logic                 write_done,
    input  logic           [1:0] write_done_entry,
    input  sae_resp_e            write_done_resp,

    output logic busy,
    output logic upset
);

  localparam int unsigned DEPTH = CFG.queue_depth;
  localparam int unsigned ENTRY_W = 2;

  typedef logic [ENTRY_W-1:0] entry_t;

  typedef struct packed {
    logic   valid;
    entry_t index;
  } pick_t;

  // Oldest entry of a queue with its candidate bit set, counted from the head
  function automatic pick_t pick_oldest(entry_t head, logic [DEPTH-1:0] valid,
                                        logic [DEPTH-1:0] candidate);
    pick_t pick;
    pick = '{valid: 1'b0, index: head};
    for (int k = DEPTH - 1; k >= 0; k--) begin
      int unsigned position;
      entry_t      index;
      position = int'(head) + k;
      if (position >= DEPTH) position -= DEPTH;
      index = entry_t'(position);
      if (valid[index] && candidate[index]) pick = '{valid: 1'b1, index: index};
    end
    return pick;
  endfunction

  typedef enum logic [1:0] {
    ENTRY_WAIT    = 2'd0,
    ENTRY_CAPTURE = 2'd1,
    ENTRY_MAINT   = 2'd2,
    ENTRY_DONE    = 2'd3
  } entry_state_e;

  typedef struct packed {
    entry_state_e state;
    sae_resp_e    resp;
    logic         bank;
    slice_t       slice;
    word_t        word;
    logic         half;
    half_t        data;
  } read_entry_t;

  typedef struct packed {
    logic  valid;
    logic  ded;
    half_t data;
  } capture_t;

  typedef struct packed {
    entry_state_e state;
    sae_resp_e    resp;
    logic         bank;
    slice_t       slice;
    word_t        word;
    logic         half;
    half_t        data;
    logic [3:0]   strb;
  } write_entry_t;


  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------

  typedef enum logic [2:0] {
    TARGET_DECERR  = 3'd0,
    TARGET_BANK    = 3'd1,
    TARGET_STATUS  = 3'd2,
    TARGET_SCRUB   = 3'd3,
    TARGET_COUNTER = 3'd4
  } target_e;

  typedef struct packed {
    target_e        target;
    sae_word_addr_t addr;
    logic           half;
    logic           counter_ded;
  } decoded_t;

  function automatic decoded_t decode(csr_addr_t addr);
    decoded_t result;
    result.target      = TARGET_DECERR;
    result.addr.bank   = addr[BANK_SEL_LSB];
    result.addr.slice  = addr[BANK_SEL_LSB-1:SLICE_LSB];
    result.addr.word   = addr[SLICE_LSB-1:WORD_LSB];
    result.half        = addr[HALF_BIT];
    result.counter_ded = 1'b0;
    if (addr[1:0] != 2'b00) begin
      result.target = TARGET_DECERR;
    end else if (addr[15:BANK_SEL_LSB] == BANK0_PREFIX || addr[15:BANK_SEL_LSB] == BANK1_PREFIX) begin
      if (word_mapped(CFG.n_channels, CFG.n_latent, result.addr.slice, result.addr.word)) begin
        result.target = TARGET_BANK;
      end
    end else if (addr[15:CONTROL_LSB] == CONTROL_PREFIX) begin
      case (csr_addr_t'({
        addr[CONTROL_LSB-1:2], 2'b00
      }))
        REG_WS_STATUS:              result.target = TARGET_STATUS;
        REG_WS_SCRUB:               result.target = TARGET_SCRUB;
        REG_WS_CORR0, REG_WS_CORR1: result.target = TARGET_COUNTER;
        REG_WS_DED0, REG_WS_DED1: begin
          result.target      = TARGET_COUNTER;
          result.counter_ded = 1'b1;
        end
        default:                    result.target = TARGET_DECERR;
      endcase
      result.addr.bank = addr[2];
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  logic                    rd_accept;
  logic                    wr_accept;
  decoded_t                rd_decoded;
  decoded_t                wr_decoded;
  logic      [SCRUB_W-1:0] scrub_next;
  logic                    scrub_upset;
  csr_data_t               reg_data;

  assign rd_decoded = decode(rd_req.addr);
  assign wr_decoded = decode(wr_req.addr);

  always_comb begin
    scrub_next = scrub_interval;
    if (wr_accept && wr_decoded.target == TARGET_SCRUB) begin
      if (wr_req.strb[0]) scrub_next[7:0] = wr_req.data[7:0];
      if (wr_req.strb[1]) scrub_next[15:8] = wr_req.data[15:8];
    end
  end

  sae_tmr_reg #(
      .T    (logic [SCRUB_W-1:0]),
      .RESET(SCRUB_W'(CFG.scrub_interval))
  ) u_scrub (
      .clk      (clk),
      .rst_tmr_n(rst_tmr_n),
      .we       (wr_accept && wr_decoded.target == TARGET_SCRUB),
      .d        (scrub_next),
      .q        (scrub_interval),
      .upset    (scrub_upset)
  );

  // Counter clears. The request valid meets the decoded address in the last
  // gate, because it also drives every queue entry and the clears run on into
  // the counters' enables.
  logic [BANKS-1:0] clear_corr_hit;
  logic [BANKS-1:0] clear_ded_hit;

  for (genvar b = 0; b < BANKS; b++) begin : g_clear
    assign clear_corr_hit[b] = wr_req_ready && wr_decoded.target == TARGET_COUNTER &&
                               !wr_decoded.counter_ded && wr_decoded.addr.bank == 1'(b);
    assign clear_ded_hit[b] = wr_req_ready && wr_decoded.target == TARGET_COUNTER &&
                              wr_decoded.counter_ded && wr_decoded.addr.bank == 1'(b);
    assign clear_corr[b] = wr_req_valid && clear_corr_hit[b];
    assign clear_ded[b] = wr_req_valid && clear_ded_hit[b];
  end

  // Status: 0 active bank, 1 swap pending, 2 draining, 3 init done
  always_comb begin
    case (rd_decoded.target)
      TARGET_STATUS: reg_data = csr_data_t'({init_done, draining, swap_pending, active_bank});
      TARGET_SCRUB: reg_data = csr_data_t'(scrub_interval);
      TARGET_COUNTER:
      reg_data = rd_decoded.counter_ded ? ded[rd_decoded.addr.bank] : corr[rd_decoded.addr.bank];
      default: reg_data = '0;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Read queue
  // ---------------------------------------------------------------------------

  read_entry_t    [DEPTH-1:0] rd_entry;
  read_entry_t    [DEPTH-1:0] rd_entry_update;
  logic           [DEPTH-1:0] rd_update_en;
  read_entry_t                rd_accept_entry;
  logic           [DEPTH-1:0] rd_valid;
  logic           [DEPTH-1:0] rd_candidate_busy;
  logic           [DEPTH-1:0] rd_candidate_quiet;
  logic           [DEPTH-1:0] capture_hit;
  logic           [DEPTH-1:0] capture_load;
  capture_t       [DEPTH-1:0] capture;
  capture_t       [DEPTH-1:0] capture_next;
  logic           [DEPTH-1:0] capture_upset;
  logic           [BANKS-1:0] read_ok_busy;
  logic           [BANKS-1:0] read_maint_ok;
  pick_t                      rd_pick_busy;
  pick_t                      rd_pick_quiet;
  sae_maint_req_t             rd_request_busy;
  sae_maint_req_t             rd_request_quiet;
  entry_t                     rd_head;
  logic                       rd_room;
  logic                       rd_empty;
  logic                       rd_pop;
  logic                       rq_upset;

  assign rd_req_ready = rst_n && rd_room;
  assign rd_accept    = rd_req_valid && rd_req_ready;
  assign rd_rsp_valid = rd_valid[rd_head] && (rd_entry[rd_head].state == ENTRY_DONE);
  assign rd_pop       = rd_rsp_valid && rd_rsp_ready;

  always_comb begin
    rd_rsp      = '0;
    rd_rsp.data = rd_entry[rd_head].data;
    rd_rsp.resp = rd_entry[rd_head].resp;
  end

  // Banks the maintenance pipeline may read: none while a swap drains, the
  // shadow bank while the array reads and both while it is quiet. Our
  // active_bank is the status bank, which is the active bank whenever no swap
  // drains.
  for (genvar b = 0; b < BANKS; b++) begin : g_read_ok
    assign read_ok_busy[b]  = !draining && (active_bank != 1'(b));
    assign read_maint_ok[b] = array_quiet ? !draining : read_ok_busy[b];
  end

  // Captures: the array reads this entry's bank and word in this cycle
  always_comb begin
    capture_wt   = '0;
    capture_bias = '0;
    for (int i = 0; i < DEPTH; i++) begin
      logic is_bias;
      logic hit;
      is_bias = int'(rd_entry[i].slice) >= WT_SLICES;
      if (is_bias) begin
        hit = bias_word == rd_entry[i].word && bias_bank == rd_entry[i].bank &&
              bias_layer2 == (int'(rd_entry[i].word) >= BIAS_L2_FIRST);
      end else begin
        hit = wt_word == rd_entry[i].word && wt_bank == rd_entry[i].bank &&
              wt_layer2 == (int'(rd_entry[i].word) >= L2_FIRST_WORD);
      end
      capture_hit[i] = rd_valid[i] && (rd_entry[i].state == ENTRY_WAIT) && init_done &&
                       array_on && !read_maint_ok[rd_entry[i].bank] && hit;
      if (capture_hit[i]) begin
        if (is_bias) capture_bias[int'(rd_entry[i].slice)-WT_SLICES] = 1'b1;
        else capture_wt[int'(rd_entry[i].slice)] = 1'b1;
      end
    end
  end

  // Captured half words. We register the array's word before it goes into the
  // entry, because slice_data arrives too late for the entry's clock gate
  // enable. The valid bit marks the entry's second cycle in ENTRY_CAPTURE.
  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      capture_load[i] = rd_entry[i].state == ENTRY_CAPTURE;
      capture_next[i] = capture[i];
      if (capture[i].valid) begin
        capture_next[i].valid = 1'b0;
      end else begin
        capture_next[i].valid = 1'b1;
        capture_next[i].ded   = slice_ded[rd_entry[i].slice];
        capture_next[i].data  = slice_data[rd_entry[i].slice][HALF_W*rd_entry[i].half+:HALF_W];
      end
    end
  end

  for (genvar i = 0; i < DEPTH; i++) begin : g_capture
    sae_tmr_reg #(
        .T    (capture_t),
        .RESET(capture_t'(0))
    ) u_capture (
        .clk      (clk),
        .rst_tmr_n(rst_tmr_n),
        .we       (capture_load[i]),
        .d        (capture_next[i]),
        .q        (capture[i]),
        .upset    (capture_upset[i])
    );
  end

  // Oldest waiting read that the maintenance pipeline may serve. array_quiet
  // follows array_en late in the cycle, so we pick the oldest read for either
  // value of it and choose between the two requests last.
  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      rd_candidate_busy[i] = rd_entry[i].state == ENTRY_WAIT && init_done &&
                             read_ok_busy[rd_entry[i].bank];
      rd_candidate_quiet[i] = rd_entry[i].state == ENTRY_WAIT && init_done && !draining;
    end
  end

  assign rd_pick_busy  = pick_oldest(rd_head, rd_valid, rd_candidate_busy);
  assign rd_pick_quiet = pick_oldest(rd_head, rd_valid, rd_candidate_quiet);

  function automatic sae_maint_req_t read_request(pick_t pick, read_entry_t [DEPTH-1:0] entries);
    sae_maint_req_t request;
    request            = '0;
    request.op         = OP_READ;
    request.entry      = pick.index;
    request.addr.bank  = entries[pick.index].bank;
    request.addr.slice = entries[pick.index].slice;
    request.addr.word  = entries[pick.index].word;
    request.half       = entries[pick.index].half;
    if (!pick.valid) request = '0;
    return request;
  endfunction

  assign rd_request_busy  = read_request(rd_pick_busy, rd_entry);
  assign rd_request_quiet = read_request(rd_pick_quiet, rd_entry);
  assign maint_read_valid = array_quiet ? rd_pick_quiet.valid : rd_pick_busy.valid;
  assign maint_read_req   = array_quiet ? rd_request_quiet : rd_request_busy;

  always_comb begin
    rd_entry_update = rd_entry;
    for (int i = 0; i < DEPTH; i++) begin
      case (rd_entry[i].state)
        ENTRY_WAIT: begin
          if (maint_read_grant && maint_read_req.entry == entry_t'(i)) begin
            rd_entry_update[i].state = ENTRY_MAINT;
          end else if (capture_hit[i]) begin
            rd_entry_update[i].state = ENTRY_CAPTURE;
          end
        end
        ENTRY_CAPTURE: begin
          if (capture[i].valid) begin
            rd_entry_update[i].state = ENTRY_DONE;
            rd_entry_update[i].resp  = capture[i].ded ? RESP_SLVERR : RESP_OKAY;
            rd_entry_update[i].data  = capture[i].data;
          end
        end
        ENTRY_MAINT: begin
          if (read_done && read_done_entry == entry_t'(i)) begin
            rd_entry_update[i].state = ENTRY_DONE;
            rd_entry_update[i].resp  = read_done_resp;
            rd_entry_update[i].data  = read_done_data;
          end
        end
        default: ;
      endcase
    end
  end

  assign rd_accept_entry = '{
          state: (rd_decoded.target == TARGET_BANK) ? ENTRY_WAIT : ENTRY_DONE,
          resp: (rd_decoded.target == TARGET_DECERR) ? RESP_DECERR : RESP_OKAY,
          bank: rd_decoded.addr.bank,
          slice: rd_decoded.addr.slice,
          word: rd_decoded.addr.word,
          half: rd_decoded.half,
          data: reg_data
      };

  // Entries that may move this cycle, from registered state only. The grant,
  // the capture hit and the read result arrive late, so they reach only the
  // entry data and never the entry's clock gate.
  for (genvar i = 0; i < DEPTH; i++) begin : g_rd_update
    assign rd_update_en[i] = rd_valid[i] && rd_entry[i].state != ENTRY_DONE;
  end

  sae_weight_csr_queue #(
      .DEPTH  (DEPTH),
      .entry_t(read_entry_t)
  ) u_read_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .rst_tmr_n   (rst_tmr_n),
      .accept      (rd_accept),
      .accept_entry(rd_accept_entry),
      .pop         (rd_pop),
      .update_en   (rd_update_en),
      .entry_update(rd_entry_update),
      .entry       (rd_entry),
      .valid       (rd_valid),
      .head        (rd_head),
      .room        (rd_room),
      .empty       (rd_empty),
      .upset       (rq_upset)
  );

  // ---------------------------------------------------------------------------
  // Write queue
  // ---------------------------------------------------------------------------

  write_entry_t [DEPTH-1:0] wr_entry;
  write_entry_t [DEPTH-1:0] wr_entry_update;
  logic         [DEPTH-1:0] wr_update_en;
  write_entry_t             wr_accept_entry;
  logic         [DEPTH-1:0] wr_valid;
  logic         [DEPTH-1:0] wr_candidate;
  pick_t                    wr_pick;
  entry_t                   wr_head;
  entry_t                   wr_oldest;
  logic                     wr_room;
  logic                     wr_empty;
  logic                     wr_pop;
  logic                     wr_waiting;
  logic                     wq_upset;
  sae_resp_e                wr_accept_resp;
  entry_state_e             wr_accept_state;

  assign wr_req_ready = rst_n && wr_room;
  assign wr_accept    = wr_req_valid && wr_req_ready;
  assign wr_rsp_valid = wr_valid[wr_head] && (wr_entry[wr_head].state == ENTRY_DONE);
  assign wr_pop       = wr_rsp_valid && wr_rsp_ready;

  always_comb begin
    wr_rsp      = '0;
    wr_rsp.resp = wr_entry[wr_head].resp;
  end

  // Roles are checked when the write is accepted
  always_comb begin
    wr_accept_state = ENTRY_DONE;
    wr_accept_resp  = RESP_OKAY;
    case (wr_decoded.target)
      TARGET_BANK: begin
        if (write_ok[wr_decoded.addr.bank]) wr_accept_state = ENTRY_WAIT;
        else wr_accept_resp = RESP_SLVERR;
      end
      TARGET_STATUS: wr_accept_resp = RESP_SLVERR;
      TARGET_DECERR: wr_accept_resp = RESP_DECERR;
      default: ;
    endcase
  end

  // Writes issue in acceptance order
  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      wr_candidate[i] = wr_entry[i].state == ENTRY_WAIT;
    end
  end

  assign wr_pick    = pick_oldest(wr_head, wr_valid, wr_candidate);
  assign wr_waiting = wr_pick.valid;
  assign wr_oldest  = wr_pick.index;

  always_comb begin
    maint_write_valid          = wr_waiting && init_done && write_issue_ok;
    maint_write_req.op         = OP_WRITE;
    maint_write_req.entry      = wr_oldest;
    maint_write_req.addr.bank  = wr_entry[wr_oldest].bank;
    maint_write_req.addr.slice = wr_entry[wr_oldest].slice;
    maint_write_req.addr.word  = wr_entry[wr_oldest].word;
    maint_write_req.half       = wr_entry[wr_oldest].half;
    maint_write_req.data       = wr_entry[wr_oldest].data;
    maint_write_req.strb       = wr_entry[wr_oldest].strb;
  end

  always_comb begin
    wr_entry_update = wr_entry;
    for (int i = 0; i < DEPTH; i++) begin
      case (wr_entry[i].state)
        ENTRY_WAIT: begin
          if (maint_write_grant && wr_oldest == entry_t'(i)) begin
            wr_entry_update[i].state = ENTRY_MAINT;
          end else if (wr_valid[i] && init_done && !write_issue_ok) begin
            // Left behind by a swap: the bank is no longer the shadow bank
            wr_entry_update[i].state = ENTRY_DONE;
            wr_entry_update[i].resp  = RESP_SLVERR;
          end
        end
        ENTRY_MAINT: begin
          if (write_done && write_done_entry == entry_t'(i)) begin
            wr_entry_update[i].state = ENTRY_DONE;
            wr_entry_update[i].resp  = write_done_resp;
          end
        end
        default: ;
      endcase
    end
  end

  assign wr_accept_entry = '{
          state: wr_accept_state,
          resp: wr_accept_resp,
          bank: wr_decoded.addr.bank,
          slice: wr_decoded.addr.slice,
          word: wr_decoded.addr.word,
          half: wr_decoded.half,
          data: wr_req.data,
          strb: wr_req.strb
      };

  for (genvar i = 0; i < DEPTH; i++) begin : g_wr_update
    assign wr_update_en[i] = wr_valid[i] && wr_entry[i].state != ENTRY_DONE;
  end

  sae_weight_csr_queue #(
      .DEPTH  (DEPTH),
      .entry_t(write_entry_t)
  ) u_write_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .rst_tmr_n   (rst_tmr_n),
      .accept      (wr_accept),
      .accept_entry(wr_accept_entry),
      .pop         (wr_pop),
      .update_en   (wr_update_en),
      .entry_update(wr_entry_update),
      .entry       (wr_entry),
      .valid       (wr_valid),
      .head        (wr_head),
      .room        (wr_room),
      .empty       (wr_empty),
      .upset       (wq_upset)
  );

  assign busy  = rd_req_valid || wr_req_valid || !rd_empty || !wr_empty;
  assign upset = scrub_upset || rq_upset || wq_upset || (|capture_upset);

`ifndef SYNTHESIS
  a_depth :
  assert property (@(posedge clk) DEPTH >= 1 && DEPTH <= 4);
  a_rd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_rsp_valid && !rd_rsp_ready |=> rd_rsp_valid && $stable(
      rd_rsp
  ));
  a_wr_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_rsp_valid && !wr_rsp_ready |=> wr_rsp_valid && $stable(
      wr_rsp
  ));
  a_capture_data :
  assert property (@(posedge clk) disable iff (!rst_n)
    capture_hit[0] |=> slice_valid[rd_entry[0].slice]);
  for (genvar i = 0; i < DEPTH; i++) begin : g_check
    a_capture_fill :
    assert property (@(posedge clk) disable iff (!rst_n)
      capture_load[i] && !capture[i].valid |-> $past(
        capture_hit[i]
    ));
    a_capture_hit_fill :
    assert property (@(posedge clk) disable iff (!rst_n)
      capture_hit[i] |=> capture_load[i] && !capture[i].valid);
    a_capture_held :
    assert property (@(posedge clk) disable iff (!rst_n) capture[i].valid |-> capture_load[i]);
    a_capture_done :
    assert property (@(posedge clk) disable iff (!rst_n)
      capture[i].valid |=> rd_entry[i].state == ENTRY_DONE && !capture[i].valid);
  end
  a_no_stranded_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(wr_waiting && init_done && !write_issue_ok));
`endif

endmodule
