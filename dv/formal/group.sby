[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL sme_cfg_pkg.sv sme_pkg.sv sme_pri_group.sv sme_formal_group.sv --top sme_formal_group
prep -top sme_formal_group

[files]
../../rtl/cfg/gw4f/sme_cfg_pkg.sv
../../rtl/pkg/sme_pkg.sv
../../rtl/pri/sme_pri_group.sv
sme_formal_group.sv
