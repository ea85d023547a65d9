# Control-path tests of sme_top, run by the rules of dv/tests/top/top.mk

CTRL_DIRECTED := \
  reg_reset reg_access reg_strobe reg_unmapped id_config \
  nop_order cmdq_overflow evq_order evq_full evq_empty evq_pop_empty evq_event_stream irq \
  bad_opcode not_built check_policy_add check_policy_modify check_tuple_set \
  check_slot_clear batch_failed reset_traffic axi_first_cycle init_commands push_capture \
  ready_init init_ready_cycle init_reset_traffic

# test.seed
CTRL_RUNS := $(addsuffix .1,$(CTRL_DIRECTED)) reset_traffic.2 reset_traffic.3 \
  init_reset_traffic.2 init_reset_traffic.3 \
  random.1 random.2 random.3 random.4 random.5

# The control tests are short, so their watchdog fires earlier.
$(foreach test,$(CTRL_DIRECTED) random,$(eval TOP_ARGS_$(test) := +max_cycles=2000000))

# reg_strobe and reg_unmapped run on gw4 only: they check the register file and its AXI
# port, which take no build parameter (the ID and CONFIG values, the only difference, are
# checked on both builds by reg_reset, reg_access and id_config).
CTRL_GW4_ONLY := reg_strobe.1 reg_unmapped.1

TOP_RUNS += $(CTRL_RUNS)
TOP46_RUNS += $(filter-out $(CTRL_GW4_ONLY),$(CTRL_RUNS))

# The simulator runs these too in make test, for the properties Verilator does not evaluate
TOP_SIM_RUNS += reg_reset.1 reset_traffic.1 random.1 init_ready_cycle.1 init_reset_traffic.1
TOP46_SIM_RUNS += reg_reset.1 random.1 init_ready_cycle.1 init_reset_traffic.1

.PHONY: test-ctrl-sim test-ctrl-vl test-ctrl46-sim test-ctrl46-vl
test-ctrl-sim: $(addprefix test-top-sim-,$(CTRL_RUNS))
test-ctrl-vl: $(addprefix test-top-vl-,$(CTRL_RUNS))
test-ctrl46-sim: $(addprefix test-top46-sim-,$(CTRL_RUNS))
test-ctrl46-vl: $(addprefix test-top46-vl-,$(CTRL_RUNS))
