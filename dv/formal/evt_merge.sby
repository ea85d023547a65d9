[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL sme_cfg_pkg.sv sme_pkg.sv sme_ecc_evt_merge.sv sme_formal_evt_merge.sv --top sme_formal_evt_merge
prep -flatten -top sme_formal_evt_merge

[files]
../../rtl/cfg/gw4f/sme_cfg_pkg.sv
../../rtl/common/sme_assert.svh
../../rtl/pkg/sme_pkg.sv
../../rtl/ecc/sme_ecc_evt_merge.sv
sme_formal_evt_merge.sv
