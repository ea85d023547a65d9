# Top-level tests: one testbench, one file list per build, and one Verilator build of each.
# An area's fragment appends its runs to TOP_RUNS (gw4) and TOP46_RUNS (gw46) as TEST.SEED,
# and may set TOP_ARGS_TEST (plusargs of every run of TEST), TOP46_ARGS_TEST (gw46 runs
# only) and TOP_VL_ARGS_TEST (Verilator runs only). Every run goes through Verilator in
# make test. The simulator runs the entries of TOP_SIM_RUNS and TOP46_SIM_RUNS, because
# it checks the sequence operators that Verilator accepts but does not evaluate.

TOP_FILES := dv/tests/top/top.f
TOP46_FILES := dv/tests/top/top46.f
TOP_VL_DIR := $(BUILD_DIR)/top/vl_gw4
TOP46_VL_DIR := $(BUILD_DIR)/top/vl_gw46

# The Verilator builds depend on every file that their file lists name, through nested
# -f lists, so that make refuses to start one while a file is missing instead of building
# from what a wildcard happens to find. Headers are found by directory.
top_lists = $(1) $(foreach list,$(shell sed -n 's/^-f *//p' $(1) 2>/dev/null),$(call top_lists,$(list)))
top_sources = $(call top_lists,$(1)) $(shell sed -n '/^[^-+/ ]/p' $(call top_lists,$(1)) 2>/dev/null) \
  $(wildcard rtl/*/*.svh dv/tb/*.svh dv/tests/*/*.svh) $(COVERAGE_CONFIG)
TOP_SOURCES := $(call top_sources,$(TOP_FILES))
TOP46_SOURCES := $(call top_sources,$(TOP46_FILES))

top_test = $(basename $(1))
top_seed = $(patsubst .%,%,$(suffix $(1)))
top_args = +test=$(call top_test,$(1)) +seed=$(call top_seed,$(1)) $(TOP_ARGS_$(call top_test,$(1)))

# The run lists are complete only once every fragment is read, so the group targets
# expand them in the second phase.
.SECONDEXPANSION:

.PHONY: test-top test-top-sim test-top-vl test-top46 test-top46-sim test-top46-vl
test-top: test-top-vl test-top46-vl $$(addprefix test-top-sim-,$$(TOP_SIM_RUNS)) \
  $$(addprefix test-top46-sim-,$$(TOP46_SIM_RUNS))
# The runs of TOP_LONG_RUNS go first, so that make -j starts them early.
top_order = $(filter $(TOP_LONG_RUNS),$(1)) $(filter-out $(TOP_LONG_RUNS),$(1))
test-top-vl: $$(addprefix test-top-vl-,$$(call top_order,$$(TOP_RUNS)))
test-top46-vl: $$(addprefix test-top46-vl-,$$(call top_order,$$(TOP46_RUNS)))
test-top-sim: $$(addprefix test-top-sim-,$$(TOP_RUNS))
test-top46-sim: $$(addprefix test-top46-sim-,$$(TOP46_RUNS))
test-top46: test-top46-vl

test-top-sim-%:
	$(call sim_test,$*_sim,$(TOP_FILES),tb_top,$(call top_seed,$*),$(call top_args,$*))

test-top46-sim-%:
	$(call sim_test,$*_gw46_sim,$(TOP46_FILES),tb_top,$(call top_seed,$*),$(call top_args,$*) \
	  $(TOP46_ARGS_$(call top_test,$*)))

# Verilator compiles its C++ with a make of its own, which under make -j joins the job
# slots of the outer make and then waits behind every simulator run, so its make is kept
# out of the slots and runs its own jobs.
$(TOP_VL_DIR)/Vtb_top $(TOP46_VL_DIR)/Vtb_top: VERILATOR := env -u MAKEFLAGS -u MFLAGS $(VERILATOR)

$(TOP_VL_DIR)/Vtb_top: $(TOP_SOURCES)
	$(call vl_build,$(TOP_VL_DIR),$(TOP_FILES),tb_top)

$(TOP46_VL_DIR)/Vtb_top: $(TOP46_SOURCES)
	$(call vl_build,$(TOP46_VL_DIR),$(TOP46_FILES),tb_top)

test-top-vl-%: $(TOP_VL_DIR)/Vtb_top
	$(call vl_test,$*_vl,$(TOP_VL_DIR),tb_top,$(call top_seed,$*),$(call top_args,$*) \
	  $(TOP_VL_ARGS_$(call top_test,$*)))

test-top46-vl-%: $(TOP46_VL_DIR)/Vtb_top
	$(call vl_test,$*_gw46_vl,$(TOP46_VL_DIR),tb_top,$(call top_seed,$*),$(call top_args,$*) \
	  $(TOP46_ARGS_$(call top_test,$*)) $(TOP_VL_ARGS_$(call top_test,$*)))

TEST_TARGETS += test-top

include dv/model/model.mk
