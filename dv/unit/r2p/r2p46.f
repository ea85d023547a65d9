+incdir+rtl/common
rtl/cfg/gw46/sme_cfg_pkg.sv
rtl/pkg/sme_pkg.sv
rtl/r2p/sme_r2p_field.sv
rtl/r2p/sme_r2p.sv
dv/unit/r2p/tb_r2p.sv
