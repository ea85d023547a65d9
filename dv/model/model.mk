# Reference model self-test

ifndef REF_MK_INCLUDED
REF_MK_INCLUDED := 1

REF_FILES := dv/model/ref.f

# The self-test holds no RTL, so it runs in the simulator only. Its Verilator build needs
# about 3 GB per compiler and ran the CI machine out of memory beside the top-level build.
.PHONY: test-ref
test-ref:
	$(call sim_test,ref_selftest_sim,$(REF_FILES),tb_ref_selftest,1,)

TEST_TARGETS += test-ref
endif
