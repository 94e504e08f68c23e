rtl/chj_bpu_pkg.sv
rtl/common/chj_prio_enc.sv
rtl/common/chj_clear_check.sv
rtl/mem/chj_ram_pkg.sv
rtl/mem/chj_ram_1p.sv
rtl/mem/chj_ram_1r1w.sv
rtl/core/chj_walk_step.sv
rtl/core/chj_l0_btb.sv
rtl/core/chj_btb.sv
rtl/core/chj_hist.sv
rtl/core/chj_tage.sv
rtl/core/chj_ittage.sv
rtl/core/chj_ras.sv
rtl/core/chj_pred_pipe.sv
rtl/core/chj_ftq_ptrs.sv
rtl/core/chj_ftq_entries.sv
rtl/core/chj_ftq_issue.sv
rtl/core/chj_ftq_retire.sv
rtl/core/chj_ftq.sv
rtl/core/chj_dep_pkg.sv
rtl/core/chj_dep_window.sv
rtl/core/chj_dep_learn.sv
rtl/core/chj_dep_table.sv
rtl/core/chj_dep_pred.sv
rtl/core/chj_pce_pkg.sv
rtl/core/chj_pce_stride.sv
rtl/core/chj_pce_launch.sv
rtl/core/chj_pce_port.sv
rtl/core/chj_pce.sv
rtl/core/chj_corr_pkg.sv
rtl/core/chj_corr_pot.sv
rtl/core/chj_corr_pbt.sv
rtl/core/chj_corr_check.sv
rtl/core/chj_corr.sv
rtl/core/chj_train_pkg.sv
rtl/core/chj_train_lane.sv
rtl/core/chj_train_queue.sv
rtl/core/chj_train_write.sv
rtl/core/chj_train.sv
rtl/core/chj_smt_arb.sv
rtl/core/chj_iso_ctrl.sv
rtl/core/chj_apb_regs.sv
rtl/chj_bpu_top.sv
