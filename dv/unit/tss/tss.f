+incdir+rtl/common
rtl/cfg/gw4/sme_cfg_pkg.sv
rtl/pkg/sme_pkg.sv
rtl/ecc/sme_ecc_pkg.sv
rtl/common/sme_ram_1rw.sv
rtl/common/sme_rr_arb.sv
rtl/ecc/sme_secded_enc.sv
rtl/ecc/sme_secded_dec.sv
rtl/hash/sme_hash_way.sv
rtl/hash/sme_hash.sv
rtl/tss/sme_tss_pkg.sv
rtl/tss/sme_tss_wheel.sv
rtl/tss/sme_tss_bank.sv
rtl/tss/sme_tss_stash.sv
rtl/tss/sme_tss_match.sv
rtl/tss/sme_tss_probe.sv
rtl/tss/sme_tss_update.sv
rtl/tss/sme_tss_mnt.sv
rtl/tss/sme_tss_scrub.sv
rtl/tss/sme_tss_arb.sv
rtl/tss/sme_tss_report.sv
rtl/tss/sme_tss_ctrl.sv
rtl/tss/sme_tss.sv
rtl/ecc/sme_ecc_log.sv
dv/unit/tss/tb_tss_pkg.sv
dv/unit/tss/tb_tss.sv
