# m034 against sme_sad_merge, run from the repository root
#
# The mutated generate loop adds a slot past the last one. Its part select lies wholly above
# code_o, so it drives nothing. slang rejects the out-of-range selects by default, so the gate
# reads them as warnings, the way the simulator builds them.

[gold]
read_slang -D SYNTHESIS -I rtl/common rtl/cfg/gw4/sme_cfg_pkg.sv rtl/pkg/sme_pkg.sv rtl/ecc/sme_ecc_pkg.sv rtl/sad/sme_sad_pkg.sv rtl/ecc/sme_secded_enc.sv rtl/sad/sme_sad_merge.sv --top sme_sad_merge
prep -top sme_sad_merge

[gate]
!dv/mutants/proofs/mutate m034 build/mutant-proofs/m034_sme_sad_merge.sv
read_slang -D SYNTHESIS -Wno-error=index-oob -Wno-error=range-oob -I rtl/common rtl/cfg/gw4/sme_cfg_pkg.sv rtl/pkg/sme_pkg.sv rtl/ecc/sme_ecc_pkg.sv rtl/sad/sme_sad_pkg.sv rtl/ecc/sme_secded_enc.sv build/mutant-proofs/m034_sme_sad_merge.sv --top sme_sad_merge
prep -top sme_sad_merge

[partition *]
merge *

[strategy sby]
use sby
engine smtbmc
depth 1
