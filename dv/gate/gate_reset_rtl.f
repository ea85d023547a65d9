// tb_gate_reset on the gw4q RTL
-f rtl/gw4q.f
dv/bfm/sme_axil_host.sv
dv/gate/tb_gate_reset.sv
