// Activity counters, bound only in the build of make activity

bind tb_top sae_activity_window u_activity_window (
    .clk           (clk),
    .vectors_window(vectors_window)
);

bind sae_clock_gate sae_activity_gate u_activity (
    .clk(clk),
    .en (en)
);

bind sae_top sae_activity_work u_activity_work (
    .clk          (clk),
    .period_last  (sched.last),
    .encoder_en   (clk_en.encoder),
    .act_beat     (act_beat),
    .l1_go        (u_encoder.u_seq.l1_go),
    .l2_go        (u_encoder.u_seq.l2_go),
    .operands     (u_encoder.u_seq.operands_d),
    .array_on     (u_weight_store.array_on),
    .wt_rd        (wt_rd),
    .bias_rd      (bias_rd),
    .wt_read      (u_weight_store.u_array_port.u_ctrl.wt_read),
    .bias_read    (u_weight_store.u_array_port.u_ctrl.bias_read),
    .maint_rd_en  (u_weight_store.maint_rd_en),
    .bank_write_en(u_weight_store.bank_write_en),
    .acc_beat     (acc_beat),
    .q_beat       (q_beat)
);
