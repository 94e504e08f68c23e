[tasks]
bmc

[options]
mode bmc
depth 7

[engines]
abc bmc3

[script]
read_slang -DFORMAL --blackboxed-module chj_ftq --top chj_ftq_formal rtl/chj_bpu_pkg.sv gen/chj_ftq_stub.sv gen/chj_ftq_formal.sv formal/chj_ftq_check.sv
delete =chj_ftq
read_slang --ignore-assertions --top chj_ftq -f rtl/chj_bpu.f
hierarchy -check -top chj_ftq_formal
prep -top chj_ftq_formal
flatten
delete -output chj_ftq_formal/o_repair chj_ftq_formal/o_snoop_chk chj_ftq_formal/o_err chj_ftq_formal/o_events chj_ftq_formal/o_empty chj_ftq_formal/o_fetch_stage_empty
opt_clean

[files]
rtl
formal
gen
