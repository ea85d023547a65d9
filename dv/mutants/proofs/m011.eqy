# m011 against sme_csr_regs, run from the repository root

[gold]
read_slang -D SYNTHESIS -I rtl/common rtl/cfg/gw4/sme_cfg_pkg.sv rtl/pkg/sme_pkg.sv rtl/csr/sme_csr_regs.sv --top sme_csr_regs
prep -top sme_csr_regs
async2sync

[gate]
!dv/mutants/proofs/mutate m011 build/mutant-proofs/m011_sme_csr_regs.sv
read_slang -D SYNTHESIS -I rtl/common rtl/cfg/gw4/sme_cfg_pkg.sv rtl/pkg/sme_pkg.sv build/mutant-proofs/m011_sme_csr_regs.sv --top sme_csr_regs
prep -top sme_csr_regs
async2sync

[partition *]
merge *

[strategy sby]
use sby
engine smtbmc
depth 5
