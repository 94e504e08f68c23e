// Arbiter checker bind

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
    .o_grant        (o_grant),
    .i_owner_history(owner_history_r),
    .i_credit_count (credit_count_r),
    .i_second       (second_r),
    .i_second_tid   (second_tid_r),
    .i_last_winner  (last_winner_r)
);
