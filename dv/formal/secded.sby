[tasks]
state
window

[options]
mode prove
depth 1

[engines]
state: smtbmc bitwuzla
window: smtbmc yices

[script]
state: read_slang -D SYNTHESIS -D FORMAL sme_ecc_pkg.sv sme_secded_enc.sv sme_secded_dec.sv sme_formal_secded.sv --top sme_formal_secded -G DataWidth=230
window: read_slang -D SYNTHESIS -D FORMAL sme_ecc_pkg.sv sme_secded_enc.sv sme_secded_dec.sv sme_formal_secded.sv --top sme_formal_secded -G DataWidth=128
prep -top sme_formal_secded

[files]
../../rtl/ecc/sme_ecc_pkg.sv
../../rtl/ecc/sme_secded_enc.sv
../../rtl/ecc/sme_secded_dec.sv
sme_formal_secded.sv
