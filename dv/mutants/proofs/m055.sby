# m055 against sme_ins_choose, run from the repository root:
#
#   dv/mutants/proofs/mutate m055 build/mutant-proofs/m055_sme_ins_choose.sv
#   sby -f dv/mutants/proofs/m055.sby -d build/mutant-proofs/m055
#
# The mutated free slot search starts at rank NumTuples + 1, so its first two steps read past
# the end of order_i. Such a step sets choice_found_o and its tuple only when that tuple has a
# free slot. With every tuple in the order, the same tuple also sits at a real rank whose step
# runs later, so the search still ends on the lowest-ranked tuple with a free slot and every
# output is the same. sme_ins_order checks its order_o in the simulation assertion
# OrderIsPermutation, and the miter assumes the same of order_i. No proof of make formal covers
# that assertion.
#
# The simulator reads the two ranks as X and never takes their branch. Here each of them is
# read as one tuple, the same in the test and in the choice of its step, as a synthesis that
# ties the read to a constant would build it. To cover every tuple they could name, the copy's
# order port is widened by two ranks and fed from free inputs, and the module is renamed so that
# both designs sit under one top.
#
# The prover's own reading of the out-of-range select is weaker, with free bits in each use of
# it. The test of an extra step can then hold with no free slot at all, and choice_found_o
# differs even for an order that holds every tuple. This proof rests on the tuple reading.
#
# The module is combinational, so one step of bmc checks every input and is a complete proof.

[options]
mode bmc
depth 1

[engines]
smtbmc yices

[script]
!sed -e 's/^module sme_ins_choose$/module m055_sme_ins_choose/' -e '/ order_i,$/s/tuple_order_t/logic [NumTuples+1:0][TupleWidth-1:0]/' m055_sme_ins_choose.sv > m055_mutant.sv && grep -q '^module m055_sme_ins_choose$' m055_mutant.sv && grep -q 'NumTuples+1:0.* order_i,$' m055_mutant.sv
read_slang -D SYNTHESIS -D FORMAL sme_cfg_pkg.sv sme_pkg.sv sme_ins_pkg.sv sme_ins_choose.sv m055_mutant.sv m055_choose_miter.sv --top m055_choose_miter
prep -flatten -top m055_choose_miter

[files]
rtl/cfg/gw4/sme_cfg_pkg.sv
rtl/pkg/sme_pkg.sv
rtl/ins/sme_ins_pkg.sv
rtl/ins/sme_ins_choose.sv
build/mutant-proofs/m055_sme_ins_choose.sv
dv/mutants/proofs/m055_choose_miter.sv
