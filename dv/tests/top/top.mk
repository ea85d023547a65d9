# Top-level tests: one testbench, one file list per build and one Verilator build of gw4.
# An area's fragment appends its runs to TOP_RUNS as TEST.SEED, and may set TOP_ARGS_TEST
# (plusargs of every run of TEST) and TOP_VL_ARGS_TEST (added in Verilator only).

TOP_FILES := dv/tests/top/top.f
TOP_VL_DIR := $(BUILD_DIR)/top/verilator

# The Verilator build depends on every file that the file lists name, through nested
# -f lists, so that make refuses to start it while one of them is missing instead of
# building from what a wildcard happens to find. Headers are found by directory.
top_lists = $(1) $(foreach list,$(shell sed -n 's/^-f *//p' $(1) 2>/dev/null),$(call top_lists,$(list)))
TOP_LISTS := $(call top_lists,$(TOP_FILES))
TOP_SOURCES := $(TOP_LISTS) $(shell sed -n '/^[^-+/ ]/p' $(TOP_LISTS) 2>/dev/null) \
  $(wildcard rtl/*/*.svh dv/tb/*.svh dv/tests/*/*.svh)

top_test = $(basename $(1))
top_seed = $(patsubst .%,%,$(suffix $(1)))
top_args = +test=$(call top_test,$(1)) +seed=$(call top_seed,$(1)) $(TOP_ARGS_$(call top_test,$(1)))

# The run lists are complete only once every fragment is read, so the group targets
# expand them in the second phase.
.SECONDEXPANSION:

.PHONY: test-top test-top-sim test-top-vl

# make test runs the top-level tests in the simulator only. Their Verilator build takes about
# 45 minutes, because Verilator inlines every task and function a test calls into that test's
# process, so the same runs in Verilator are a target of their own (test-top-vl).
test-top: test-top-sim
test-top-sim: $$(addprefix test-top-sim-,$$(TOP_RUNS))
test-top-vl: $$(addprefix test-top-vl-,$$(TOP_RUNS))

test-top-sim-%:
	$(call sim_test,$*_sim,$(TOP_FILES),tb_top,$(call top_seed,$*),$(call top_args,$*))

# Verilator compiles its C++ with a make of its own, which under make -j joins the job
# slots of the outer make and then waits behind every simulator run, so its make is kept
# out of the slots and runs its own jobs.
$(TOP_VL_DIR)/Vtb_top: VERILATOR := env -u MAKEFLAGS -u MFLAGS $(VERILATOR)
# The reference model's functions become very large C++ functions, which take over half an
# hour and about 3 GB per compiler to optimize at the default level. -O1 keeps the runs fast
# enough and the build short.
$(TOP_VL_DIR)/Vtb_top: VERILATOR_TB_FLAGS += -CFLAGS -O1
$(TOP_VL_DIR)/Vtb_top: $(TOP_SOURCES)
	$(call vl_build,$(TOP_VL_DIR),$(TOP_FILES),tb_top)

test-top-vl-%: $(TOP_VL_DIR)/Vtb_top
	$(call vl_test,$*_vl,$(TOP_VL_DIR),tb_top,$(call top_seed,$*),$(call top_args,$*) \
	  $(TOP_VL_ARGS_$(call top_test,$*)))

TEST_TARGETS += test-top

# gw46 runs the same testbench on its own file list, in the simulator only. Areas append
# to TOP46_RUNS, and TOP46_ARGS_TEST adds plusargs to the gw46 runs of TEST.
TOP46_FILES := dv/tests/top/top46.f

.PHONY: test-top46 test-top46-sim
test-top46: test-top46-sim
test-top46-sim: $$(addprefix test-top46-sim-,$$(TOP46_RUNS))

test-top46-sim-%:
	$(call sim_test,$*_gw46_sim,$(TOP46_FILES),tb_top,$(call top_seed,$*),$(call top_args,$*) \
	  $(TOP46_ARGS_$(call top_test,$*)))

TEST_TARGETS += test-top46

include dv/model/model.mk
