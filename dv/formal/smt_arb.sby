[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL --blackboxed-module chj_smt_arb --top chj_smt_arb_formal rtl/chj_bpu_pkg.sv gen/chj_smt_arb_stub.sv gen/chj_smt_arb_formal.sv formal/chj_smt_arb_check.sv
delete =chj_smt_arb
read_slang --ignore-assertions --top chj_smt_arb -f rtl/chj_bpu.f
hierarchy -check -top chj_smt_arb_formal
prep -top chj_smt_arb_formal

[files]
rtl
formal
gen
