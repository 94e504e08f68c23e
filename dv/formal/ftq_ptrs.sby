[tasks]
bmc

[options]
mode bmc
depth 24

[engines]
abc bmc3

[script]
read_slang -DFORMAL --blackboxed-module chj_ftq_ptrs --top chj_ftq_ptrs_formal rtl/chj_bpu_pkg.sv gen/chj_ftq_ptrs_stub.sv gen/chj_ftq_ptrs_formal.sv formal/chj_ftq_ptrs_check.sv
delete =chj_ftq_ptrs
read_slang --ignore-assertions --top chj_ftq_ptrs -f rtl/chj_bpu.f
setparam -unset TID chj_ftq_ptrs_formal/u_dut
hierarchy -check -top chj_ftq_ptrs_formal
prep -top chj_ftq_ptrs_formal

[files]
rtl
formal
gen
