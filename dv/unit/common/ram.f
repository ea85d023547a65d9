-f dv/unit/common/common.f
dv/unit/common/tb_ram_1rw_check.sv
dv/unit/common/tb_ram_1r1w_check.sv
dv/unit/common/tb_sme_ram.sv
