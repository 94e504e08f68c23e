[tasks]
step_fetch step small
step_retire step small
step_self step small
step_pointers step small
step_stages step small
step_life step small
step_entries step small
step_shown step small
step_order step small
step_issue step small
step_marks step small
bmc
cover small

[options]
step: mode prove
step: depth 1
bmc: mode bmc
bmc: depth 7
cover: mode cover
cover: depth 12

[engines]
step: smtbmc bitwuzla
bmc: abc bmc3
cover: smtbmc yices

[script]
small: read_slang -DFORMAL -DCHJ_FORMAL_FTQ_DEPTH=8 -DCHJ_FORMAL_FSN_W=5 --ignore-assertions --blackboxed-module chj_ftq_check --top chj_ftq -f rtl/chj_bpu.f formal/chj_ftq_check.sv formal/chj_ftq_binds.sv
bmc: read_slang -DFORMAL --ignore-assertions --blackboxed-module chj_ftq_check --top chj_ftq -f rtl/chj_bpu.f formal/chj_ftq_check.sv formal/chj_ftq_binds.sv
delete =chj_ftq_check
step_fetch: read_slang -DFORMAL -DCHJ_FORMAL_FTQ_DEPTH=8 -DCHJ_FORMAL_FSN_W=5 -DCHJ_FORMAL_FTQ_STEP=fetch_ok --top chj_ftq_check rtl/chj_bpu_pkg.sv formal/chj_ftq_check.sv
step_retire: read_slang -DFORMAL -DCHJ_FORMAL_FTQ_DEPTH=8 -DCHJ_FORMAL_FSN_W=5 -DCHJ_FORMAL_FTQ_STEP=retire_ok --top chj_ftq_check rtl/chj_bpu_pkg.sv formal/chj_ftq_check.sv
step_self: read_slang -DFORMAL -DCHJ_FORMAL_FTQ_DEPTH=8 -DCHJ_FORMAL_FSN_W=5 -DCHJ_FORMAL_FTQ_STEP=self_ok --top chj_ftq_check rtl/chj_bpu_pkg.sv formal/chj_ftq_check.sv
step_pointers: read_slang -DFORMAL -DCHJ_FORMAL_FTQ_DEPTH=8 -DCHJ_FORMAL_FSN_W=5 -DCHJ_FORMAL_FTQ_STEP=pointers_ok --top chj_ftq_check rtl/chj_bpu_pkg.sv formal/chj_ftq_check.sv
step_stages: read_slang -DFORMAL -DCHJ_FORMAL_FTQ_DEPTH=8 -DCHJ_FORMAL_FSN_W=5 -DCHJ_FORMAL_FTQ_STEP=stages_ok --top chj_ftq_check rtl/chj_bpu_pkg.sv formal/chj_ftq_check.sv
step_life: read_slang -DFORMAL -DCHJ_FORMAL_FTQ_DEPTH=8 -DCHJ_FORMAL_FSN_W=5 -DCHJ_FORMAL_FTQ_STEP=life_ok --top chj_ftq_check rtl/chj_bpu_pkg.sv formal/chj_ftq_check.sv
step_entries: read_slang -DFORMAL -DCHJ_FORMAL_FTQ_DEPTH=8 -DCHJ_FORMAL_FSN_W=5 -DCHJ_FORMAL_FTQ_STEP=entries_ok --top chj_ftq_check rtl/chj_bpu_pkg.sv formal/chj_ftq_check.sv
step_shown: read_slang -DFORMAL -DCHJ_FORMAL_FTQ_DEPTH=8 -DCHJ_FORMAL_FSN_W=5 -DCHJ_FORMAL_FTQ_STEP=shown_ok --top chj_ftq_check rtl/chj_bpu_pkg.sv formal/chj_ftq_check.sv
step_order: read_slang -DFORMAL -DCHJ_FORMAL_FTQ_DEPTH=8 -DCHJ_FORMAL_FSN_W=5 -DCHJ_FORMAL_FTQ_STEP=order_ok --top chj_ftq_check rtl/chj_bpu_pkg.sv formal/chj_ftq_check.sv
step_issue: read_slang -DFORMAL -DCHJ_FORMAL_FTQ_DEPTH=8 -DCHJ_FORMAL_FSN_W=5 -DCHJ_FORMAL_FTQ_STEP=issue_ok --top chj_ftq_check rtl/chj_bpu_pkg.sv formal/chj_ftq_check.sv
step_marks: read_slang -DFORMAL -DCHJ_FORMAL_FTQ_DEPTH=8 -DCHJ_FORMAL_FSN_W=5 -DCHJ_FORMAL_FTQ_STEP=marks_ok --top chj_ftq_check rtl/chj_bpu_pkg.sv formal/chj_ftq_check.sv
cover: read_slang -DFORMAL -DCHJ_FORMAL_FTQ_DEPTH=8 -DCHJ_FORMAL_FSN_W=5 -DCHJ_FORMAL_FTQ_COVER --top chj_ftq_check rtl/chj_bpu_pkg.sv formal/chj_ftq_check.sv
bmc: read_slang -DFORMAL --top chj_ftq_check rtl/chj_bpu_pkg.sv formal/chj_ftq_check.sv
hierarchy -check -top chj_ftq
prep -top chj_ftq
flatten
delete -output chj_ftq/o_repair chj_ftq/o_snoop_chk chj_ftq/o_err chj_ftq/o_events chj_ftq/o_empty chj_ftq/o_fetch_stage_empty
opt_clean

[files]
rtl
formal
