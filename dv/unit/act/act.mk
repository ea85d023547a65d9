# sme_act unit test, in the simulator and in Verilator

ACT_FILES := dv/unit/act/act.f
ACT_VL_DIR := $(BUILD_DIR)/pri/verilator-act

# The testbench compiles to one large C++ file that takes a quarter of an hour, so make ci
# builds it first, beside the top-level builds.
$(ACT_VL_DIR)/Vtb_act: $(call list_sources,$(ACT_FILES)) $(wildcard rtl/*/*.svh) $(COVERAGE_CONFIG)
	$(call vl_build,$(ACT_VL_DIR),$(ACT_FILES),tb_act)

CI_BUILDS += $(ACT_VL_DIR)/Vtb_act

.PHONY: test-act
test-act: $(ACT_VL_DIR)/Vtb_act
	$(call sim_test,act_sim_seed1,$(ACT_FILES),tb_act,1,)
	$(call sim_test,act_sim_seed2,$(ACT_FILES),tb_act,2,)
	$(call vl_test,act_vl_seed1,$(ACT_VL_DIR),tb_act,1,)
	$(call vl_test,act_vl_seed2,$(ACT_VL_DIR),tb_act,2,)

TEST_TARGETS += test-act
