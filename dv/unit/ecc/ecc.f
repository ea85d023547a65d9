+incdir+rtl/common
rtl/cfg/gw4/sme_cfg_pkg.sv
rtl/pkg/sme_pkg.sv
rtl/common/sme_fifo.sv
rtl/common/sme_rr_arb.sv
rtl/ecc/sme_ecc_log.sv
rtl/ecc/sme_ecc_evt_merge.sv
rtl/ecc/sme_ecc_report_merge.sv
dv/unit/ecc/tb_ecc.sv
