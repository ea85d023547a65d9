+incdir+rtl/common
rtl/cfg/gw4/sme_cfg_pkg.sv
rtl/pkg/sme_pkg.sv
rtl/ecc/sme_ecc_pkg.sv
rtl/ecc/sme_secded_enc.sv
rtl/ecc/sme_secded_dec.sv
rtl/common/sme_ram_1rw.sv
rtl/common/sme_ram_pingpong.sv
rtl/common/sme_fifo.sv
rtl/common/sme_rr_arb.sv
rtl/ecc/sme_ecc_report_merge.sv
rtl/sad/sme_sad_pkg.sv
rtl/sad/sme_sad_hash.sv
rtl/sad/sme_sad_decode.sv
rtl/sad/sme_sad_bucket_stage.sv
rtl/sad/sme_sad_merge.sv
rtl/sad/sme_sad_path.sv
rtl/sad/sme_sad_lookup.sv
rtl/sad/sme_sad_mnt_read.sv
rtl/sad/sme_sad_mnt.sv
rtl/sad/sme_sad_scrub.sv
rtl/sad/sme_sad.sv
dv/unit/sad/tb_sad_pkg.sv
dv/unit/sad/tb_sad.sv
