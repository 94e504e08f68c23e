[tasks]
prove_small
bmc

[options]
prove_small: mode prove
prove_small: depth 2
bmc: mode bmc
bmc: depth 4

[engines]
prove_small: smtbmc yices
bmc: abc bmc3

[script]
prove_small: read_slang -DFORMAL -DCHJ_FORMAL_FTQ_DEPTH=4 -DCHJ_FORMAL_FSN_W=5 -DCHJ_FORMAL_POT_ENTRIES=4 -DCHJ_FORMAL_POT_INSTANCES=2 -DCHJ_FORMAL_PBT_ENTRIES=4 --blackboxed-module chj_corr --top chj_corr_formal rtl/chj_bpu_pkg.sv rtl/core/chj_corr_pkg.sv gen/chj_corr_stub.sv gen/chj_corr_formal.sv formal/chj_corr_env.sv
bmc: read_slang -DFORMAL --blackboxed-module chj_corr --top chj_corr_formal rtl/chj_bpu_pkg.sv rtl/core/chj_corr_pkg.sv gen/chj_corr_stub.sv gen/chj_corr_formal.sv formal/chj_corr_env.sv
delete =chj_corr
prove_small: read_slang -DCHJ_FORMAL_FTQ_DEPTH=4 -DCHJ_FORMAL_FSN_W=5 -DCHJ_FORMAL_POT_ENTRIES=4 -DCHJ_FORMAL_POT_INSTANCES=2 -DCHJ_FORMAL_PBT_ENTRIES=4 -U SYNTHESIS --ignore-assertions --blackboxed-module chj_corr_fsn_check --blackboxed-module chj_corr_list_check --blackboxed-module chj_ram_1r1w --top chj_corr -f rtl/chj_bpu.f formal/chj_corr_fsn_check.sv formal/chj_corr_list_check.sv formal/chj_corr_binds.sv
bmc: read_slang -U SYNTHESIS --ignore-assertions --blackboxed-module chj_corr_fsn_check --blackboxed-module chj_corr_list_check --top chj_corr -f rtl/chj_bpu.f formal/chj_corr_fsn_check.sv formal/chj_corr_list_check.sv formal/chj_corr_binds.sv
delete =chj_corr_fsn_check
delete =chj_corr_list_check
prove_small: read_slang -DFORMAL -DCHJ_FORMAL_FTQ_DEPTH=4 -DCHJ_FORMAL_FSN_W=5 -DCHJ_FORMAL_POT_ENTRIES=4 -DCHJ_FORMAL_POT_INSTANCES=2 -DCHJ_FORMAL_PBT_ENTRIES=4 -DCHJ_FORMAL_CUT_TARGETS --top chj_corr_fsn_check rtl/chj_bpu_pkg.sv rtl/core/chj_corr_pkg.sv formal/chj_corr_fsn_check.sv
bmc: read_slang -DFORMAL --top chj_corr_fsn_check rtl/chj_bpu_pkg.sv rtl/core/chj_corr_pkg.sv formal/chj_corr_fsn_check.sv
prove_small: read_slang -DFORMAL -DCHJ_FORMAL_FTQ_DEPTH=4 -DCHJ_FORMAL_FSN_W=5 -DCHJ_FORMAL_POT_ENTRIES=4 -DCHJ_FORMAL_POT_INSTANCES=2 --top chj_corr_list_check rtl/chj_bpu_pkg.sv rtl/core/chj_corr_pkg.sv formal/chj_corr_list_check.sv
bmc: read_slang -DFORMAL --top chj_corr_list_check rtl/chj_bpu_pkg.sv rtl/core/chj_corr_pkg.sv formal/chj_corr_list_check.sv
hierarchy -check -top chj_corr_formal
prep -top chj_corr_formal
prove_small: flatten
prove_small: delete t:chj_ram_1r1w
prove_small: setundef -undriven -anyseq

[files]
rtl
formal
gen
