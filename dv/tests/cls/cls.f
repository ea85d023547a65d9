-f rtl/gw4.f
+incdir+dv/tests/cls
dv/model/sme_ref_pkg.sv
dv/bfm/sme_axil_host.sv
dv/bfm/sme_sel_driver.sv
dv/bfm/sme_sel_sink.sv
dv/tb/tb_cls.sv
