[tasks]
prio_enc_8 prio_enc
prio_enc_5 prio_enc

[options]
mode prove

[engines]
abc pdr

[script]
prio_enc_8: read_slang -DFORMAL --top chj_prio_enc_formal -G WIDTH=8 -f formal/prims.f
prio_enc_5: read_slang -DFORMAL --top chj_prio_enc_formal -G WIDTH=5 -f formal/prims.f
prio_enc: prep -top chj_prio_enc_formal

[files]
rtl
formal
gen
