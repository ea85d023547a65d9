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
# The parallel jobs of a Verilator build and of the mutant runner follow the core count. With -j
# alone, Verilator also joins its C++ files into one group per job. The gw4 testbench took 1,299 s
# of CPU to compile in the four groups of two cores, 938 s in eight and 768 s with every file
# alone, and gw46 took 3,962 s in four, so every file compiles alone (--output-groups 0).
# make ci builds three testbenches at once, and one gw46 file takes up to 4.2 GB to compile, so a
# build takes at most four jobs. On two cores each build takes one, because the builds of a
# two-core run with two jobs each spent twice the CPU time of the same builds with cores to spare.
NPROC := $(shell nproc)
VL_JOBS := $(shell n=$(NPROC); echo $$(( n <= 2 ? 1 : (n < 4 ? n : 4) )))
VERILATOR_TB_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j $(VL_JOBS) \
  --output-groups 0 $(COVERAGE_FLAGS)

include tools/tools.mk

.PHONY: all ci lint test elab synth synth-gw46 pnr gate-sim gate-sim-rtl model clean
all: ci

# make ci runs two makes, which share one run list and between them run what make test,
# make mutants, make elab, make lint, make formal and make coverage run (ci-first and ci-last
# below).
ci:
	$(MAKE) RUN_LIST=$(RUN_LIST) ci-first
	$(MAKE) RUN_LIST=$(RUN_LIST) ci-last

# ---------------------------------------------------------------------------
# lint: Verilator -Wall and slang on every shipped build, waivers in rtl/lint.vlt,
# and slang on the top-level testbench of gw4 and gw46
# ---------------------------------------------------------------------------

LINT_TB_BUILDS := gw4 gw46
LINT_TB_FILES_gw4 := dv/tests/top/top.f
LINT_TB_FILES_gw46 := dv/tests/top/top46.f

lint: $(addprefix lint-,$(BUILDS)) $(addprefix lint-tb-,$(LINT_TB_BUILDS)) lint-common

lint-%:
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt -f $(FILELIST_$*) --top-module $(TOP)
	$(SLANG) -f $(FILELIST_$*) --top $(TOP) -Werror=default --quiet
	@echo "lint $*: clean"

# The RTL carries no timescale, so the testbench's is given. SME_LINT_TB leaves out the
# testbench's writes of SA state and replica RAM words (dv/tests/err/err_seq_state.svh),
# which slang refuses as a second writer. Any error fails.
lint-tb-%:
	$(SLANG) -f $(LINT_TB_FILES_$*) --top tb_top --timescale 1ns/1ps -DSME_LINT_TB --quiet
	@echo "lint tb $*: clean"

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
# synth-unit-NAME takes one unit as top under the same constraints. Negative setup slack fails
# these and synth-gw46. The cell counts, the gate-level netlist and the synthesis of a layout
# check only that every figure is there, because the layout's own report judges timing.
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
# pnr: the quarter builds from synthesis through routing, unit by unit, each routed
# netlist proved equal to its RTL. pnr-BUILD-UNIT runs one layout.
# ---------------------------------------------------------------------------

PNR_DIR := $(BUILD_DIR)/pnr
PNR_BUILDS := gw4q gw46q
# the units of sme_top, in the order of its instances
PNR_UNITS := sme_rst_sync sme_csr sme_ins sme_r2p sme_tss sme_pri sme_act sme_sad sme_seq \
  sme_seq_cmd sme_ecc_log
# The parts of a unit, each laid out as its own top by make pnr-BUILD-PART
PNR_PARTS_sme_tss := sme_tss_bank sme_tss_ctrl sme_hash sme_tss_stash sme_tss_mnt
PNR_PARTS_sme_act := sme_act_maint sme_act_counter
PNR_PARTS_sme_sad := sme_sad_lookup sme_sad_mnt sme_sad_scrub
PNR_PARTS_sme_seq := sme_seq_ctrl sme_seq_check sme_seq_update sme_life sme_seq_commit \
  sme_ecc_report_merge
