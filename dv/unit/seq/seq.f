+incdir+rtl/common
+incdir+dv/unit/seq
rtl/cfg/gw4/sme_cfg_pkg.sv
rtl/pkg/sme_pkg.sv
rtl/ecc/sme_ecc_pkg.sv
rtl/ecc/sme_secded_enc.sv
rtl/ecc/sme_secded_dec.sv
rtl/common/sme_ram_pkg.sv
rtl/common/sme_ram_1rw.sv
rtl/common/sme_ram_1r1w.sv
rtl/common/sme_ram_1rw_groups.sv
rtl/common/sme_ram_1r1w_groups.sv
rtl/common/sme_fifo.sv
rtl/common/sme_fifo_ram.sv
rtl/common/sme_rr_arb.sv
rtl/ecc/sme_ecc_report_merge.sv
rtl/seq/sme_seq_pkg.sv
rtl/life/sme_life.sv
rtl/seq/sme_seq_compute.sv
rtl/seq/sme_seq_reach.sv
rtl/seq/sme_seq_event.sv
rtl/seq/sme_seq_answer.sv
rtl/seq/sme_seq_update.sv
rtl/seq/sme_seq_commit.sv
rtl/seq/sme_seq_ctrl.sv
rtl/seq/sme_seq_check.sv
rtl/seq/sme_seq.sv
dv/unit/seq/tb_seq.sv
