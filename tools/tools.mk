# Tool commands of the flow. Every other file refers to these variables only.

# simulator: compile and run in one step
SIM ?= poppy sim
SIM_FLAGS ?= --timescale 1ns/1ps
# SIM_RUN <file list> <top> <seed> <plusargs>
SIM_RUN = $(SIM) $(SIM_FLAGS) -f $(1) --top $(2) --seed $(3) $(4)
# ends a run at its first failed assertion, for testbenches that stop at their first failure
SIM_STOP_AT_ERROR = --stop-after-errors 1

# elaboration check: latches, loops, undriven and multiply driven nets
ELAB = gatesyn lint --rules chip --no-latches

# synthesis
SYNTH = gatesyn
SYNTH_DIR ?= $(BUILD_DIR)/syn
SYNTH_PLATFORM ?= $(FLOW_HOME)/platforms/asap7
SYNTH_LIB_DIR := $(SYNTH_PLATFORM)/lib/NLDM
SYNTH_LEF_DIR := $(SYNTH_PLATFORM)/lef
SYNTH_MACROS := fakeram7_256x256 fakeram7_2048x39 fakeregfile_128x64

# slow corner (RVT, SS) in the platform's order, then the macros
SYNTH_LIBS := $(addprefix $(SYNTH_LIB_DIR)/asap7sc7p5t_, \
  AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
  SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz) \
  $(SYNTH_MACROS:%=$(SYNTH_LIB_DIR)/%.lib)
SYNTH_LEFS := $(SYNTH_LEF_DIR)/asap7_tech_1x_201209.lef $(SYNTH_LEF_DIR)/asap7sc7p5t_28_R_1x_220121a.lef \
  $(SYNTH_MACROS:%=$(SYNTH_LEF_DIR)/%.lef)
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_EFFORT ?= medium
SYNTH_THREADS ?= 4
SYNTH_PATHS ?= 40
SYNTH_ENDPOINTS ?= 400
SYNTH_UNIT_PATHS ?= 10

# SYNTH_RUN <top> <file list> <defines> <constraints> <output folder>
SYNTH_RUN = TMPDIR=/tmp SYNTH_TOP=$(1) SYNTH_FILES=$(2) SYNTH_DEFINES='$(3)' SYNTH_SDC=$(4) \
  SYNTH_OUT=$(5) SYNTH_LIBS='$(SYNTH_LIBS)' SYNTH_LEFS='$(SYNTH_LEFS)' \
  SYNTH_DONT_USE='$(SYNTH_DONT_USE)' SYNTH_EFFORT=$(SYNTH_EFFORT) SYNTH_THREADS=$(SYNTH_THREADS) \
  SYNTH_PATHS=$(SYNTH_PATHS) SYNTH_ENDPOINTS=$(SYNTH_ENDPOINTS) SYNTH_UNIT_PATHS=$(SYNTH_UNIT_PATHS) \
  $(SYNTH) tools/synth.tcl > $(5)/$(1).log 2>&1 || (tail -20 $(5)/$(1).log; false)

# SYNTH_FIGURES <output folder>/<top>: a constraint that did not run, or a missing figure, fails
SYNTH_FIGURES = ! grep -E '(Warning|ERROR): \[SDC-' $(1).log && awk $(2) -f tools/synth_figures.awk $(1).timing.rpt
# SYNTH_CHECK <output folder>/<top>: the same, and negative setup slack fails too
SYNTH_CHECK = $(call SYNTH_FIGURES,$(1),-v min_slack_ps=0)
include tools/pnr.mk
