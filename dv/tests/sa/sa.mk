# SA tests of sme_top, run by the rules of dv/tests/top/top.mk

SA_DIRECTED := \
  sa_commands sa_verdicts sa_outbound sa_modify_limits sa_esn_wrap sa_alloc_full_rate sa_reorder sa_rekey \
  sa_events sa_first_cycle sa_pipe_ob sa_pipe_ib sa_pipe_life sa_throughput \
  model_forward_gap model_reset_stale_commit model_dropped_expiry sa_dual_stack sa_keys \
  sa_event_bound sa_event_queueing sa_event_dropped sa_inbound_stall
SA_DIRECTED += sa_result_stall sa_commit_stall

# test.seed
SA_RUNS := $(addsuffix .1,$(SA_DIRECTED)) sa_reset_traffic.1 sa_reset_traffic.2 \
  sa_reset_traffic.3 sa_random.1 sa_random.2 sa_random.3 sa_keys.2

TOP_RUNS += $(SA_RUNS)
TOP46_RUNS += $(SA_RUNS)

# Operations on one SA close together. sa_last_row reads an SA key and sa_protect_latency
# measures the result latency, so only they run on gw46 as well.
SA_PAIR_RUNS := sa_protect_latency.1 sa_limit_consecutive.1 sa_last_row.1 sa_pair_distance.1 sa_check_after_commit.1
TOP_RUNS += $(SA_PAIR_RUNS)
TOP46_RUNS += sa_last_row.1 sa_protect_latency.1

# The simulator runs these too in make test, for the properties Verilator does not evaluate
TOP_SIM_RUNS += sa_random.1 sa_reorder.1 sa_reset_traffic.1
TOP46_SIM_RUNS += sa_random.1 sa_dual_stack.1

.PHONY: test-sa-sim test-sa-vl test-sa46-sim test-sa46-vl test-sa-measure test-sa46-measure
test-sa-sim: $(addprefix test-top-sim-,$(SA_RUNS))
test-sa-vl: $(addprefix test-top-vl-,$(SA_RUNS))
test-sa46-sim: $(addprefix test-top46-sim-,$(SA_RUNS))
test-sa46-vl: $(addprefix test-top46-vl-,$(SA_RUNS))

# SA channel and classifier acceptance under commits, allocations and scrubbing
test-sa-measure: test-top-sim-sa_throughput.1
	@grep '^FIGURE' $(LOG_DIR)/sa_throughput.1_sim.log
	@grep -q '^PASS sa_throughput' $(LOG_DIR)/sa_throughput.1_sim.log
	@! grep -q '^FAIL ' $(LOG_DIR)/sa_throughput.1_sim.log

test-sa46-measure: test-top46-sim-sa_throughput.1
	@grep '^FIGURE' $(LOG_DIR)/sa_throughput.1_gw46_sim.log
	@grep -q '^PASS sa_throughput' $(LOG_DIR)/sa_throughput.1_gw46_sim.log
	@! grep -q '^FAIL ' $(LOG_DIR)/sa_throughput.1_gw46_sim.log
