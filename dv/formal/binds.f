dv/formal/binds.vlt
rtl/chj_bpu_pkg.sv
dv/formal/chj_prio_enc_check.sv
dv/formal/chj_smt_arb_check.sv
dv/formal/chj_ftq_ptrs_check.sv
dv/formal/chj_hist_check.sv
dv/formal/chj_ras_check.sv
dv/formal/chj_ftq_check.sv
rtl/core/chj_corr_pkg.sv
dv/formal/chj_binds_common.sv
dv/formal/chj_corr_fsn_check.sv
dv/formal/chj_corr_list_check.sv
dv/formal/chj_corr_recent_check.sv
dv/formal/chj_binds.sv
dv/formal/chj_smt_arb_binds.sv
dv/formal/chj_ftq_ptrs_binds.sv
dv/formal/chj_ftq_binds.sv
dv/formal/chj_corr_binds.sv
