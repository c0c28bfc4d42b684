// A lane's second frame of one crossing just after the deskew clear of a resync

  int  clear_repeat_cases;

  // Lane 0 sends frame b twice, the copy in place of b+1. The resync takes effect at R, the
  // period start of crossing b-ahead, and the copy's CRC word arrives at R+shift. For shift
  // 0 to 3 the first frame is dropped by the clear and the copy is used. For shift -1 both
  // are dropped.
  task automatic clear_repeat_case(int lead);
    int ahead = (lead - 16) / 10;
    int shift = 19 + 10 * ahead - lead;
    int t = repeat_sending(0) + 4;
    int b = repeat_bx(t);
    int command_bx;
    int start;
    int clear_cycle = -1;
    int copy_cycle;
    int limit;
    string what;

    command_bx = (b + ORBIT_LEN - ahead - 1) % ORBIT_LEN;
    what = $sformatf("lane 0 %0d cycles early, bx %0d, copy at R%s%0d", lead, b, shift < 0 ? "" : "+", shift);
    repeat_label[8 * (t + 1)] = b;
    repeat_masks.delete();
    repeat_watch = 1;
    latency_armed = 0;

    // resync in the period before R
    limit = cycle + 200;
    do begin
      wait_cycles(1);
      #0.5ns;
    end while (!(sae_dpi_info(INFO_BX) == command_bx && sae_dpi_info(INFO_PHASE) >= 1 &&
                 sae_dpi_info(INFO_PHASE) <= 4) && cycle < limit);
    sae_checks::check(cycle < limit, $sformatf("%s: the schedule never reached bx %0d", what, command_bx));
    start = cycle;
    fast_command(1);
    while (clear_cycle < 0 && cycle < start + 40) begin
      wait_cycles(1);
      #0.5ns;
      if (sae_dpi_info(INFO_BX) == (b + ORBIT_LEN - ahead) % ORBIT_LEN && sae_dpi_info(INFO_PHASE) == 0)
        clear_cycle = sae_dpi_info(INFO_CYCLE);
    end
    wait_crossings(ahead + 3);
    // the senders time the copy under its own index, ten cycles after frame b
    copy_cycle = crc_tick[0][b] - release_tick + 10;
    sae_checks::check(clear_cycle >= 0 && copy_cycle - clear_cycle == shift,
                      $sformatf("%s: resync in effect at cycle %0d, copy's CRC word at cycle %0d", what, clear_cycle,
                                copy_cycle));
    $display("clear repeat: %s, R at cycle %0d", what, clear_cycle);

    wait_aligned();
    repeat_watch = 0;
    if (!repeat_masks.exists(b) || !repeat_masks.exists((b + 1) % ORBIT_LEN)) begin
      sae_checks::check(0, $sformatf("%s: no frame of bx %0d or %0d", what, b, (b + 1) % ORBIT_LEN));
    end else begin
      sae_checks::check(repeat_masks[b][0] == (shift < 0), $sformatf("%s: bx %0d lane error mask %02h", what, b,
                                                                      repeat_masks[b]));
      sae_checks::check(repeat_masks[(b + 1) % ORBIT_LEN][0] == 1,
                        $sformatf("%s: bx %0d lane error mask %02h", what, (b + 1) % ORBIT_LEN,
                                  repeat_masks[(b + 1) % ORBIT_LEN]));
    end
    clear_repeat_cases++;
  endtask

  task automatic test_deskew_clear_repeat();
    int leads[14] = '{16, 17, 18, 19, 20, 26, 27, 28, 29, 30, 36, 37, 38, 39};
    bring_up(20);
    foreach (leads[i]) begin
      config_write(32'h0008, 32'(i % 3));
      config_write(32'h000C, 32'(i % 3 == 1 ? 4 : 2 + i % 3));
      repeat_place(leads[i]);
      clear_repeat_case(leads[i]);
    end
    $display("clear repeat: %0d cases", clear_repeat_cases);
    read_counters();
  endtask
