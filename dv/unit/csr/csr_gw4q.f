+incdir+rtl/common
rtl/cfg/gw4q/sme_cfg_pkg.sv
rtl/pkg/sme_pkg.sv
rtl/ecc/sme_ecc_pkg.sv
rtl/ecc/sme_secded_enc.sv
rtl/ecc/sme_secded_dec.sv
rtl/common/sme_ram_1r1w.sv
rtl/common/sme_fifo_ram.sv
rtl/csr/sme_csr_axi.sv
rtl/csr/sme_csr_regs.sv
rtl/csr/sme_csr_cmdq.sv
rtl/ecc/sme_ecc_evt_merge.sv
rtl/csr/sme_csr_evq.sv
rtl/csr/sme_csr_check.sv
rtl/csr/sme_csr_seq.sv
rtl/csr/sme_csr.sv
dv/unit/csr/tb_csr.sv
