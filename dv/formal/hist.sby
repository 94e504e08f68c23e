[tasks]
prove

[options]
prove: mode prove
prove: depth 3

[engines]
smtbmc yices

[script]
read_slang -DFORMAL --blackboxed-module chj_hist --top chj_hist_formal rtl/chj_bpu_pkg.sv gen/chj_hist_stub.sv gen/chj_hist_formal.sv formal/chj_hist_check.sv
delete =chj_hist
read_slang --ignore-assertions --top chj_hist -f rtl/chj_bpu.f
hierarchy -check -top chj_hist_formal
prep -top chj_hist_formal

[files]
rtl
formal
gen
