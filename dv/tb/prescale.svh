// PRESCALE lowered below, to and above the running count of the low-threshold prescaler

  bit prescale_watch;
  int prescale_value;
  int prescale_count;
  int prescale_frames;

  // Low bit of every encoder frame against the prescaler rule. THR_LO is 0 in
  // this run, so every score passes and the bit shows the selection alone. A
  // count left at or above a lowered PRESCALE is not selected and goes to 0.
  always @(negedge clk) begin
    #1.5ns;
    if (prescale_watch && running && out_sof && out_data[1][7:6] == 2'd0) begin
      bit selected;
      selected = prescale_count == 0;
      sae_checks::check(trig_valid && trig_bits[0] == selected,
                        $sformatf("encoder frame bx %0d: low bit %0b, PRESCALE %0d with count %0d selects %0b",
                                  trig_bx, trig_bits[0], prescale_value, prescale_count, selected));
      prescale_count = prescale_count + 1 >= prescale_value ? 0 : prescale_count + 1;
      prescale_frames++;
    end
  end

  // PRESCALE is written in zero suppression, where the count stands still,
  // either while the trigger is still clocked in the drain (CLOCK_DRAIN cycles
  // after the MODE write) or after it is gated. The last encoder frame has left
  // about L - 6 cycles after the MODE write, so the watcher's count is final
  // before the write.
  task automatic prescale_settle(bit clocked);
    wait_crossings(clocked ? (LATENCY + 14) / 10 : IDLE_DRAIN);
  endtask

  task automatic prescale_run(int value, int crossings, bit clocked);
    write_reg(32'h1808, 32'(value));
    if (clocked) wait_crossings(5);
    prescale_value = value;
    config_write(32'h0008, 32'h0);
    wait_crossings(crossings);
    config_write(32'h0008, 32'h1);
    prescale_settle(clocked);
  endtask

  // Runs at PRESCALE previous from a count of 0, then lowers it to lowered, or
  // to the count it reached plus offset when lowered is negative
  task automatic prescale_round(int previous, int crossings, int lowered, int offset, bit clocked);
    int count;
    int value;
    prescale_run(1, 2, clocked);
    sae_checks::check(prescale_count == 0, $sformatf("count %0d after PRESCALE 1", prescale_count));
    prescale_run(previous, crossings, clocked);

    count = prescale_count;
    value = lowered >= 0 ? lowered : count + offset;
    $display("PRESCALE %0d lowered to %0d with the count at %0d, trigger %s", previous, value, count,
             clocked ? "clocked" : "gated");
    sae_checks::check(value < previous && count > 0, "round does not lower PRESCALE from a running count");
    prescale_run(value, 2 * previous + 3, clocked);
  endtask

  task automatic test_prescale();
    bring_up(10);
    config_write(32'h0008, 32'h1);
    wait_crossings(IDLE_DRAIN);
    write_reg(32'h1804, 32'h0);
    write_reg(32'h1808, 32'h1);
    config_write(32'h0008, 32'h0);
    wait_crossings(3);
    config_write(32'h0008, 32'h1);
    wait_crossings(IDLE_DRAIN);
    prescale_value = 1;
    prescale_count = 0;
    prescale_watch = 1;

    for (int clocked = 1; clocked >= 0; clocked--) begin
      prescale_round(7, 5, 2, 0, clocked);
      prescale_round(9, 5, -1, -3, clocked);
      prescale_round(9, 5, -1, 0, clocked);
      prescale_round(9, 5, -1, 1, clocked);
      prescale_round(7, 4, 1, 0, clocked);
      prescale_round(7, 4, 0, 0, clocked);
      prescale_round(16, 11, 3, 0, clocked);
    end

    prescale_watch = 0;
    $display("prescale: %0d encoder frames checked", prescale_frames);
    sae_checks::check(prescale_frames > 200, "too few encoder frames");
    read_counters();
  endtask
