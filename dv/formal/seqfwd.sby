[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: depth 2
bmc: mode bmc
bmc: depth 15
cover: mode cover
cover: depth 15

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL sme_cfg_pkg.sv sme_pkg.sv sme_ecc_pkg.sv sme_ram_pkg.sv sme_seq_pkg.sv sme_fifo.sv sme_ram_1r1w.sv sme_ram_1r1w_groups.sv sme_formal_codec.sv sme_seq_compute.sv sme_seq_reach.sv sme_seq_event.sv sme_seq_answer.sv sme_seq_update.sv sme_formal_seqfwd.sv --top sme_formal_seqfwd
prep -top sme_formal_seqfwd
memory_map
opt -fast

[files]
../../rtl/cfg/gw4f/sme_cfg_pkg.sv
../../rtl/common/sme_assert.svh
../../rtl/pkg/sme_pkg.sv
../../rtl/ecc/sme_ecc_pkg.sv
../../rtl/common/sme_ram_pkg.sv
../../rtl/seq/sme_seq_pkg.sv
../../rtl/common/sme_fifo.sv
../../rtl/common/sme_ram_1r1w.sv
../../rtl/common/sme_ram_1r1w_groups.sv
../../rtl/seq/sme_seq_compute.sv
../../rtl/seq/sme_seq_reach.sv
../../rtl/seq/sme_seq_event.sv
../../rtl/seq/sme_seq_answer.sv
../../rtl/seq/sme_seq_update.sv
sme_formal_codec.sv
sme_formal_seqfwd.sv
