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

# Runs of a million cycles or more, longest first. make test starts them ahead of every
# other top-level run of both builds, so that the last of them does not set the end of
# make -j.
TOP_LONG_RUNS := cls_fill_range.1 cls_fill_v6.1 \
  err_scrub_measure.1 sa_keys.2 sa_keys.1 cls_renumber.1

# The Verilator builds depend on every file that their file lists name, through nested
# -f lists, so that make refuses to start one while a file is missing instead of building
# from what a wildcard happens to find. Headers are found by directory.
top_sources = $(call list_sources,$(1)) $(wildcard rtl/*/*.svh dv/tb/*.svh dv/tests/*/*.svh) \
  $(COVERAGE_CONFIG)

top_test = $(basename $(1))
top_seed = $(patsubst .%,%,$(suffix $(1)))
top_args = +test=$(call top_test,$(1)) +seed=$(call top_seed,$(1)) $(TOP_ARGS_$(call top_test,$(1)))
top46_args = $(call top_args,$(1)) $(TOP46_ARGS_$(call top_test,$(1)))

# Build and run rules of one build
#   $(1) target name (top, top46), $(2) log suffix, $(3) file list, $(4) Verilator folder
# Verilator compiles its C++ with a make of its own, which under make -j joins the job
# slots of the outer make and then waits behind every simulator run, so its make is kept
# out of the slots and runs its own jobs.
define top_build_rules
$(4)/Vtb_top: VERILATOR := env -u MAKEFLAGS -u MFLAGS $(VERILATOR)
$(4)/Vtb_top: $(call top_sources,$(3))
	$$(call vl_build,$(4),$(3),tb_top)

test-$(1)-vl-%: $(4)/Vtb_top
	$$(call vl_test,$$*$(2)_vl,$(4),tb_top,$$(call top_seed,$$*),$$(call $(1)_args,$$*) \
	  $$(TOP_VL_ARGS_$$(call top_test,$$*)))

test-$(1)-sim-%:
	$$(call sim_test,$$*$(2)_sim,$(3),tb_top,$$(call top_seed,$$*),$$(call $(1)_args,$$*))
endef

$(eval $(call top_build_rules,top,,$(TOP_FILES),$(TOP_VL_DIR)))
$(eval $(call top_build_rules,top46,_gw46,$(TOP46_FILES),$(TOP46_VL_DIR)))

# The run lists are complete only once every fragment is read, so the group targets
# expand them in the second phase.
.SECONDEXPANSION:

top_vl_runs = $(addprefix test-top-vl-,$(TOP_RUNS)) $(addprefix test-top46-vl-,$(TOP46_RUNS))
top_long = $(foreach run,$(TOP_LONG_RUNS),test-top-vl-$(run) test-top46-vl-$(run))
top_first = $(filter $(top_vl_runs),$(top_long))

CI_BUILDS += $(TOP_VL_DIR)/Vtb_top $(TOP46_VL_DIR)/Vtb_top

.PHONY: test-top test-top-sim test-top-vl test-top46 test-top46-sim test-top46-vl
test-top: $$(top_first) $$(filter-out $$(top_long),$$(top_vl_runs)) test-top-sim-ci
test-top-sim-ci: $$(addprefix test-top-sim-,$$(TOP_SIM_RUNS)) $$(addprefix test-top46-sim-,$$(TOP46_SIM_RUNS))
test-top-vl: $$(addprefix test-top-vl-,$$(TOP_RUNS))
test-top46-vl: $$(addprefix test-top46-vl-,$$(TOP46_RUNS))
test-top-sim: $$(addprefix test-top-sim-,$$(TOP_RUNS))
test-top46-sim: $$(addprefix test-top46-sim-,$$(TOP46_RUNS))
test-top46: test-top46-vl

TEST_TARGETS += test-top

# make ci (Makefile) runs the Verilator runs of test-top in two parts: the long runs of both
# builds and the other gw4 runs, then the other gw46 runs
.PHONY: test-top-sim-ci test-top-ci-first test-top-ci-last
test-top-ci-first: $$(top_first) $$(filter-out $$(top_long),$$(addprefix test-top-vl-,$$(TOP_RUNS)))
test-top-ci-last: $$(filter-out $$(top_long),$$(addprefix test-top46-vl-,$$(TOP46_RUNS)))

include dv/model/model.mk
