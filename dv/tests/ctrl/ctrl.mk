# Control-path tests of sme_top, each in the simulator and in Verilator

CTRL_FILES := dv/tests/ctrl/ctrl.f
CTRL_VL_DIR := $(BUILD_DIR)/ctrl/verilator
CTRL_SOURCES := $(wildcard rtl/*.f rtl/*/*.sv rtl/*/*.svh rtl/cfg/gw4/*.sv dv/bfm/sme_axil_host.sv \
  dv/tb/tb_ctrl.sv dv/tests/ctrl/*)

CTRL_DIRECTED := \
  reg_reset reg_access reg_strobe reg_unmapped id_config \
  nop_order cmdq_overflow evq_order evq_full evq_empty evq_pop_empty irq \
  bad_opcode not_built check_policy_add check_policy_modify check_tuple_set \
  check_slot_clear batch_failed reset_traffic axi_first_cycle init_commands push_capture \
  ready_init

# test.seed
CTRL_RUNS := $(addsuffix .1,$(CTRL_DIRECTED)) reset_traffic.2 reset_traffic.3 \
  random.1 random.2 random.3 random.4 random.5

CTRL_SIM_TARGETS := $(addprefix test-ctrl-sim-,$(CTRL_RUNS))
CTRL_VL_TARGETS := $(addprefix test-ctrl-vl-,$(CTRL_RUNS))

.PHONY: test-ctrl test-ctrl-sim test-ctrl-vl $(CTRL_SIM_TARGETS) $(CTRL_VL_TARGETS)

test-ctrl: test-ctrl-sim test-ctrl-vl
test-ctrl-sim: $(CTRL_SIM_TARGETS)
test-ctrl-vl: $(CTRL_VL_TARGETS)

ctrl_test = $(basename $(1))
ctrl_seed = $(patsubst .%,%,$(suffix $(1)))

$(CTRL_SIM_TARGETS): test-ctrl-sim-%:
	$(call sim_test,ctrl_$*_sim,$(CTRL_FILES),tb_ctrl,$(call ctrl_seed,$*),+test=$(call ctrl_test,$*) +seed=$(call ctrl_seed,$*))

$(CTRL_VL_DIR)/Vtb_ctrl: $(CTRL_SOURCES)
	$(call vl_build,$(CTRL_VL_DIR),$(CTRL_FILES),tb_ctrl)

$(CTRL_VL_TARGETS): test-ctrl-vl-%: $(CTRL_VL_DIR)/Vtb_ctrl
	$(call vl_test,ctrl_$*_vl,$(CTRL_VL_DIR),tb_ctrl,$(call ctrl_seed,$*),+test=$(call ctrl_test,$*) +seed=$(call ctrl_seed,$*))

TEST_TARGETS += test-ctrl
