# sme_ins unit test, in the simulator and in Verilator

INS_FILES := dv/unit/ins/ins.f
INS_VL_DIR := $(BUILD_DIR)/ins/verilator

.PHONY: test-ins
test-ins:
	$(call sim_test,ins_sim_seed1,$(INS_FILES),tb_ins,1,)
	$(call sim_test,ins_sim_seed2,$(INS_FILES),tb_ins,2,)
	$(call vl_build,$(INS_VL_DIR),$(INS_FILES),tb_ins)
	$(call vl_test,ins_vl_seed1,$(INS_VL_DIR),tb_ins,1,)
	$(call vl_test,ins_vl_seed2,$(INS_VL_DIR),tb_ins,2,)

TEST_TARGETS += test-ins
