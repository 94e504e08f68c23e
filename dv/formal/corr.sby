[tasks]
prove_tables small prove
prove_stage small prove
prove_shadow small prove
prove_use small prove
prove_recent small prove
cover_small small
bmc

[options]
prove: mode prove
prove: depth 2
cover_small: mode cover
cover_small: depth 10
bmc: mode bmc
bmc: depth 4

[engines]
small: smtbmc bitwuzla
bmc: abc bmc3

[script]
small: read_slang -DFORMAL -DCHJ_FORMAL_FTQ_DEPTH=4 -DCHJ_FORMAL_FSN_W=5 -DCHJ_FORMAL_POT_ENTRIES=4 -DCHJ_FORMAL_POT_INSTANCES=2 -DCHJ_FORMAL_PBT_ENTRIES=4 --blackboxed-module chj_corr --top chj_corr_formal rtl/chj_bpu_pkg.sv rtl/core/chj_corr_pkg.sv gen/chj_corr_stub.sv gen/chj_corr_formal.sv formal/chj_corr_env.sv
bmc: read_slang -DFORMAL --blackboxed-module chj_corr --top chj_corr_formal rtl/chj_bpu_pkg.sv rtl/core/chj_corr_pkg.sv gen/chj_corr_stub.sv gen/chj_corr_formal.sv formal/chj_corr_env.sv
delete =chj_corr
small: read_slang -DCHJ_FORMAL_FTQ_DEPTH=4 -DCHJ_FORMAL_FSN_W=5 -DCHJ_FORMAL_POT_ENTRIES=4 -DCHJ_FORMAL_POT_INSTANCES=2 -DCHJ_FORMAL_PBT_ENTRIES=4 -U SYNTHESIS --ignore-assertions --blackboxed-module chj_corr_fsn_check --blackboxed-module chj_corr_list_check --blackboxed-module chj_corr_recent_check --blackboxed-module chj_ram_1r1w --top chj_corr -f rtl/chj_bpu.f formal/chj_corr_fsn_check.sv formal/chj_corr_list_check.sv formal/chj_corr_recent_check.sv formal/chj_corr_binds.sv
bmc: read_slang -U SYNTHESIS --ignore-assertions --blackboxed-module chj_corr_fsn_check --blackboxed-module chj_corr_list_check --blackboxed-module chj_corr_recent_check --top chj_corr -f rtl/chj_bpu.f formal/chj_corr_fsn_check.sv formal/chj_corr_list_check.sv formal/chj_corr_recent_check.sv formal/chj_corr_binds.sv
delete =chj_corr_fsn_check
delete =chj_corr_list_check
delete =chj_corr_recent_check
small: read_slang -DFORMAL -DCHJ_FORMAL_FTQ_DEPTH=4 -DCHJ_FORMAL_FSN_W=5 -DCHJ_FORMAL_POT_ENTRIES=4 -DCHJ_FORMAL_POT_INSTANCES=2 -DCHJ_FORMAL_PBT_ENTRIES=4 -DCHJ_FORMAL_CUT_TARGETS --top chj_corr_fsn_check rtl/chj_bpu_pkg.sv rtl/core/chj_corr_pkg.sv formal/chj_corr_fsn_check.sv
bmc: read_slang -DFORMAL --top chj_corr_fsn_check rtl/chj_bpu_pkg.sv rtl/core/chj_corr_pkg.sv formal/chj_corr_fsn_check.sv
small: read_slang -DFORMAL -DCHJ_FORMAL_FTQ_DEPTH=4 -DCHJ_FORMAL_FSN_W=5 -DCHJ_FORMAL_POT_ENTRIES=4 -DCHJ_FORMAL_POT_INSTANCES=2 --top chj_corr_list_check rtl/chj_bpu_pkg.sv rtl/core/chj_corr_pkg.sv formal/chj_corr_list_check.sv
bmc: read_slang -DFORMAL --top chj_corr_list_check rtl/chj_bpu_pkg.sv rtl/core/chj_corr_pkg.sv formal/chj_corr_list_check.sv
small: read_slang -DFORMAL -DCHJ_FORMAL_FTQ_DEPTH=4 -DCHJ_FORMAL_FSN_W=5 -DCHJ_FORMAL_POT_ENTRIES=4 -DCHJ_FORMAL_POT_INSTANCES=2 -DCHJ_FORMAL_PBT_ENTRIES=4 --top chj_corr_recent_check rtl/chj_bpu_pkg.sv rtl/core/chj_corr_pkg.sv formal/chj_corr_recent_check.sv
bmc: read_slang -DFORMAL --top chj_corr_recent_check rtl/chj_bpu_pkg.sv rtl/core/chj_corr_pkg.sv formal/chj_corr_recent_check.sv
hierarchy -check -top chj_corr_formal
prep -top chj_corr_formal
small: flatten
small: delete t:chj_ram_1r1w
small: setundef -undriven -anyseq
prove_tables: chformal -remove c:*ap_use c:*ap_s2_* c:*ap_shadow c:*ap_recent
prove_stage: chformal -assert2assume c:*ap_lists c:*ap_pot_unique
prove_stage: chformal -remove c:*ap_use c:*ap_shadow c:*ap_recent
prove_shadow: chformal -assert2assume c:*ap_lists c:*ap_pot_unique
prove_shadow: chformal -remove c:*ap_use c:*ap_s2_* c:*ap_recent
prove_use: chformal -assert2assume c:*ap_lists c:*ap_pot_unique c:*ap_s2_*
prove_use: chformal -remove c:*ap_shadow c:*ap_recent
prove_recent: chformal -assert2assume c:*ap_lists c:*ap_pot_unique c:*ap_use c:*ap_shadow
prove_recent: chformal -remove c:*ap_s2_*

[files]
rtl
formal
gen
