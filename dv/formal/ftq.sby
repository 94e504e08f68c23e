[tasks]
prove_small
bmc

[options]
prove_small: mode prove
prove_small: depth 4
bmc: mode bmc
bmc: depth 7

[engines]
prove_small: smtbmc yices
bmc: abc bmc3

[script]
prove_small: read_slang -DFORMAL -DCHJ_FORMAL_FTQ_DEPTH=8 -DCHJ_FORMAL_FSN_W=5 --blackboxed-module chj_ftq --top chj_ftq_formal rtl/chj_bpu_pkg.sv gen/chj_ftq_stub.sv gen/chj_ftq_formal.sv formal/chj_ftq_check.sv
bmc: read_slang -DFORMAL --blackboxed-module chj_ftq --top chj_ftq_formal rtl/chj_bpu_pkg.sv gen/chj_ftq_stub.sv gen/chj_ftq_formal.sv formal/chj_ftq_check.sv
delete =chj_ftq
prove_small: read_slang -DCHJ_FORMAL_FTQ_DEPTH=8 -DCHJ_FORMAL_FSN_W=5 --ignore-assertions --top chj_ftq -f rtl/chj_bpu.f
bmc: read_slang --ignore-assertions --top chj_ftq -f rtl/chj_bpu.f
hierarchy -check -top chj_ftq_formal
prep -top chj_ftq_formal
flatten
delete -output chj_ftq_formal/o_repair chj_ftq_formal/o_snoop_chk chj_ftq_formal/o_err chj_ftq_formal/o_events chj_ftq_formal/o_empty chj_ftq_formal/o_fetch_stage_empty
opt_clean

[files]
rtl
formal
gen
