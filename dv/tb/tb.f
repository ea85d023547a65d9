// Top-level testbench sources, shared by the builds
+incdir+dv/tb
+incdir+dv/tests
dv/model/sme_ref_pkg.sv
dv/tests/cls/cls_tuple_pkg.sv
dv/bfm/sme_axil_host.sv
dv/bfm/sme_sel_driver.sv
dv/bfm/sme_sel_sink.sv
dv/bfm/sme_sa_driver.sv
dv/bfm/sme_crypto_bfm.sv
dv/formal/sme_formal_sva.sv
dv/tb/tb_top.sv
