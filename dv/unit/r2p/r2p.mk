# Unit test of sme_r2p on the gw4 and gw46 widths, in the simulator and in Verilator

R2P_FILES := dv/unit/r2p/r2p.f
R2P46_FILES := dv/unit/r2p/r2p46.f
R2P_SEED := 1

# Its Verilator runs take seconds, so it compiles unoptimized (test plan, CI time).
test-r2p: VERILATOR_TB_FLAGS += -CFLAGS -O0

TEST_TARGETS += test-r2p

.PHONY: test-r2p
test-r2p:
	$(call sim_test,r2p_sim,$(R2P_FILES),tb_r2p,$(R2P_SEED),+seed=$(R2P_SEED))
	$(call sim_test,r2p46_sim,$(R2P46_FILES),tb_r2p,$(R2P_SEED),+seed=$(R2P_SEED))
	$(call vl_build,$(BUILD_DIR)/r2p/vl,$(R2P_FILES),tb_r2p)
	$(call vl_test,r2p_vl,$(BUILD_DIR)/r2p/vl,tb_r2p,$(R2P_SEED),+seed=$(R2P_SEED))
	$(call vl_build,$(BUILD_DIR)/r2p/vl46,$(R2P46_FILES),tb_r2p)
	$(call vl_test,r2p46_vl,$(BUILD_DIR)/r2p/vl46,tb_r2p,$(R2P_SEED),+seed=$(R2P_SEED))
