+incdir+rtl/common
rtl/cfg/gw4/sme_cfg_pkg.sv
rtl/pkg/sme_pkg.sv
rtl/pri/sme_pri_group.sv
rtl/pri/sme_pri.sv
dv/unit/pri/tb_pri.sv
