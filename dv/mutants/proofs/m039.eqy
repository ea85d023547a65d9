# m039 against sme_ecc_log with the top's five sources, run from the repository root
#
# The mutated generate loop adds an entry past the last one. Its assignment to base_used lies
# wholly above the vector, so it drives nothing. slang rejects the out-of-range select by
# default, so the gate reads it as a warning, the way the simulator builds it.
#
# Partitions are left to eqy's name matching, because one merged partition of the 16 entries and
# five sources was still unproved after 9 minutes.

[gold]
read_slang -D SYNTHESIS -G NumSources=5 -G Entries=16 -I rtl/common rtl/cfg/gw4/sme_cfg_pkg.sv rtl/pkg/sme_pkg.sv rtl/ecc/sme_ecc_log.sv --top sme_ecc_log
prep -top sme_ecc_log
async2sync

[gate]
!dv/mutants/proofs/mutate m039 build/mutant-proofs/m039_sme_ecc_log.sv
read_slang -D SYNTHESIS -G NumSources=5 -G Entries=16 -Wno-error=index-oob -Wno-error=range-oob -I rtl/common rtl/cfg/gw4/sme_cfg_pkg.sv rtl/pkg/sme_pkg.sv build/mutant-proofs/m039_sme_ecc_log.sv --top sme_ecc_log
prep -top sme_ecc_log
async2sync

[strategy sby]
use sby
engine smtbmc
depth 1
