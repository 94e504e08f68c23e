// Unit checker binds for simulation

bind chj_hist chj_hist_check u_hist_check (
    .clk             (clk),
    .rst_n           (rst_n),
    .i_s0_valid      (i_s0_valid),
    .i_s0_tid        (i_s0_tid),
    .i_override_valid(i_override_valid),
    .i_override_tid  (i_override_tid),
    .i_repair        (i_repair),
    .o_hist          (o_hist)
);

bind chj_ras chj_ras_check u_ras_check (
    .clk       (clk),
    .rst_n     (rst_n),
    .i_s2_valid(i_s2_valid),
    .i_s2_tid  (i_s2_tid),
    .o_ckpt    (o_ckpt),
    .i_repair  (i_repair)
);

bind chj_ftq chj_ftq_check u_ftq_check (
    .clk                (clk),
    .rst_n              (rst_n),
    .i_mode             (i_mode),
    .i_cycle_tid        (i_cycle_tid),
    .i_wr               (i_wr),
    .o_tail_fsn         (o_tail_fsn),
    .o_head_fsn         (o_head_fsn),
    .o_occupancy        (o_occupancy),
    .i_ex_redirect      (i_ex_redirect),
    .o_redirect_pd      (o_redirect_pd),
    .o_redirect_ex      (o_redirect_ex),
    .o_train_rec        (o_train_rec),
    .i_cache_grant_valid(i_cache_grant_valid),
    .i_cache_grant_tid  (i_cache_grant_tid),
    .o_cache_ready      (o_cache_ready),
    .o_fetch_slot_free  (o_fetch_slot_free),
    .o_stage_free       (o_stage_free),
    .o_fetch_valid      (o_fetch_valid),
    .i_fetch_ready      (i_fetch_ready),
    .o_fetch_req        (o_fetch_req)
);
