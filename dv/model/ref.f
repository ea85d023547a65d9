rtl/cfg/gw4/sme_cfg_pkg.sv
rtl/pkg/sme_pkg.sv
dv/model/sme_ref_pkg.sv
dv/model/tb_ref_selftest.sv
