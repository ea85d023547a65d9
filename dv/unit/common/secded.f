-f dv/unit/common/common.f
dv/unit/common/tb_secded_check.sv
dv/unit/common/tb_sme_secded.sv
