+incdir+dv/tests/ctrl
-f rtl/gw4.f
dv/bfm/sme_axil_host.sv
dv/tb/tb_ctrl.sv
