[tasks]
prove_small
bmc

[options]
prove_small: mode prove
prove_small: depth 3
bmc: mode bmc
bmc: depth 24

[engines]
prove_small: smtbmc yices
bmc: abc bmc3

[script]
prove_small: read_slang -DFORMAL -DCHJ_FORMAL_FTQ_DEPTH=8 -DCHJ_FORMAL_FSN_W=5 --ignore-assertions --blackboxed-module chj_ftq_ptrs_check --top chj_ftq_ptrs -f rtl/chj_bpu.f formal/chj_ftq_ptrs_check.sv formal/chj_ftq_ptrs_binds.sv
bmc: read_slang -DFORMAL --ignore-assertions --blackboxed-module chj_ftq_ptrs_check --top chj_ftq_ptrs -f rtl/chj_bpu.f formal/chj_ftq_ptrs_check.sv formal/chj_ftq_ptrs_binds.sv
delete =chj_ftq_ptrs_check
prove_small: read_slang -DFORMAL -DCHJ_FORMAL_FTQ_DEPTH=8 -DCHJ_FORMAL_FSN_W=5 --top chj_ftq_ptrs_check rtl/chj_bpu_pkg.sv formal/chj_ftq_ptrs_check.sv
bmc: read_slang -DFORMAL --top chj_ftq_ptrs_check rtl/chj_bpu_pkg.sv formal/chj_ftq_ptrs_check.sv
setparam -unset TID chj_ftq_ptrs/u_ftq_ptrs_check
hierarchy -check -top chj_ftq_ptrs
prep -top chj_ftq_ptrs

[files]
rtl
formal
gen
