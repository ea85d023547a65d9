// tb_top and the reset check on the synthesized gw4q netlist. The netlist and the kit's cell
// models are added by the make target. dv/gate comes first so that its includes stand in for
// the parts of tb_top that reach into the RTL hierarchy.
+incdir+dv/gate
+incdir+rtl/common
+incdir+dv/tb
+incdir+dv/tests
rtl/cfg/gw4q/sme_cfg_pkg.sv
rtl/pkg/sme_pkg.sv
rtl/ecc/sme_ecc_pkg.sv
rtl/ins/sme_ins_pkg.sv
rtl/tss/sme_tss_pkg.sv
rtl/sad/sme_sad_pkg.sv
rtl/common/sme_ram_pkg.sv
rtl/seq/sme_seq_pkg.sv
rtl/common/asap7/fakeram7_256x256.sv
rtl/common/asap7/fakeram7_2048x39.sv
rtl/common/asap7/fakeregfile_128x64.sv
dv/model/sme_ref_pkg.sv
dv/tests/cls/cls_tuple_pkg.sv
dv/bfm/sme_axil_host.sv
dv/bfm/sme_sel_driver.sv
dv/bfm/sme_sel_sink.sv
dv/bfm/sme_sa_driver.sv
dv/bfm/sme_crypto_bfm.sv
dv/tb/tb_top.sv
dv/gate/tb_gate_reset.sv
