// Unit checker binds for simulation

bind chj_smt_arb chj_smt_arb_check u_smt_arb_check (
    .clk            (clk),
    .rst_n          (rst_n),
    .i_mode         (i_mode),
    .i_started      (i_started),
    .i_recovering   (i_recovering),
    .i_waiting      (i_waiting),
    .i_pipe_inflight(i_pipe_inflight),
    .i_ftq_occupancy(i_ftq_occupancy),
    .i_pred_enable  (i_pred_enable),
    .i_walk_charge  (i_walk_charge),
    .i_write_request(i_write_request),
    .i_queue_busy   (i_queue_busy),
    .i_write_two    (i_write_two),
    .i_ras_live     (i_ras_live),
    .i_cycle_tid    (i_cycle_tid),
    .i_walk_request (i_walk_request),
    .o_grant        (o_grant)
);

bind chj_ftq_ptrs chj_ftq_ptrs_check #(
    .TID(TID)
) u_ftq_ptrs_check (
    .clk            (clk),
    .rst_n          (rst_n),
    .i_enable       (i_enable),
    .i_share        (i_share),
    .i_retire       (i_retire),
    .o_retire_accept(o_retire_accept),
    .i_pd_redirect  (i_pd_redirect),
    .i_pd_start_slot(i_pd_start_slot),
    .i_pd_end_slot  (i_pd_end_slot),
    .i_ex_redirect  (i_ex_redirect),
    .i_ex_start_slot(i_ex_start_slot),
    .i_ex_end_slot  (i_ex_end_slot),
    .o_pd_accept    (o_pd_accept),
    .o_ex_accept    (o_ex_accept),
    .o_mispredict   (o_mispredict),
    .o_replay       (o_replay),
    .o_start        (o_start),
    .i_issue_choose (i_issue_choose),
    .o_cache_ready  (o_cache_ready),
    .i_wr           (i_wr),
    .o_head         (o_head),
    .o_issue        (o_issue),
    .o_tail         (o_tail),
    .o_occupancy    (o_occupancy)
);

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
