# Reference model self-test, in the simulator and in Verilator

ifndef REF_MK_INCLUDED
REF_MK_INCLUDED := 1

REF_FILES := dv/model/ref.f
REF_VL_DIR := $(BUILD_DIR)/cls/verilator-ref

# The model's functions make large C++ units, which take many minutes to optimize, while the
# self-test itself runs in seconds.
.PHONY: test-ref
test-ref: VERILATOR_TB_FLAGS += -CFLAGS -O0
test-ref:
	$(call sim_test,ref_selftest_sim,$(REF_FILES),tb_ref_selftest,1,)
	$(call vl_build,$(REF_VL_DIR),$(REF_FILES),tb_ref_selftest)
	$(call vl_test,ref_selftest_vl,$(REF_VL_DIR),tb_ref_selftest,1,)

TEST_TARGETS += test-ref
endif
