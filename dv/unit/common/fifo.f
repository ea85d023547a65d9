-f dv/unit/common/common.f
dv/unit/common/tb_fifo_check.sv
dv/unit/common/tb_sme_fifo.sv
