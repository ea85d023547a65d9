# sme_csr unit test, in the simulator and in Verilator; the quarter-size build reaches BAD_ID

CSR_FILES := dv/unit/csr/csr.f
CSR_FILES_GW4Q := dv/unit/csr/csr_gw4q.f
CSR_VL_DIR := $(BUILD_DIR)/csr/verilator

# Its Verilator runs take seconds, so it compiles unoptimized (test plan, CI time).
test-csr: VERILATOR_TB_FLAGS += -CFLAGS -O0

CSR_SIM_CELLS := test-csr-sim-1 test-csr-sim-gw4q test-csr-sim-2
MUTANT_CELLS_test-csr := $(CSR_SIM_CELLS)

.PHONY: test-csr $(CSR_SIM_CELLS)
test-csr-sim-1 test-csr-sim-2: test-csr-sim-%:
	$(call sim_test,csr_sim_seed$*,$(CSR_FILES),tb_csr,$*,+seed=$*)

test-csr-sim-gw4q:
	$(call sim_test,csr_sim_gw4q_seed3,$(CSR_FILES_GW4Q),tb_csr,3,+seed=3)

test-csr: test-csr-sim-1 test-csr-sim-gw4q
	$(call vl_build,$(CSR_VL_DIR),$(CSR_FILES),tb_csr)
	$(call vl_test,csr_vl_seed1,$(CSR_VL_DIR),tb_csr,1,+seed=1)
	$(call vl_test,csr_vl_seed2,$(CSR_VL_DIR),tb_csr,2,+seed=2)

TEST_TARGETS += test-csr
