// gw46 build, dual stack, full size
rtl/cfg/gw46/sme_cfg_pkg.sv
-f rtl/core.f
