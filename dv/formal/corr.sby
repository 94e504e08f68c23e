[tasks]
prove

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -DFORMAL --blackboxed-module chj_corr --top chj_corr_formal rtl/chj_bpu_pkg.sv rtl/core/chj_corr_pkg.sv gen/chj_corr_stub.sv gen/chj_corr_formal.sv formal/chj_corr_env.sv
delete =chj_corr
read_slang --ignore-assertions --blackboxed-module chj_corr_fsn_check --top chj_corr -f rtl/chj_bpu.f formal/chj_corr_fsn_check.sv formal/chj_corr_binds.sv
delete =chj_corr_fsn_check
read_slang -DFORMAL --top chj_corr_fsn_check rtl/chj_bpu_pkg.sv rtl/core/chj_corr_pkg.sv formal/chj_corr_fsn_check.sv
hierarchy -check -top chj_corr_formal
prep -top chj_corr_formal

[files]
rtl
formal
gen
