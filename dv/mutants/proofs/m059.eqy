# m059 against sme_ins_order, run from the repository root
#
# The mutant clears the next tuple's rank instead of its own, which leaves the rank of tuple 0
# without a start value. Each rank is still cleared by the step before it, and the rank of tuple
# 0 only ever adds index 0 into order_d, which changes no bit, so the order is the same.

[gold]
read_slang -D SYNTHESIS -I rtl/common rtl/cfg/gw4/sme_cfg_pkg.sv rtl/pkg/sme_pkg.sv rtl/ins/sme_ins_pkg.sv rtl/ins/sme_ins_order.sv --top sme_ins_order
prep -top sme_ins_order
async2sync

[gate]
!dv/mutants/proofs/mutate m059 build/mutant-proofs/m059_sme_ins_order.sv
read_slang -D SYNTHESIS -Wno-error=index-oob -I rtl/common rtl/cfg/gw4/sme_cfg_pkg.sv rtl/pkg/sme_pkg.sv rtl/ins/sme_ins_pkg.sv build/mutant-proofs/m059_sme_ins_order.sv --top sme_ins_order
prep -top sme_ins_order
async2sync

[partition *]
merge *

[strategy sby]
use sby
engine smtbmc
depth 5
