[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL sme_cfg_pkg.sv sme_pkg.sv sme_ram_pkg.sv sme_seq_pkg.sv sme_seq_compute.sv sme_formal_seq.sv --top sme_formal_seq
prep -top sme_formal_seq

[files]
../../rtl/cfg/gw4f/sme_cfg_pkg.sv
../../rtl/pkg/sme_pkg.sv
../../rtl/common/sme_ram_pkg.sv
../../rtl/seq/sme_seq_pkg.sv
../../rtl/seq/sme_seq_compute.sv
sme_formal_seq.sv
