-f dv/unit/common/common.f
dv/unit/common/tb_sme_rst_sync.sv