PNR_PARTS := $(foreach unit,$(PNR_UNITS),$(PNR_PARTS_$(unit)))
# Units that make pnr lays out as parts instead of whole, because they did not close whole in
# two attempts (design notes, Layout results). Their parts must hold every cell of the unit.
PNR_SPLIT_gw4q := sme_tss sme_seq
PNR_SPLIT_gw46q := sme_tss sme_seq
PNR_UNITS_gw4q := $(filter-out $(PNR_SPLIT_gw4q),$(PNR_UNITS)) \
  $(foreach unit,$(PNR_SPLIT_gw4q),$(PNR_PARTS_$(unit)))
PNR_UNITS_gw46q := $(filter-out $(PNR_SPLIT_gw46q),$(PNR_UNITS)) \
  $(foreach unit,$(PNR_SPLIT_gw46q),$(PNR_PARTS_$(unit)))
# a unit whose instance in sme_top overrides its parameters
PNR_PARAMETERS_sme_ecc_log := NumSources=5 Entries=16
PNR_LAYOUTS := $(foreach build,$(PNR_BUILDS),$(addprefix $(build)-,$(PNR_UNITS_$(build))))
PNR_SPLITS := $(foreach build,$(PNR_BUILDS),$(addprefix $(build)-,$(PNR_SPLIT_$(build))))

pnr_build = $(firstword $(subst -, ,$(1)))
pnr_unit = $(patsubst $(call pnr_build,$(1))-%,%,$(1))

# Every layout runs even when one fails, PNR_JOBS at a time, and the summary lists each one
# with its figures. A layout takes up to about 10 GB.
PNR_JOBS ?= 1
pnr:
	@mkdir -p $(PNR_DIR)
	@failed=0; for unit in $(PNR_SPLITS); do \
	  nice $(MAKE) --no-print-directory pnr-split-$$unit || { echo "pnr-split-$$unit: failed"; failed=1; }; \
	done; \
	nice $(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix pnr-,$(PNR_LAYOUTS)) || failed=1; \
	syn/pnr/summary --parts '$(PNR_PARTS)' $(PNR_DIR) $(PNR_LAYOUTS) | tee $(PNR_DIR)/summary.txt; \
	[ $$failed -eq 0 ] && grep -q '^pnr: \([0-9]*\) of \1 layouts passed$$' $(PNR_DIR)/summary.txt

# pnr-split-BUILD-UNIT: a unit synthesized with its parts kept whole, which fails when any of
# its cells lies outside them
pnr-split-%: SYNTH_THREADS = $(PNR_THREADS)
pnr-split-%: PNR_PART_KEEP = $(PNR_PARTS_$(call pnr_unit,$*))
pnr-split-%:
	@mkdir -p $(PNR_DIR)/split-$*
	$(call PNR_PART_COUNT,$(call pnr_unit,$*),$(FILELIST_$(call pnr_build,$*)),$(PNR_DIR)/split-$*,$(PNR_PARAMETERS_$(call pnr_unit,$*)))
	@$(call SYNTH_FIGURES,$(PNR_DIR)/split-$*/$(call pnr_unit,$*))
	syn/pnr/parts --parts '$(PNR_PARTS_$(call pnr_unit,$*))' $(PNR_DIR)/split-$*/$(call pnr_unit,$*).cells.rpt \
	  $(PNR_DIR)/split-$*/$(call pnr_unit,$*).v $(call pnr_unit,$*) | tee $(PNR_DIR)/split-$*/parts.txt; \
	  exit $${PIPESTATUS[0]}

# synth-units-BUILD: the build's top with every unit kept whole, for the cells of each unit
synth-units-%: SYNTH_THREADS = $(PNR_THREADS)
synth-units-%:
	@mkdir -p $(PNR_DIR)/units-$*
	$(call PNR_UNIT_COUNT,$(TOP),$(FILELIST_$*),$(PNR_UNITS),$(PNR_DIR)/units-$*)
	@$(call SYNTH_FIGURES,$(PNR_DIR)/units-$*/$(TOP))

