// Primitive checker binds for simulation

bind chj_fifo chj_fifo_check #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_check (
    .clk         (clk),
    .rst_n       (rst_n),
    .i_flush     (i_flush),
    .i_push_valid(i_push_valid),
    .o_push_ready(o_push_ready),
    .i_push_data (i_push_data),
    .o_pop_valid (o_pop_valid),
    .i_pop_ready (i_pop_ready),
    .o_pop_data  (o_pop_data),
    .o_count     (o_count)
);

bind chj_rr_arb chj_rr_arb_check #(
    .N(N)
) u_rr_arb_check (
    .clk          (clk),
    .rst_n        (rst_n),
    .i_request    (i_request),
    .i_advance    (i_advance),
    .o_valid      (o_valid),
    .o_grant      (o_grant),
    .o_grant_index(o_grant_index)
);

bind chj_prio_enc chj_prio_enc_check #(
    .WIDTH(WIDTH)
) u_prio_enc_check (
    .i_request(i_request),
    .o_valid  (o_valid),
    .o_index  (o_index),
    .o_onehot (o_onehot)
);

bind chj_popcount chj_popcount_check #(
    .WIDTH(WIDTH)
) u_popcount_check (
    .i_bits (i_bits),
    .o_count(o_count)
);
