// gw4 build with quarter-size tables, for layout
rtl/cfg/gw4q/sme_cfg_pkg.sv
-f rtl/core.f
