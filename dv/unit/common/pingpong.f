-f dv/unit/common/common.f
dv/unit/common/tb_pingpong_check.sv
dv/unit/common/tb_sme_ram_pingpong.sv
