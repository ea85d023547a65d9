[options]
mode bmc
depth 7

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL sme_cfg_pkg.sv sme_pkg.sv sme_pri_group.sv sme_pri.sv sme_formal_tree.sv --top sme_formal_tree
prep -flatten -top sme_formal_tree

[files]
../../rtl/cfg/gw4f/sme_cfg_pkg.sv
../../rtl/common/sme_assert.svh
../../rtl/pkg/sme_pkg.sv
../../rtl/pri/sme_pri_group.sv
../../rtl/pri/sme_pri.sv
sme_formal_tree.sv
