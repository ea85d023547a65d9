# Unit tests of the error log and the event merge, in the simulator and in Verilator

ECC_FILES := dv/unit/ecc/ecc.f
ECC_VL_DIR := $(BUILD_DIR)/ecc/verilator

# Its Verilator runs take seconds, so it compiles unoptimized (test plan, CI time).
test-ecc: VERILATOR_TB_FLAGS += -CFLAGS -O0

TEST_TARGETS += test-ecc

ECC_SIM_CELLS := $(addprefix test-ecc-sim-,1 2)
MUTANT_CELLS_test-ecc := $(ECC_SIM_CELLS)

.PHONY: test-ecc $(ECC_SIM_CELLS)
$(ECC_SIM_CELLS): test-ecc-sim-%:
	$(call sim_test,ecc_sim_seed$*,$(ECC_FILES),tb_ecc,$*,+seed=$*)

test-ecc: test-ecc-sim-1
	$(call vl_build,$(ECC_VL_DIR),$(ECC_FILES),tb_ecc)
	$(call vl_test,ecc_vl_seed1,$(ECC_VL_DIR),tb_ecc,1,+seed=1)
	$(call vl_test,ecc_vl_seed2,$(ECC_VL_DIR),tb_ecc,2,+seed=2)
