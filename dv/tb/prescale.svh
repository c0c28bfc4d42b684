// PRESCALE lowered below, to and above the running count of the low-threshold prescaler

  bit prescale_watch;
  int prescale_value;
  int prescale_count;
  int prescale_frames;

  // Low bit of every encoder frame against the prescaler rule. THR_LO is 0 in
  // this run, so every score passes and the bit shows the selection alone.
  always @(negedge clk) begin
    #1.5ns;
    if (prescale_watch && running && out_sof && out_data[1][7:6] == 2'd0) begin
      int count;
      bit selected;
      count = prescale_count >= prescale_value ? 0 : prescale_count;
      selected = count == 0;
      sae_checks::check(trig_valid && trig_bits[0] == selected,
                        $sformatf("encoder frame bx %0d: low bit %0b, PRESCALE %0d with count %0d selects %0b",
                                  trig_bx, trig_bits[0], prescale_value, prescale_count, selected));
      prescale_count = count + 1 >= prescale_value ? 0 : count + 1;
      prescale_frames++;
    end
  end

  // PRESCALE is written in zero suppression, where the count stands still, and
  // every encoder frame has left before the next write.
  task automatic prescale_run(int value, int crossings);
    write_reg(32'h1808, 32'(value));
    prescale_value = value;
    config_write(32'h0008, 32'h0);
    wait_crossings(crossings);
    config_write(32'h0008, 32'h1);
    wait_crossings(12);
  endtask

  // Runs at PRESCALE previous from a count of 0, then lowers it to lowered, or
  // to the count it reached plus offset when lowered is negative
  task automatic prescale_round(int previous, int crossings, int lowered, int offset);
    int count;
    int value;
    prescale_run(1, 2);
    sae_checks::check(prescale_count == 0, $sformatf("count %0d after PRESCALE 1", prescale_count));

    prescale_run(previous, crossings);
    count = prescale_count;
    value = lowered >= 0 ? lowered : count + offset;
    $display("PRESCALE %0d lowered to %0d with the count at %0d", previous, value, count);
    sae_checks::check(value < previous && count > 0, "round does not lower PRESCALE from a running count");
    prescale_run(value, 2 * previous + 3);
  endtask

  task automatic test_prescale();
    bring_up(10);
    config_write(32'h0008, 32'h1);
    wait_crossings(12);
    write_reg(32'h1804, 32'h0);
    prescale_value = 1;
    prescale_count = 0;
    prescale_watch = 1;

    prescale_round(7, 5, 2, 0);
    prescale_round(9, 5, -1, -3);
    prescale_round(9, 5, -1, 0);
    prescale_round(9, 5, -1, 1);
    prescale_round(7, 4, 1, 0);
    prescale_round(7, 4, 0, 0);
    prescale_round(16, 11, 3, 0);

    prescale_watch = 0;
    $display("prescale: %0d encoder frames checked", prescale_frames);
    sae_checks::check(prescale_frames > 100, "too few encoder frames");
    read_counters();
  endtask
