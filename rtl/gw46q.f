// gw46 build with quarter-size tables, for layout
rtl/cfg/gw46q/sme_cfg_pkg.sv
-f rtl/core.f
