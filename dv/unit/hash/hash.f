+incdir+rtl/common
rtl/cfg/gw4/sme_cfg_pkg.sv
rtl/pkg/sme_pkg.sv
rtl/hash/sme_hash_way.sv
rtl/hash/sme_hash.sv
dv/unit/hash/tb_hash.sv