# synth-parts-BUILD-UNIT: one unit with its submodules kept whole, and the cells of each part
synth-parts-%: SYNTH_THREADS = $(PNR_THREADS)
synth-parts-%:
	@mkdir -p $(PNR_DIR)/parts-$*
	$(call PNR_PART_COUNT,$(call pnr_unit,$*),$(FILELIST_$(call pnr_build,$*)),$(PNR_DIR)/parts-$*,$(PNR_PARAMETERS_$(call pnr_unit,$*)))
	@$(call SYNTH_FIGURES,$(PNR_DIR)/parts-$*/$(call pnr_unit,$*))
	syn/pnr/parts $(PNR_DIR)/parts-$*/$(call pnr_unit,$*).cells.rpt $(PNR_DIR)/parts-$*/$(call pnr_unit,$*).v \
	  $(call pnr_unit,$*) | tee $(PNR_DIR)/parts-$*/parts.txt

# the layout's figures, the proof of its routed netlist and the mark that it passed
define pnr_finish
	@status=0; syn/pnr/figures $(call PNR_REPORTS,$(PNR_DIR)/$*/flow,$*) $(call PNR_LOGS,$(PNR_DIR)/$*/flow,$*) \
	  > $(PNR_DIR)/$*/layout.figures || status=$$?; cat $(PNR_DIR)/$*/layout.figures; exit $$status
	$(call PNR_PROVE,$(PNR_DIR)/$*/eq,$(call pnr_unit,$*),$(FILELIST_$(call pnr_build,$*)),$(call \
	  PNR_RESULTS,$(PNR_DIR)/$*/flow,$*)/6_final.v,$(PNR_DIR)/$*/syn/stages,$(PNR_PARAMETERS_$(call pnr_unit,$*)))
	@date +%s > $(PNR_DIR)/$*/passed
endef

pnr-%: SYNTH_THREADS = $(PNR_THREADS)
pnr-%:
	@rm -rf $(PNR_DIR)/$*
	@mkdir -p $(PNR_DIR)/$*/syn $(PNR_DIR)/$*/flow
	@date +%s > $(PNR_DIR)/$*/started
	$(call PNR_SYNTH,$(call pnr_unit,$*),$(FILELIST_$(call pnr_build,$*)),$(PNR_DIR)/$*/syn,$(PNR_PARAMETERS_$(call pnr_unit,$*)))
	@status=0; $(call SYNTH_FIGURES,$(PNR_DIR)/$*/syn/$(call pnr_unit,$*)) > $(PNR_DIR)/$*/synth.figures \
	  || status=$$?; cat $(PNR_DIR)/$*/synth.figures; exit $$status
	$(call PNR_FLOW,$(PNR_DIR)/$*/flow,$(call pnr_unit,$*),$*,$(PNR_DIR)/$*/syn/$(call pnr_unit,$*).v)
	$(pnr_finish)

# pnr-resume-BUILD-UNIT: a layout that was stopped from outside, such as by the kernel's
# out-of-memory killer, goes on from the last step it finished. Its run time then counts the pause.
pnr-resume-%:
	@grep -q '^FIGURE synth_cells' $(PNR_DIR)/$*/synth.figures || { echo "pnr-resume-$*: no synthesized netlist"; exit 1; }
	@rm -f $(PNR_DIR)/$*/layout.figures $(PNR_DIR)/$*/passed
	$(call PNR_FLOW,$(PNR_DIR)/$*/flow,$(call pnr_unit,$*),$*,$(PNR_DIR)/$*/syn/$(call \
	  pnr_unit,$*).v,$(call PNR_FLOW_KEEP,$(PNR_DIR)/$*/flow,$*))
	$(pnr_finish)

# ---------------------------------------------------------------------------
# gate-sim: the synthesized gw4q top runs reg_reset of tb_top and tb_gate_reset, both from X.
# tb_gate_reset holds valid on every request channel through reset and the sweep, waits for
# STATUS.INIT_DONE, runs random traffic with random result readies and drains, and checks
# every control output for X or Z in every cycle. gate-sim-rtl runs tb_gate_reset on the
# gw4q RTL in seconds. Both run outside make ci.
# ---------------------------------------------------------------------------

GATE_DIR := $(BUILD_DIR)/gate
GATE_FILES := dv/gate/gate_gw4q.f
GATE_NETLIST := $(GATE_DIR)/$(TOP).v

