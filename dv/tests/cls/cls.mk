# Classifier tests of sme_top, run by the rules of dv/tests/top/top.mk on seed 1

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
  cls_latency_maint \
  cls_stall \
  cls_result_stall \
  cls_tuple_order \
  cls_cross_product_tuples \
  model_path_revisit \
  cls_renumber \
  cls_stash_priority \
  cls_stash_epoch \
  cls_stash_slots \
  cls_stash_fields

# The fill families, each run to its end with a check of the fill target. make test runs one
# fill per build, the range-heavy family on gw4 and the random IPv6 family on gw46, and make
# fill-seeds runs every family on seeds 1 to 3 of both builds.
FILL_FAMILIES := cls_fill cls_fill_host cls_fill_subnet cls_fill_range

CLS_RUNS := $(addsuffix .1,$(CLS_TESTS))

# A fill takes 1 to 6.5 million cycles, up to about half an hour, so the fills start first
# and get a longer run time limit.
test-top-vl-cls_fill% test-top46-vl-cls_fill%: RUN_TIMEOUT := 5400

# The Verilator run of cls_renumber fills the table to 40 % before the renumbering, to keep
# make test short, and the 80 % run is the simulator's.
TOP_VL_ARGS_cls_renumber := +renumber_fill=40

# The fills run on past the first refusal up to 85 %, which takes longer than the
# default watchdog allows. Near full, one POLICY_ADD may take up to the bound that the
# design notes give for a 256-entry add (about 9.4 million cycles), so the command
# timeout sits above it.
FILL_ARGS := +max_cycles=40000000 +command_timeout=12200000
TOP_ARGS_cls_fill := $(FILL_ARGS)
TOP_ARGS_cls_fill_host := $(FILL_ARGS)
TOP_ARGS_cls_fill_subnet := $(FILL_ARGS)
TOP_ARGS_cls_fill_range := $(FILL_ARGS)

TOP_RUNS += $(CLS_RUNS) cls_fill_range.1

# gw46 runs every classifier test, and the IPv6 tests on top, which a single-stack
# build refuses.
CLS_V6_TESTS := \
  cls_v6_ranges \
  cls_v6_apart \
  cls_v6_long_prefix

CLS46_RUNS := $(CLS_RUNS) $(addsuffix .1,$(CLS_V6_TESTS)) cls_fill_v6.1
TOP_ARGS_cls_fill_v6 := $(FILL_ARGS)

TOP46_RUNS += $(CLS46_RUNS)

# The simulator runs these too in make test, for the properties Verilator does not evaluate
TOP_SIM_RUNS += cls_random.1 cls_churn.1 cls_reset_traffic.1 cls_stash_priority.1 cls_stash_epoch.1 cls_stash_slots.1 \
  cls_stash_fields.1
TOP46_SIM_RUNS += cls_random.1 cls_v6_ranges.1

.PHONY: test-cls-sim test-cls-vl test-cls46-sim test-cls46-vl
test-cls-sim: $(addprefix test-top-sim-,$(CLS_RUNS))
test-cls-vl: $(addprefix test-top-vl-,$(CLS_RUNS))
test-cls46-sim: $(addprefix test-top46-sim-,$(CLS46_RUNS))
test-cls46-vl: $(addprefix test-top46-vl-,$(CLS46_RUNS))

# Fill figures of every rule-set family on seeds 1 to 3 of both builds, in Verilator. Each run
# takes 3 to 10 minutes of CPU, so this target stays out of make ci. The recipe prints each
# run's verdict and FIGURE lines, and fails when a run has no PASS line or a FAIL line.
FILL_SEED_RUNS := $(foreach test,$(FILL_FAMILIES),$(addprefix $(test).,1 2 3))
FILL46_SEED_RUNS := $(FILL_SEED_RUNS) cls_fill_v6.1 cls_fill_v6.2 cls_fill_v6.3
FILL_SEED_LOGS := $(FILL_SEED_RUNS:%=$(LOG_DIR)/%_vl.log) \
  $(FILL46_SEED_RUNS:%=$(LOG_DIR)/%_gw46_vl.log)

.PHONY: fill-seeds
fill-seeds: $(addprefix test-top-vl-,$(FILL_SEED_RUNS)) \
  $(addprefix test-top46-vl-,$(FILL46_SEED_RUNS))
	@status=0; for log in $(FILL_SEED_LOGS); do \
	  echo "== $$(basename $$log .log)"; \
	  grep -E '^(PASS|FAIL|FIGURE) ' $$log || echo "FAIL: no verdict"; \
	  if ! grep -q '^PASS ' $$log || grep -q '^FAIL ' $$log; then status=1; fi; \
	done; exit $$status
