[tasks]
rr_arb_2 rr_arb
rr_arb_5 rr_arb
prio_enc_8 prio_enc
prio_enc_5 prio_enc
popcount_8 popcount
popcount_5 popcount

[options]
mode prove

[engines]
abc pdr

[script]
rr_arb_2: read_slang -DFORMAL --top chj_rr_arb_formal -G N=2 -f formal/prims.f
rr_arb_5: read_slang -DFORMAL --top chj_rr_arb_formal -G N=5 -f formal/prims.f
prio_enc_8: read_slang -DFORMAL --top chj_prio_enc_formal -G WIDTH=8 -f formal/prims.f
prio_enc_5: read_slang -DFORMAL --top chj_prio_enc_formal -G WIDTH=5 -f formal/prims.f
popcount_8: read_slang -DFORMAL --top chj_popcount_formal -G WIDTH=8 -f formal/prims.f
popcount_5: read_slang -DFORMAL --top chj_popcount_formal -G WIDTH=5 -f formal/prims.f
rr_arb: prep -top chj_rr_arb_formal
prio_enc: prep -top chj_prio_enc_formal
popcount: prep -top chj_popcount_formal

[files]
rtl
formal
gen
