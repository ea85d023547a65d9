[tasks]
cmdq
cmdq_flip
evq

[options]
mode bmc
depth 1

[engines]
cmdq: smtbmc yices
evq: smtbmc yices
cmdq_flip: smtbmc yices

[script]
cmdq: read_slang -D SYNTHESIS -D FORMAL sme_ecc_pkg.sv sme_secded_enc.sv sme_secded_dec.sv sme_formal_codec_queue.sv --top sme_formal_codec_queue -G DataWidth=396
cmdq_flip: read_slang -D SYNTHESIS -D FORMAL sme_ecc_pkg.sv sme_secded_enc.sv sme_secded_dec.sv sme_formal_codec_queue.sv --top sme_formal_codec_queue -G DataWidth=396 -G Flip=1
evq: read_slang -D SYNTHESIS -D FORMAL sme_ecc_pkg.sv sme_secded_enc.sv sme_secded_dec.sv sme_formal_codec_queue.sv --top sme_formal_codec_queue -G DataWidth=185
prep -flatten -top sme_formal_codec_queue

[files]
../../rtl/ecc/sme_ecc_pkg.sv
../../rtl/ecc/sme_secded_enc.sv
../../rtl/ecc/sme_secded_dec.sv
sme_formal_codec_queue.sv
