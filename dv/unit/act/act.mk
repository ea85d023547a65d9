# sme_act unit test, in the simulator and in Verilator

ACT_FILES := dv/unit/act/act.f
ACT_VL_DIR := $(BUILD_DIR)/pri/verilator-act

.PHONY: test-act
test-act:
	$(call sim_test,act_sim_seed1,$(ACT_FILES),tb_act,1,)
	$(call sim_test,act_sim_seed2,$(ACT_FILES),tb_act,2,)
	$(call vl_build,$(ACT_VL_DIR),$(ACT_FILES),tb_act)
	$(call vl_test,act_vl_seed1,$(ACT_VL_DIR),tb_act,1,)
	$(call vl_test,act_vl_seed2,$(ACT_VL_DIR),tb_act,2,)

TEST_TARGETS += test-act
