# m058 against bank_slots of sme_ins_pkg, run from the repository root
#
# The mutated loop runs one step past the last bank slot. That step writes one bit past the
# vector, which has no effect, so every user of the function sees the same result. The proof
# compares the function itself, through a wrapper that only calls it.

[gold]
read_slang -D SYNTHESIS -I rtl/common rtl/cfg/gw4/sme_cfg_pkg.sv rtl/pkg/sme_pkg.sv rtl/ins/sme_ins_pkg.sv dv/mutants/proofs/m058_bank_slots.sv --top m058_bank_slots
prep -top m058_bank_slots

[gate]
!dv/mutants/proofs/mutate m058 build/mutant-proofs/m058_sme_ins_pkg.sv
read_slang -D SYNTHESIS -Wno-error=index-oob -I rtl/common rtl/cfg/gw4/sme_cfg_pkg.sv rtl/pkg/sme_pkg.sv build/mutant-proofs/m058_sme_ins_pkg.sv dv/mutants/proofs/m058_bank_slots.sv --top m058_bank_slots
prep -top m058_bank_slots

[partition *]
merge *

[strategy sby]
use sby
engine smtbmc
depth 2
