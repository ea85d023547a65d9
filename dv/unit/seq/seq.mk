# sme_seq unit tests, each in the simulator and in Verilator

SEQ_FILES := dv/unit/seq/seq.f
SEQ_VL_DIR := $(BUILD_DIR)/seq/verilator
SEQ_SOURCES := $(wildcard rtl/pkg/*.sv rtl/cfg/gw4/*.sv rtl/ecc/*.sv rtl/common/*.sv rtl/common/*.svh \
  rtl/seq/*.sv rtl/life/*.sv dv/unit/seq/*)

# With optimization the C++ compiler spends over ten minutes on one file of this unit, so
# the build compiles unoptimized (about 90 s).
$(SEQ_VL_DIR)/Vtb_seq: VERILATOR_TB_FLAGS += -CFLAGS -O0

SEQ_TESTS := \
  seq_alloc_gap \
  seq_alloc_stream \
  seq_commit_stream \
  seq_esn_wrap \
  seq_exhaust \
  seq_limits \
  seq_limit_pairs \
  seq_events \
  seq_event_bound \
  seq_event_lost \
  seq_event_yield_full \
  seq_sync \
  seq_delete \
  seq_reset \
  seq_rate \
  seq_scrub_all \
  seq_ecc_master \
  seq_ecc_replica \
  seq_ecc_bits \
  seq_ecc_events \
  seq_random \
  seq_same_sa

# test.seed
SEQ_RUNS := $(addsuffix .1,$(SEQ_TESTS)) seq_reset.2 seq_random.2 seq_random.3

SEQ_SIM_TARGETS := $(addprefix test-seq-sim-,$(SEQ_RUNS))
SEQ_VL_TARGETS := $(addprefix test-seq-vl-,$(SEQ_RUNS))

.PHONY: test-seq test-seq-sim test-seq-vl $(SEQ_SIM_TARGETS) $(SEQ_VL_TARGETS)

# make test runs each test's first seed in the simulator too, for the checks of unknown values
# that only a four-state simulator makes, and every run in Verilator. Mutant rows run the
# simulator runs one at a time until one kills the row.
MUTANT_CELLS_test-seq := $(SEQ_SIM_TARGETS)

test-seq: $(addprefix test-seq-sim-,$(addsuffix .1,$(SEQ_TESTS))) test-seq-vl
test-seq-sim: $(SEQ_SIM_TARGETS)
test-seq-vl: $(SEQ_VL_TARGETS)

seq_test = $(basename $(1))
seq_seed = $(patsubst .%,%,$(suffix $(1)))

# A run ends at the first failed RTL assertion, so a broken copy writes a short log
$(SEQ_SIM_TARGETS): test-seq-sim-%:
	$(call sim_test,$*_sim,$(SEQ_FILES),tb_seq,$(call seq_seed,$*),$(SIM_STOP_AT_ERROR) +test=$(call seq_test,$*) +seed=$(call seq_seed,$*))

$(SEQ_VL_DIR)/Vtb_seq: $(SEQ_SOURCES)
	$(call vl_build,$(SEQ_VL_DIR),$(SEQ_FILES),tb_seq)

$(SEQ_VL_TARGETS): test-seq-vl-%: $(SEQ_VL_DIR)/Vtb_seq
	$(call vl_test,$*_vl,$(SEQ_VL_DIR),tb_seq,$(call seq_seed,$*),+test=$(call seq_test,$*) +seed=$(call seq_seed,$*))

TEST_TARGETS += test-seq
