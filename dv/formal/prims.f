rtl/common/chj_prio_enc.sv
formal/chj_prio_enc_check.sv
gen/chj_prio_enc_formal.sv
