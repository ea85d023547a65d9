# m005 against sme_csr_regs, run from the repository root
#
# The mutated generate loop drives one element past write_arg. slang rejects that by default,
# so the gate reads it as a warning, the way the simulator builds it.

[gold]
read_slang -D SYNTHESIS -I rtl/common rtl/cfg/gw4/sme_cfg_pkg.sv rtl/pkg/sme_pkg.sv rtl/csr/sme_csr_regs.sv --top sme_csr_regs
prep -top sme_csr_regs
async2sync

[gate]
!dv/mutants/proofs/mutate m005 build/mutant-proofs/m005_sme_csr_regs.sv
read_slang -D SYNTHESIS -Wno-error=index-oob -I rtl/common rtl/cfg/gw4/sme_cfg_pkg.sv rtl/pkg/sme_pkg.sv build/mutant-proofs/m005_sme_csr_regs.sv --top sme_csr_regs
prep -top sme_csr_regs
async2sync

[partition *]
merge *

[strategy sby]
use sby
engine smtbmc
depth 5
