# Unit tests of the error log and the event merge, in the simulator and in Verilator

ECC_FILES := dv/unit/ecc/ecc.f
ECC_VL_DIR := $(BUILD_DIR)/ecc/verilator

TEST_TARGETS += test-ecc

.PHONY: test-ecc
test-ecc:
	$(call sim_test,ecc_sim_seed1,$(ECC_FILES),tb_ecc,1,+seed=1)
	$(call sim_test,ecc_sim_seed2,$(ECC_FILES),tb_ecc,2,+seed=2)
	$(call vl_build,$(ECC_VL_DIR),$(ECC_FILES),tb_ecc)
	$(call vl_test,ecc_vl_seed1,$(ECC_VL_DIR),tb_ecc,1,+seed=1)
