[tasks]
prove

[options]
prove: mode prove
prove: depth 3

[engines]
smtbmc yices

[script]
read_slang -DFORMAL --blackboxed-module chj_ras --top chj_ras_formal rtl/chj_bpu_pkg.sv gen/chj_ras_stub.sv gen/chj_ras_formal.sv formal/chj_ras_check.sv
delete =chj_ras
read_slang --ignore-assertions --top chj_ras -f rtl/chj_bpu.f
hierarchy -check -top chj_ras_formal
prep -top chj_ras_formal

[files]
rtl
formal
gen
