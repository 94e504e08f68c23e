[tasks]
depth4
depth1

[options]
mode prove

[engines]
abc pdr

[script]
depth4: read_slang -DFORMAL --top chj_fifo_formal -G WIDTH=4 -G DEPTH=4 rtl/common/chj_fifo.sv formal/chj_fifo_check.sv gen/chj_fifo_formal.sv
depth1: read_slang -DFORMAL --top chj_fifo_formal -G WIDTH=4 -G DEPTH=1 rtl/common/chj_fifo.sv formal/chj_fifo_check.sv gen/chj_fifo_formal.sv
prep -top chj_fifo_formal

[files]
rtl
formal
gen
