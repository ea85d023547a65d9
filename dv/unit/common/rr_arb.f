-f dv/unit/common/common.f
dv/unit/common/tb_rr_arb_check.sv
dv/unit/common/tb_sme_rr_arb.sv
