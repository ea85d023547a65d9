# sme_tss unit test, in the simulator and in Verilator

TSS_FILES := dv/unit/tss/tss.f
TSS_VL_DIR := $(BUILD_DIR)/tss/verilator

# The unit elaborates 128 SECDED decoders and 64 encoders, whose C++ takes many minutes to
# compile with optimization, so this build compiles unoptimized.
test-tss: VERILATOR_TB_FLAGS += -CFLAGS -O0

.PHONY: test-tss
test-tss:
	$(call sim_test,tss_sim_seed1,$(TSS_FILES),tb_tss,1,+seed=1)
	$(call sim_test,tss_sim_seed2,$(TSS_FILES),tb_tss,2,+seed=2)
	$(call vl_build,$(TSS_VL_DIR),$(TSS_FILES),tb_tss)
	$(call vl_test,tss_vl_seed1,$(TSS_VL_DIR),tb_tss,1,+seed=1)

TEST_TARGETS += test-tss
