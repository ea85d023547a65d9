# Unit tests of rtl/common and rtl/ecc, each in the simulator and in Verilator

COMMON_DIR := dv/unit/common
COMMON_VL_DIR := $(BUILD_DIR)/common
COMMON_SEED := 1
COMMON_TESTS := ram ram_macro ram_groups ram_groups_macro pingpong pingpong_macro fifo fifo_macro rr_arb rst_sync secded
# Their Verilator runs take under a second, so they compile unoptimized (test plan, CI time).
COMMON_VL_FLAGS := --binary --timing --assert -Wall -j $(VL_JOBS) --output-groups 0 rtl/lint.vlt $(COVERAGE_FLAGS) \
  -CFLAGS -O0

# Testbench top of each test; a _macro test reruns its base with the ASAP7 macro models
common_top_ram := tb_sme_ram
common_top_ram_groups := tb_sme_ram_groups
common_top_pingpong := tb_sme_ram_pingpong
common_top_fifo := tb_sme_fifo
common_top_rr_arb := tb_sme_rr_arb
common_top_rst_sync := tb_sme_rst_sync
common_top_secded := tb_sme_secded
common_top = $(common_top_$(patsubst %_macro,%,$(1)))

# Verilator builds here with -Wall, unlike vl_build
define common_test
.PHONY: test-common-$(1)
test-common-$(1):
	$$(call sim_test,common_$(1)_sim,$(COMMON_DIR)/$(1).f,$(call common_top,$(1)),$(COMMON_SEED),)
	@mkdir -p $(COMMON_VL_DIR)/$(1)
	$$(VERILATOR) $(COMMON_VL_FLAGS) -f $(COMMON_DIR)/$(1).f --top-module $(call common_top,$(1)) \
	  -Mdir $(COMMON_VL_DIR)/$(1) -o V$(call common_top,$(1)) > $(COMMON_VL_DIR)/$(1)/build.log 2>&1 \
	  || (tail -30 $(COMMON_VL_DIR)/$(1)/build.log; false)
	$$(call vl_test,common_$(1)_vl,$(COMMON_VL_DIR)/$(1),$(call common_top,$(1)),$(COMMON_SEED),)
endef

$(foreach test,$(COMMON_TESTS),$(eval $(call common_test,$(test))))

.PHONY: test-common
test-common: $(addprefix test-common-,$(COMMON_TESTS))
MUTANT_CELLS_test-common := $(addprefix test-common-,$(COMMON_TESTS))

TEST_TARGETS += test-common

# Lint of every module at its default parameters, with and without the macros
COMMON_MODULES := sme_ram_1rw sme_ram_1r1w sme_ram_1rw_groups sme_ram_1r1w_groups sme_ram_pingpong sme_fifo sme_fifo_ram sme_rr_arb \
                  sme_rst_sync sme_secded_enc sme_secded_dec

.PHONY: lint-common
lint-common:
	@for macros in "" "-f $(COMMON_DIR)/macros.f"; do \
	  for top in $(COMMON_MODULES); do \
	    $(VERILATOR) --lint-only -Wall rtl/lint.vlt $$macros -f $(COMMON_DIR)/common.f \
	      --top-module $$top; \
	  done; \
	  $(SLANG) $$macros -f $(COMMON_DIR)/common.f -Werror=default --quiet; \
	done
	@echo "lint-common: clean"
