# m033 against sme_sad_lookup, run from the repository root
#
# The mutated loop sits in the delay block, which is generated only when SadLatency exceeds the
# eight pipeline stages, and it would write one element past the delay line. The hash and decode
# submodules are the same in both designs, so they are cut as in m017 to keep the prover small.

[gold]
read_slang -D SYNTHESIS -I rtl/common rtl/cfg/gw4/sme_cfg_pkg.sv rtl/pkg/sme_pkg.sv rtl/ecc/sme_ecc_pkg.sv rtl/sad/sme_sad_pkg.sv rtl/ecc/sme_secded_dec.sv rtl/sad/sme_sad_decode.sv rtl/sad/sme_sad_bucket_stage.sv rtl/sad/sme_sad_hash.sv rtl/sad/sme_sad_lookup.sv --top sme_sad_lookup --keep-hierarchy
hierarchy -top sme_sad_lookup
expose -input sme_sad_lookup/c:*u_* %co1 sme_sad_lookup/c:* %d
expose sme_sad_lookup/c:*u_* %ci1 sme_sad_lookup/c:* %d sme_sad_lookup/x:* %d
delete sme_sad_lookup/c:*u_*
hierarchy -top sme_sad_lookup
prep -top sme_sad_lookup
async2sync
check -assert

[gate]
!dv/mutants/proofs/mutate m033 build/mutant-proofs/m033_sme_sad_lookup.sv
read_slang -D SYNTHESIS -I rtl/common rtl/cfg/gw4/sme_cfg_pkg.sv rtl/pkg/sme_pkg.sv rtl/ecc/sme_ecc_pkg.sv rtl/sad/sme_sad_pkg.sv rtl/ecc/sme_secded_dec.sv rtl/sad/sme_sad_decode.sv rtl/sad/sme_sad_bucket_stage.sv rtl/sad/sme_sad_hash.sv build/mutant-proofs/m033_sme_sad_lookup.sv --top sme_sad_lookup --keep-hierarchy
hierarchy -top sme_sad_lookup
expose -input sme_sad_lookup/c:*u_* %co1 sme_sad_lookup/c:* %d
expose sme_sad_lookup/c:*u_* %ci1 sme_sad_lookup/c:* %d sme_sad_lookup/x:* %d
delete sme_sad_lookup/c:*u_*
hierarchy -top sme_sad_lookup
prep -top sme_sad_lookup
async2sync
check -assert

[partition *]
merge *

[strategy sby]
use sby
engine smtbmc
depth 5
