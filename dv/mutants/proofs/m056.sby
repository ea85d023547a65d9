# m056 against sme_ins_tree, run from the repository root after writing the mutant:
#   dv/mutants/proofs/mutate m056 build/mutant-proofs/m056_sme_ins_tree.sv
#   sby -f -d build/mutant-proofs/m056 dv/mutants/proofs/m056.sby
#
# The mutant writes the next free node (index count_q) in every cycle without a clear, not only
# on a push. A push writes that node with the same data in both designs, and no other node is
# written, so count_o, on_tree_o and every node below the count stay equal. The nodes differ
# only at and past the count, so the read outputs are equal whenever read_index_i is below
# count_o, which is what the miter asserts. It also asserts node equality below the count for
# every node, so that one step of induction closes the proof.
#
# We assume that the tree is never pushed when full. sme_ins_place pushes only while tree_full
# is low, and the tree asserts it as NoPushWhenFull.
#
# The induction step did not finish within ten minutes with bitwuzla, nor within eight with
# yices, so this proof is still undecided and settles nothing yet.
#
# This proof covers the tree alone. The mutant is equal at the ports of sme_ins_place only if
# sme_ins_place never takes a read output for an index at or past the count. That was found by
# reading sme_ins_place (a load of the read slot in other states is replaced by the move read's
# own read before its response), and it is neither proved nor asserted.

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
!sed 's/^module sme_ins_tree$/module m056_mutant_tree/' m056_sme_ins_tree.sv > m056_mutant_tree.sv
read_slang -D SYNTHESIS -D FORMAL sme_cfg_pkg.sv sme_pkg.sv sme_ins_pkg.sv sme_ins_tree.sv m056_mutant_tree.sv m056_tree_miter.sv --top m056_tree_miter
prep -flatten -top m056_tree_miter

[files]
rtl/cfg/gw4/sme_cfg_pkg.sv
rtl/common/sme_assert.svh
rtl/pkg/sme_pkg.sv
rtl/ins/sme_ins_pkg.sv
rtl/ins/sme_ins_tree.sv
build/mutant-proofs/m056_sme_ins_tree.sv
dv/mutants/proofs/m056_tree_miter.sv
