rtl/common/chj_prio_enc.sv
rtl/common/chj_rr_arb.sv
rtl/common/chj_popcount.sv
formal/chj_prio_enc_check.sv
formal/chj_rr_arb_check.sv
formal/chj_popcount_check.sv
gen/chj_prio_enc_formal.sv
gen/chj_rr_arb_formal.sv
gen/chj_popcount_formal.sv
