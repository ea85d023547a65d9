// gw4 build, full size
rtl/cfg/gw4/sme_cfg_pkg.sv
-f rtl/core.f
