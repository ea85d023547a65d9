# sme_pri unit test, in the simulator and in Verilator

PRI_FILES := dv/unit/pri/pri.f
PRI_VL_DIR := $(BUILD_DIR)/pri/verilator-pri

# Its Verilator runs take seconds, so it compiles unoptimized (test plan, CI time).
test-pri: VERILATOR_TB_FLAGS += -CFLAGS -O0

PRI_SIM_CELLS := $(addprefix test-pri-sim-,1 2)
MUTANT_CELLS_test-pri := $(PRI_SIM_CELLS)

.PHONY: test-pri $(PRI_SIM_CELLS)
$(PRI_SIM_CELLS): test-pri-sim-%:
	$(call sim_test,pri_sim_seed$*,$(PRI_FILES),tb_pri,$*,)

test-pri: test-pri-sim-1
	$(call vl_build,$(PRI_VL_DIR),$(PRI_FILES),tb_pri)
	$(call vl_test,pri_vl_seed1,$(PRI_VL_DIR),tb_pri,1,)
	$(call vl_test,pri_vl_seed2,$(PRI_VL_DIR),tb_pri,2,)

TEST_TARGETS += test-pri
