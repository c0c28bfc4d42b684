// Bank-swap command and STATUS reads around the swap cutoff

  localparam int NO_COMMAND = 1000;
  localparam logic [31:0] STATUS_ADDR[3] = '{32'h001C, 32'h0808, 32'h2000};

  logic [31:0] model_status[int];
  logic [31:0] status_mask[3];
  sae_axi_op   status_reads[$];
  int          status_index[$];
  int          status_done[$];
  int          status_checked;
  int          status_failed;
  bit          trace_status = $test$plusargs("trace_status");

  // Model STATUS values of the model's current cycle, kept by cycle
  function automatic void record_status();
    int at = sae_dpi_info(INFO_CYCLE);
    for (int i = 0; i < 3; i++) begin
      int data;
      int mask;
      void'(sae_dpi_read(int'(STATUS_ADDR[i]), data, mask));
      status_mask[i] = mask;
      model_status[4 * at + i] = data & mask;
    end
  endfunction

  // The cycle that supplies a read's value is left open, so a read passes when
  // it matches the model in any cycle from its AR handshake to its response.
  function automatic void check_status_reads();
    foreach (status_reads[n]) begin
      sae_axi_op op = status_reads[n];
      int i = status_index[n];
      bit ok = 0;
      string seen = "";
      for (int at = op.accepted - 1; at <= status_done[n] - 1; at++) begin
        logic [31:0] expected = model_status.exists(4 * at + i) ? model_status[4 * at + i] : 'x;
        if ((op.rdata & status_mask[i]) === expected) ok = 1;
        seen = {seen, $sformatf(" %0h", expected)};
      end
      status_checked++;
      if (!ok) status_failed++;
      if (trace_status)
        $display("STATUS %h read in cycles %0d to %0d: data %h, model%s", op.addr, op.accepted, status_done[n],
                 op.rdata & status_mask[i], seen);
      sae_checks::check(op.resp == 2'b00 && ok, $sformatf(
                        "STATUS %h read in cycles %0d to %0d: resp %0d data %h, model%s under mask %h",
                        op.addr, op.accepted, status_done[n], op.resp, op.rdata, seen, status_mask[i]));
    end
    status_reads.delete();
    status_index.delete();
    status_done.delete();
  endfunction

  // Model cycle of the next swap cutoff, phase 9 of BX 3563
  function automatic int next_cutoff();
    return sae_dpi_info(INFO_CYCLE) + 9 - sae_dpi_info(INFO_PHASE) +
           10 * ((ORBIT_LEN - 1 - sae_dpi_info(INFO_BX) + ORBIT_LEN) % ORBIT_LEN);
  endfunction

  // The loop runs half a cycle after the falling edge, before the model takes
  // this cycle's inputs, so a command queued there reaches the model two model
  // cycles later.
  task automatic cutoff_window(int cutoff, int offset);
    int next_register = 0;
    bit saved_rush = rush;
    rush = 1;
    while (sae_dpi_info(INFO_CYCLE) < cutoff + 60) begin
      int at;
      int in_flight = 0;
      wait_cycles(1);
      #0.5ns;
      at = sae_dpi_info(INFO_CYCLE);
      record_status();
      foreach (status_reads[n]) begin
        if (status_reads[n].done && status_done[n] < 0) status_done[n] = cycle - 1;
        if (!status_reads[n].done) in_flight++;
      end
      if (at + 2 == cutoff + offset) fc_queue.push_back(3);
      if (at + 1 == cutoff + offset)
        sae_checks::check(fc_valid && fc_cmd == 2'd3, "bank-swap command not driven in its cycle");
      if (at + 1 >= cutoff - 15 && at + 1 <= cutoff + 45 && in_flight < 3) begin
        sae_axi_op op = post(0, STATUS_ADDR[next_register]);
        op.check = 0;
        status_reads.push_back(op);
        status_index.push_back(next_register);
        status_done.push_back(-1);
        next_register = (next_register + 1) % 3;
      end
    end
    drain_axi();
    foreach (status_reads[n])
      if (status_done[n] < 0)
        sae_checks::check(0, $sformatf("STATUS read %h answered after the window", status_reads[n].addr));
    check_status_reads();
    model_status.delete();
    rush = saved_rush;
  endtask

  // One cutoff with a fresh image in the shadow bank
  task automatic cutoff_round(bit armed, int offset, bit swap_expected, bit pending_expected);
    int shadow = sae_dpi_info(INFO_ACTIVE_BANK) ^ 1;
    int cutoff;
    int failed_before = status_failed;
    string write_text;
    string command_text;
    string swap_text;
    string pending_text;
    make_image(shadow, 0, 0);
    load_image(shadow, shadow);
    if (armed) write_reg(32'h0018, 32'h1);
    restart_lanes();
    cutoff = next_cutoff();
    sae_checks::check(cutoff - sae_dpi_info(INFO_CYCLE) > 60, "cutoff too close after the restart");
    while (sae_dpi_info(INFO_CYCLE) < cutoff - 30) wait_cycles(1);
    cutoff_window(cutoff, offset);
    wait_crossings(30);

    sae_checks::check((sae_dpi_info(INFO_LAST_CUTOFF) == cutoff) == swap_expected &&
                      sae_dpi_info(INFO_SWAP_PENDING) == int'(pending_expected),
                      $sformatf("model after the cutoff in cycle %0d: last cutoff %0d, pending %0d", cutoff,
                                sae_dpi_info(INFO_LAST_CUTOFF), sae_dpi_info(INFO_SWAP_PENDING)));
    write_text = armed ? "SWAP written" : "no SWAP write";
    command_text = offset == NO_COMMAND ? "none" :
                   $sformatf("at cutoff%s%0d", offset < 0 ? "-" : "+", offset < 0 ? -offset : offset);
    swap_text = sae_dpi_info(INFO_LAST_CUTOFF) == cutoff ? "swap" : "no swap";
    pending_text = sae_dpi_info(INFO_SWAP_PENDING) != 0 ? "one" : "none";
    $display("cutoff in cycle %0d, %s, command %s: %s, %s pending, STATUS reads failed %0d", cutoff, write_text,
             command_text, swap_text, pending_text, status_failed - failed_before);
  endtask

  // A round without a SWAP write or command after each folded command shows in
  // the frames whether the design armed a second swap. A command in the cutoff
  // period without an armed swap arms the swap of the following wrap.
  task automatic test_swap_cutoff();
    bring_up(20);
    cutoff_round(0, -10, 1, 0);
    cutoff_round(0, NO_COMMAND, 0, 0);
    cutoff_round(1, -9, 1, 0);
    cutoff_round(0, NO_COMMAND, 0, 0);
    cutoff_round(1, -4, 1, 0);
    cutoff_round(0, NO_COMMAND, 0, 0);
    cutoff_round(1, 0, 1, 0);
    cutoff_round(0, NO_COMMAND, 0, 0);
    cutoff_round(1, 1, 1, 1);
    cutoff_round(0, NO_COMMAND, 1, 0);
    cutoff_round(0, -5, 0, 1);
    cutoff_round(0, NO_COMMAND, 1, 0);
    $display("STATUS reads around cutoffs: %0d checked, %0d failed", status_checked, status_failed);
    read_image(0);
    read_image(1);
    read_counters();
  endtask
