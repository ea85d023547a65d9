# Layout of one unit or top of a quarter build on ASAP7, from a synthesized netlist.
# The make target sets PNR_TOP (module), PNR_NAME (build and unit) and PNR_NETLIST.

PNR_CONFIG_DIR := $(dir $(lastword $(MAKEFILE_LIST)))

export PLATFORM = asap7
export DESIGN_NAME = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_NAME)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export VERILOG_FILES = $(PNR_NETLIST)
export SDC_FILE = $(abspath $(PNR_CONFIG_DIR)constraint.sdc)

# RAM tiles of the wrappers
PNR_MACROS = fakeram7_256x256 fakeram7_2048x39 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# The register file tiles carry over 200 pins on M4 along their long edges. With a halo of 2 um
# the router left over 2,000 spacing violations beside them in sme_csr, so each tile gets room
# to escape its pins.
export MACRO_PLACE_HALO = 6 6

# Both corners, each checked for setup and hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Hold is repaired to 10 ps before routing, because routing took up to 2 ps of hold slack at BC
# from sme_pri, which then missed by 1.5 ps. Each margin here and below is slack that routing may
# take, on top of the hold uncertainty of constraint.sdc, which alone stands for the clock.
export HOLD_SLACK_MARGIN = 10
# a second hold repair after CTS, with a higher buffer cap
export POST_CTS_TCL = $(abspath $(PNR_CONFIG_DIR)hold.tcl)

# sme_sad of gw46q missed hold at BC by 0.18 ps after routing, from a write data register to a
# pin of a RAM tile, where global routing had left the 10 ps of the margin. The router took
# about 10 ps from such paths, so this unit repairs hold to 40 ps.
ifeq ($(PNR_TOP),sme_sad)
export HOLD_SLACK_MARGIN = 40
endif

# sme_pri has 4,893 ports, which need a die of about 470 um around, so its cells fill only 15%
# of the core. The same figure serves every unit.
export CORE_UTILIZATION = 15
export PLACE_DENSITY ?= 0.60
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2

# Slew and capacitance are repaired with room to spare, because the estimates of global routing
# ran short of the routed wires. The routed gw46q sme_act had 79 pins over the 320 ps slew limit,
# the worst at 418.4 ps, when repair_design aimed at the limit itself.
export SLEW_MARGIN = 30
export CAP_MARGIN = 20

# slack and TNS of each corner, and unrouted nets, into 6_corners.rpt
export POST_FINAL_REPORT_TCL = $(abspath $(PNR_CONFIG_DIR)corners.tcl)

# sme_seq is nearly all RAM tiles (480 register files and 22 RAMs), and at 15% its die came to
# 1,218 um, with a clock tree of 16 levels. At 25% it is 944 um. Its tiles stay with the macro
# placer, because in the 24 columns of macro_columns.tcl the global routes of gw4q were still
# short of about 400,000 tracks after 30 iterations. Hold is repaired to 60 ps as in the column
# units, because the tile inputs need 50 ps and routing took up to 36 ps of hold from them.
ifeq ($(PNR_TOP),sme_seq)
export CORE_UTILIZATION = 25
export HOLD_SLACK_MARGIN = 60
endif

# Units with many RAM tiles
# The macro placer packed the register file tiles of sme_act_counter 6 um apart and left 1,321
# violations on M4 beside their pins, so these units place their tiles in columns at the core
# edges and keep the ports on the top and bottom edges, clear of the columns.
# The check and update parts of sme_seq hold most of its 480 register file tiles.
PNR_MACRO_COLUMN_UNITS = sme_act_counter sme_csr sme_act sme_seq_check sme_seq_update
ifneq ($(filter $(PNR_TOP),$(PNR_MACRO_COLUMN_UNITS)),)
export MACRO_PLACEMENT_TCL = $(abspath $(PNR_CONFIG_DIR)macro_columns.tcl)
export PLACE_PINS_ARGS = -exclude left:* -exclude right:*
# sme_csr missed hold at BC after routing, from a register to a tile's data pin, by 6.75 ps with
# a margin of 10 ps and by 5.62 ps with 30 ps, where the global routes had left +30.03 ps, so
# these units repair hold to 60 ps.
export HOLD_SLACK_MARGIN = 60
endif

# sme_tss whole: its 64 RAM tiles are 70% of the cell area, so at 15% the die was 1,309 um wide.
# At 40% it is 803 um, whose edges still hold the 8,200 ports.
ifeq ($(PNR_TOP),sme_tss)
export CORE_UTILIZATION = 40
endif

# The banks of sme_tss repair hold to 40 ps, because routing took 12.7 ps of hold slack at BC
# from the gw46q bank, which then missed by 2.65 ps with a margin of 10 ps.
ifeq ($(PNR_TOP),sme_tss_bank)
export HOLD_SLACK_MARGIN = 40
endif

# The maintenance engine of sme_tss takes the read words of all 16 banks and the stash as ports
# (about 14,000 at gw4q and 27,000 at gw46q), and has few cells besides. Its pins go on every
# track of the edge instead of every second one, and its die is sized for the pins (about
# 0.055 um of edge each) rather than for its cells.
PNR_DIE_gw4q-sme_tss_mnt = 230
PNR_DIE_gw46q-sme_tss_mnt = 420
ifneq ($(PNR_DIE_$(PNR_NAME)),)
export CORE_UTILIZATION =
export DIE_AREA = 0 0 $(PNR_DIE_$(PNR_NAME)) $(PNR_DIE_$(PNR_NAME))
export CORE_AREA = 2 2 $(shell expr $(PNR_DIE_$(PNR_NAME)) - 2) $(shell expr $(PNR_DIE_$(PNR_NAME)) - 2)
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif
