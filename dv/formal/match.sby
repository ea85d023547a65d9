[options]
mode bmc
depth 1

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL sme_cfg_pkg.sv sme_pkg.sv sme_ecc_pkg.sv sme_tss_pkg.sv sme_tss_match.sv sme_formal_match.sv --top sme_formal_match
prep -flatten -top sme_formal_match

[files]
../../rtl/cfg/gw4f/sme_cfg_pkg.sv
../../rtl/common/sme_assert.svh
../../rtl/pkg/sme_pkg.sv
../../rtl/ecc/sme_ecc_pkg.sv
../../rtl/tss/sme_tss_pkg.sv
../../rtl/tss/sme_tss_match.sv
sme_formal_match.sv
