// Correspondence checker binds

bind chj_corr_check chj_corr_fsn_check u_corr_fsn_check (
    .clk           (clk),
    .rst_n         (rst_n),
    .i_ctrl        (i_ctrl),
    .i_mode        (i_mode),
    .i_s1_req      (i_s1_req),
    .i_s2_push     (i_s2_push),
    .o_s2_resp     (o_s2_resp),
    .i_pbt_entries (i_pbt_entries),
    .i_pot_valid   (i_pot_valid),
    .i_pot_opc     (i_pot_opc),
    .i_pot_ctx     (i_pot_ctx),
    .i_pot_list    (i_pot_list),
    .i_s2_valid    (s2_valid_r),
    .i_s2_tid      (s2_tid_r),
    .i_s2_ctx      (s2_ctx_r),
    .i_s2_pc       (s2_pc_r),
    .i_s2_jalr_slot(s2_jalr_slot_r),
    .i_s2_hit      (s2_entry_hit_r),
    .i_s2_conf     (s2_conf_r),
    .i_s2_res      (s2_res_r),
    .i_s2_list_l0  (s2_list_l0),
    .i_s2_list_l1  (s2_list_l1)
);

bind chj_corr_pot chj_corr_list_check u_corr_list_check (
    .clk       (clk),
    .rst_n     (rst_n),
    .i_tail_fsn(i_tail_fsn),
    .o_valid   (o_valid),
    .o_ctx     (o_ctx),
    .o_list    (o_list)
);

bind chj_corr chj_corr_recent_check u_corr_recent_check (
    .clk            (clk),
    .rst_n          (rst_n),
    .i_mode         (i_mode),
    .i_redirect_pd  (i_redirect_pd),
    .i_redirect_ex  (i_redirect_ex),
    .i_head_fsn     (i_head_fsn),
    .i_tail_fsn     (i_tail_fsn),
    .i_walk_clear   (walk_clear),
    .i_s1_req       (i_s1_req),
    .o_s2_resp      (o_s2_resp),
    .i_s2_push      (i_s2_push),
    .i_pot_alloc    (u_pot.pot_alloc),
    .i_pot_alloc_idx(u_pot.pot_alloc_idx),
    .i_pot_valid    (pot_valid),
    .i_pot_opc      (pot_opc),
    .i_pot_ctx      (pot_ctx),
    .i_pot_list     (pot_list),
    .i_pbt_entries  (pbt_entries)
);
