# Smelter-SPD build, lint and test entry points

SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c

ROOT := $(abspath .)
BUILD_DIR := $(ROOT)/build
TOP := sme_top

# shipped builds and their file lists
BUILDS := gw4 gw4q gw46 gw46q
FILELIST_gw4 := rtl/gw4.f
FILELIST_gw4q := rtl/gw4q.f
FILELIST_gw46 := rtl/gw46.f
FILELIST_gw46q := rtl/gw46q.f

VERILATOR ?= verilator
SLANG ?= slang

# Every Verilator testbench build counts line, branch and user coverage, and each run writes
# its own file for make coverage. The configuration file holds the exclusions.
COVERAGE_CONFIG := dv/coverage/coverage.vlt
COVERAGE_FLAGS := --coverage-line --coverage-user $(COVERAGE_CONFIG)
COVERAGE_DIR := $(BUILD_DIR)/coverage
VERILATOR_TB_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 4 $(COVERAGE_FLAGS)

include tools/tools.mk

.PHONY: all ci lint test elab synth synth-gw46 model clean
all: ci

# The long jobs go first so that make -j starts them early
ci: mutants elab lint test formal coverage

# ---------------------------------------------------------------------------
# lint: Verilator -Wall and slang on every shipped build, waivers in rtl/lint.vlt
# ---------------------------------------------------------------------------

lint: $(addprefix lint-,$(BUILDS)) lint-common

lint-%:
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt -f $(FILELIST_$*) --top-module $(TOP)
	$(SLANG) -f $(FILELIST_$*) --top $(TOP) -Werror=default --quiet
	@echo "lint $*: clean"

# ---------------------------------------------------------------------------
# elab: synthesis reads the whole design and refuses latches, loops,
# undriven and multiply driven nets
# ---------------------------------------------------------------------------

elab: $(addprefix elab-,$(BUILDS))

elab-%:
	$(ELAB) --top $(TOP) -f $(FILELIST_$*)
	@echo "elab $*: clean"

# ---------------------------------------------------------------------------
# synth: the gw4 top at the slow corner, arrays over 4,096 bits in macros;
# synth-unit-NAME takes one unit as top under the same constraints
# ---------------------------------------------------------------------------

synth: synth-unit-$(TOP)

synth-unit-%:
	@mkdir -p $(SYNTH_DIR)
	$(call SYNTH_RUN,$*,$(FILELIST_gw4),SME_ASAP7_MACROS,syn/sme_top.sdc,$(SYNTH_DIR))
	@$(call SYNTH_CHECK,$(SYNTH_DIR)/$*)

# the gw46 top at full size, results in their own folder
synth-gw46:
	@mkdir -p $(SYNTH_DIR)/gw46
	$(call SYNTH_RUN,$(TOP),$(FILELIST_gw46),SME_ASAP7_MACROS,syn/sme_top.sdc,$(SYNTH_DIR)/gw46)
	@$(call SYNTH_CHECK,$(SYNTH_DIR)/gw46/$(TOP))

# ---------------------------------------------------------------------------
# test: unit and top-level tests, each in the simulator and in Verilator
# ---------------------------------------------------------------------------

TEST_TARGETS :=
-include dv/unit/*/*.mk
-include dv/tests/*/*.mk
include model/model.mk
-include dv/mutants/mutants.mk
-include dv/formal/formal.mk
-include dv/coverage/coverage.mk

test: $(TEST_TARGETS)
	@dv/summarize $(BUILD_DIR)/logs

clean:
	rm -rf $(BUILD_DIR)

# ---------------------------------------------------------------------------
# Test helpers for the fragments
#   $(call sim_test,LOG,FILELIST,TOP,SEED,PLUSARGS)  runs one test in the simulator
#   $(call vl_build,DIR,FILELIST,TOP)                 builds a Verilator testbench
#   $(call vl_test,LOG,DIR,TOP,SEED,PLUSARGS)         runs one test of that build
# A test that crashes or times out leaves no PASS line, which counts as a failure.
# ---------------------------------------------------------------------------

LOG_DIR := $(BUILD_DIR)/logs

# Wall-clock limit of one run. The fill tests run millions of cycles and take over ten minutes
# when make -j loads every core, so the limit sits well above that; a hang is caught earlier by
# the testbench's cycle watchdog.
RUN_TIMEOUT ?= 3600

define sim_test
	@mkdir -p $(LOG_DIR)
	@timeout $(RUN_TIMEOUT) $(call SIM_RUN,$(2),$(3),$(4),$(5)) > $(LOG_DIR)/$(1).log 2>&1 \
	  || echo "FAIL $(1): exit status $$?" >> $(LOG_DIR)/$(1).log
	@grep -E '^(PASS|FAIL) ' $(LOG_DIR)/$(1).log || echo "no verdict: $(1)"
endef

define vl_build
	@mkdir -p $(1)
	$(VERILATOR) $(VERILATOR_TB_FLAGS) -f $(2) --top-module $(3) -Mdir $(1) -o V$(3) > $(1)/build.log 2>&1 \
	  || (tail -30 $(1)/build.log; false)
endef

define vl_test
	@mkdir -p $(LOG_DIR)
	@mkdir -p $(COVERAGE_DIR)/runs
	@timeout $(RUN_TIMEOUT) $(2)/V$(3) +verilator+seed+$(4) +verilator+rand+reset+2 \
	  +verilator+coverage+file+$(COVERAGE_DIR)/runs/$(1).dat $(5) > $(LOG_DIR)/$(1).log 2>&1 \
	  || echo "FAIL $(1): exit status $$?" >> $(LOG_DIR)/$(1).log
	@grep -E '^(PASS|FAIL) ' $(LOG_DIR)/$(1).log || echo "no verdict: $(1)"
endef

# A mutant run (dv/mutants/run, MUTANT=1) uses the simulator only. Verilator is replaced by
# true so that fragments which call it directly still build nothing.
ifdef MUTANT
VERILATOR := true
vl_build :=
vl_test :=
endif
