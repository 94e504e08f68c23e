[tasks]
prove_small
bmc

[options]
prove_small: mode prove
prove_small: depth 4
bmc: mode bmc
bmc: depth 30

[engines]
prove_small: smtbmc yices
bmc: abc bmc3

[script]
prove_small: read_slang -DFORMAL -DCHJ_FORMAL_CREDIT_WINDOW=20 --ignore-assertions --blackboxed-module chj_smt_arb_check --top chj_smt_arb -f rtl/chj_bpu.f formal/chj_smt_arb_check.sv formal/chj_smt_arb_binds.sv
bmc: read_slang -DFORMAL --ignore-assertions --blackboxed-module chj_smt_arb_check --top chj_smt_arb -f rtl/chj_bpu.f formal/chj_smt_arb_check.sv formal/chj_smt_arb_binds.sv
delete =chj_smt_arb_check
prove_small: read_slang -DFORMAL -DCHJ_FORMAL_CREDIT_WINDOW=20 --top chj_smt_arb_check rtl/chj_bpu_pkg.sv formal/chj_smt_arb_check.sv
bmc: read_slang -DFORMAL --top chj_smt_arb_check rtl/chj_bpu_pkg.sv formal/chj_smt_arb_check.sv
setparam -unset COUNT_W chj_smt_arb/u_smt_arb_check
setparam -unset HOLD_BOUND chj_smt_arb/u_smt_arb_check
setparam -unset MISS_BOUND chj_smt_arb/u_smt_arb_check
hierarchy -check -top chj_smt_arb
prep -top chj_smt_arb

[files]
rtl
formal
gen
