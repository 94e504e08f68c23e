// Primitive checker binds for simulation

bind chj_prio_enc chj_prio_enc_check #(
    .WIDTH(WIDTH)
) u_prio_enc_check (
    .i_request(i_request),
    .o_valid  (o_valid),
    .o_index  (o_index),
    .o_onehot (o_onehot)
);
