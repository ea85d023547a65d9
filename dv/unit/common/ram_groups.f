-f dv/unit/common/common.f
dv/unit/common/tb_ram_groups_check.sv
dv/unit/common/tb_sme_ram_groups.sv
