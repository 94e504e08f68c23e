// FTQ pointer checker bind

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
    .o_occupancy    (o_occupancy),
    .i_retired_valid(retired_valid_r),
    .i_retired_slot (retired_slot_r),
    .i_pending      (pending_r),
    .i_pending_fsn  (pending_fsn_r),
    .i_pending_skip (pending_skip_r)
);
