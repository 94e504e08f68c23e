// Correspondence checker binds

bind chj_corr_check chj_corr_fsn_check u_corr_fsn_check (
    .clk          (clk),
    .rst_n        (rst_n),
    .i_ctrl       (i_ctrl),
    .i_mode       (i_mode),
    .i_s1_req     (i_s1_req),
    .i_s2_push    (i_s2_push),
    .o_s2_resp    (o_s2_resp),
    .i_pbt_entries(i_pbt_entries),
    .i_pot_valid  (i_pot_valid),
    .i_pot_opc    (i_pot_opc),
    .i_pot_ctx    (i_pot_ctx),
    .i_pot_list   (i_pot_list)
);

bind chj_corr_pot chj_corr_list_check u_corr_list_check (
    .clk       (clk),
    .rst_n     (rst_n),
    .i_tail_fsn(i_tail_fsn),
    .o_valid   (o_valid),
    .o_ctx     (o_ctx),
    .o_list    (o_list)
);