$(GATE_NETLIST): SYNTH_THREADS = $(PNR_THREADS)
$(GATE_NETLIST):
	@mkdir -p $(GATE_DIR)
	$(call SYNTH_RUN,$(TOP),$(FILELIST_gw4q),SME_ASAP7_MACROS,syn/sme_top.sdc,$(GATE_DIR))
	@$(call SYNTH_FIGURES,$(GATE_DIR)/$(TOP))

gate-sim: $(GATE_NETLIST)
	@mkdir -p $(LOG_DIR)
	@timeout $(RUN_TIMEOUT) $(call GATE_SIM_RUN,$(GATE_FILES),$(GATE_NETLIST),tb_top,+test=reg_reset \
	  +seed=1 +max_cycles=2000000) > $(LOG_DIR)/gate_reg_reset.log 2>&1 \
	  || echo "FAIL gate_reg_reset: exit status $$?" >> $(LOG_DIR)/gate_reg_reset.log
	@timeout $(RUN_TIMEOUT) $(call GATE_SIM_RUN,$(GATE_FILES),$(GATE_NETLIST),tb_gate_reset,) \
	  > $(LOG_DIR)/gate_reset.log 2>&1 || echo "FAIL gate_reset: exit status $$?" >> $(LOG_DIR)/gate_reset.log
	@grep -E '^(PASS|FAIL) ' $(LOG_DIR)/gate_reg_reset.log $(LOG_DIR)/gate_reset.log
	@! grep -q '^FAIL ' $(LOG_DIR)/gate_reg_reset.log $(LOG_DIR)/gate_reset.log
	@grep -q '^PASS reg_reset' $(LOG_DIR)/gate_reg_reset.log
	@grep -q '^PASS gate_reset' $(LOG_DIR)/gate_reset.log

gate-sim-rtl:
	@mkdir -p $(LOG_DIR)
	@timeout $(RUN_TIMEOUT) $(call SIM_RUN,dv/gate/gate_reset_rtl.f,tb_gate_reset,1,) \
	  > $(LOG_DIR)/gate_reset_rtl.log 2>&1 || echo "FAIL gate_reset: exit status $$?" >> $(LOG_DIR)/gate_reset_rtl.log
	@grep -E '^(PASS|FAIL) ' $(LOG_DIR)/gate_reset_rtl.log
	@! grep -q '^FAIL ' $(LOG_DIR)/gate_reset_rtl.log
	@grep -q '^PASS gate_reset' $(LOG_DIR)/gate_reset_rtl.log

# ---------------------------------------------------------------------------
# test: unit and top-level tests, each in the simulator and in Verilator
# ---------------------------------------------------------------------------

# Every file that a file list names, through nested -f lists, for the prerequisites of a build
list_files = $(1) $(foreach list,$(shell sed -n 's/^-f *//p' $(1) 2>/dev/null),$(call list_files,$(list)))
list_sources = $(call list_files,$(1)) $(shell sed -n '/^[^-+/ ]/p' $(call list_files,$(1)) 2>/dev/null)

