# Classifier tests of sme_top, each in the simulator and in Verilator with a fixed seed

CLS_FILES := dv/tests/cls/cls.f
CLS_VL_DIR := $(BUILD_DIR)/cls/verilator
CLS_SEED := 1
CLS_SOURCES := $(wildcard rtl/*.f rtl/*/*.sv rtl/*/*.svh rtl/cfg/gw4/*.sv dv/model/sme_ref_pkg.sv \
  dv/bfm/*.sv dv/tb/tb_cls.sv dv/tests/cls/*)

CLS_TESTS := \
  cls_port_ranges \
  cls_addr_range \
  cls_cross_product \
  cls_equal_priority \
  cls_apart \
  cls_ib_rules \
  cls_batch_failed \
  cls_empty_commit \
  cls_tuple_set \
  cls_counters \
  cls_random \
  cls_random_wildcard \
  cls_churn \
  cls_reset_traffic \
  cls_throughput \
  cls_latency \
  cls_stall \
  cls_fill

# The gw4 top runs about ten times slower in Verilator than in the simulator, so the
# Verilator fill stops at half the bank entries to stay within the run time limit.
# The fill figures come from the simulator run.
CLS_VL_ARGS_cls_fill := +fill_stop=50

CLS_SIM_TARGETS := $(addprefix test-cls-sim-,$(CLS_TESTS))
CLS_VL_TARGETS := $(addprefix test-cls-vl-,$(CLS_TESTS))

.PHONY: test-cls test-cls-sim test-cls-vl $(CLS_SIM_TARGETS) $(CLS_VL_TARGETS)

test-cls: test-cls-sim test-cls-vl
test-cls-sim: $(CLS_SIM_TARGETS)
test-cls-vl: $(CLS_VL_TARGETS)

$(CLS_SIM_TARGETS): test-cls-sim-%:
	$(call sim_test,$*_sim,$(CLS_FILES),tb_cls,$(CLS_SEED),+test=$* +seed=$(CLS_SEED))

$(CLS_VL_DIR)/Vtb_cls: $(CLS_SOURCES)
	$(call vl_build,$(CLS_VL_DIR),$(CLS_FILES),tb_cls)

$(CLS_VL_TARGETS): test-cls-vl-%: $(CLS_VL_DIR)/Vtb_cls
	$(call vl_test,$*_vl,$(CLS_VL_DIR),tb_cls,$(CLS_SEED),+test=$* +seed=$(CLS_SEED) $(CLS_VL_ARGS_$*))

TEST_TARGETS += test-cls

include dv/model/model.mk
