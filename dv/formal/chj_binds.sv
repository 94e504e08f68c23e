// Unit checker binds for simulation

bind chj_hist chj_hist_check u_hist_check (
    .clk             (clk),
    .rst_n           (rst_n),
    .i_s0_valid      (i_s0_valid),
    .i_s0_tid        (i_s0_tid),
    .i_s0_pred       (i_s0_pred),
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