# the gate-level netlist is made again whenever the RTL it comes from changes
$(GATE_NETLIST): $(call list_sources,$(FILELIST_gw4q)) $(wildcard rtl/*/*.svh) syn/sme_top.sdc

# Verilator builds that make ci starts ahead of everything else, added to by the fragments
CI_BUILDS :=

TEST_TARGETS :=
-include dv/unit/*/*.mk
-include dv/tests/*/*.mk
include model/model.mk
-include dv/mutants/mutants.mk
-include dv/formal/formal.mk
-include dv/coverage/coverage.mk

# The top-level tests go first, because their Verilator builds and fills take longest.
# Only the runs of this make are judged, so logs left by earlier runs or by targets outside
# make test count for nothing, and a run that wrote no log fails.
TEST_SUMMARY = @status=0; dv/summarize --runs $(RUN_LIST) $(LOG_DIR) || status=$$?; rm -f $(RUN_LIST); \
  exit $$status
test: $(filter test-top,$(TEST_TARGETS)) $(filter-out test-top,$(TEST_TARGETS))
	$(TEST_SUMMARY)

# make ci in two makes. make -j starts its jobs in the order of the prerequisites, and when a
# job waits for a build that is still going, make starts the later jobs that can run and
# comes back to it only after them. The first make starts the gw46 build, the longest, and
# the gw4 build, and beside them the work that needs neither: the mutant rows and the proofs
# (longest first), the unit tests, the simulator runs of the top level, lint and the
# elaboration check. The long top-level runs of both builds and the other gw4 runs come last
# in its list, so on two cores they start once that work is done (by then both builds are),
# and on more cores as soon as their build is done. The second make runs the other gw46 runs,
# judges every run of both makes, and writes the coverage report. A gw46 long run that finds
# its build still going when its turn comes starts at the latest once the other gw4 runs
# have started, and the short gw46 runs come after it in the second make.
CI_FIRST = $(TOP46_VL_DIR)/Vtb_top $(TOP_VL_DIR)/Vtb_top $(CI_BUILDS) mutants formal \
  $(filter-out test-top,$(TEST_TARGETS)) test-top-sim-ci lint elab test-top-ci-first

.PHONY: ci-first ci-last
ci-first: $(CI_FIRST)

ci-last: test-top-ci-last
	$(TEST_SUMMARY)
	$(COVERAGE_REPORT)

clean:
	rm -rf $(BUILD_DIR)

# the Verilator builds alone
.PHONY: ci-builds
ci-builds: $(CI_BUILDS)

# ---------------------------------------------------------------------------
# Test helpers for the fragments
#   $(call sim_test,LOG,FILELIST,TOP,SEED,PLUSARGS)  runs one test in the simulator
#   $(call vl_build,DIR,FILELIST,TOP)                 builds a Verilator testbench
#   $(call vl_test,LOG,DIR,TOP,SEED,PLUSARGS)         runs one test of that build
# A test that crashes or times out leaves no PASS line, which counts as a failure.
# A unit testbench runs its first seed in the simulator too, for the checks of unknown values
# that only a four-state simulator makes, and every seed in Verilator. Each simulator seed is a
# target of its own, which MUTANT_CELLS_<test> lists for the mutant rows.
# ---------------------------------------------------------------------------

LOG_DIR := $(BUILD_DIR)/logs

# Each run adds its log name to the run list of this make, which make test judges.
RUN_LIST := $(LOG_DIR)/.runs-$(shell date +%Y%m%d-%H%M%S-%N)

# Wall-clock limit of one run. The fill tests run millions of cycles and take over ten minutes
# when make -j loads every core, so the limit sits well above that; a hang is caught earlier by
# the testbench's cycle watchdog. A run that ignores the time-out's TERM is killed a minute later.
RUN_TIMEOUT ?= 3600
RUN_KILL_AFTER := 60

define sim_test
	@mkdir -p $(LOG_DIR)
	@echo $(1) >> $(RUN_LIST)
	@timeout --kill-after=$(RUN_KILL_AFTER) $(RUN_TIMEOUT) $(call SIM_RUN,$(2),$(3),$(4),$(5)) \
	  > $(LOG_DIR)/$(1).log 2>&1 || echo "FAIL $(1): exit status $$?" >> $(LOG_DIR)/$(1).log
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
	@echo $(1) >> $(RUN_LIST)
	@timeout --kill-after=$(RUN_KILL_AFTER) $(RUN_TIMEOUT) $(2)/V$(3) +verilator+seed+$(4) \
	  +verilator+rand+reset+2 +verilator+coverage+file+$(COVERAGE_DIR)/runs/$(1).dat $(5) \
	  > $(LOG_DIR)/$(1).log 2>&1 || echo "FAIL $(1): exit status $$?" >> $(LOG_DIR)/$(1).log
	@grep -E '^(PASS|FAIL) ' $(LOG_DIR)/$(1).log || echo "no verdict: $(1)"
endef

# A mutant run (dv/mutants/run, MUTANT=1) uses the simulator only. Verilator is replaced by
# true so that fragments which call it directly still build nothing.
ifdef MUTANT
VERILATOR := true
vl_build :=
vl_test :=
endif
