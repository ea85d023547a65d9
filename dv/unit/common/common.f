+incdir+rtl/common
+incdir+dv/unit/common
rtl/ecc/sme_ecc_pkg.sv
rtl/ecc/sme_secded_enc.sv
rtl/ecc/sme_secded_dec.sv
rtl/common/sme_ram_pkg.sv
rtl/common/sme_ram_1rw.sv
rtl/common/sme_ram_1r1w.sv
rtl/common/sme_ram_1rw_groups.sv
rtl/common/sme_ram_1r1w_groups.sv
rtl/common/sme_ram_pingpong.sv
rtl/common/sme_fifo.sv
rtl/common/sme_fifo_ram.sv
rtl/common/sme_rr_arb.sv
rtl/common/sme_rst_sync.sv
