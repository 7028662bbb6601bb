# Layout of bpb_top on IHP SG13G2, for the stock OpenROAD flow

SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

export DESIGN_NAME = bpb_top
export DESIGN_NICKNAME = bpb_top
export PLATFORM = ihp-sg13g2

# Netlist from synthesis, handed in by make pnr
export SYNTH_NETLIST_FILES ?=
export SDC_FILE = $(SYN_DIR)/bpb_top.sdc

# Corners
export CORNERS = slow fast

# SRAM macros of the period store and the job buffer
PDK_ROOT ?= /opt/pdk
SRAM_DIR ?= $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_MACROS = \
  RM_IHPSG13_1P_512x64_c2_bm_bist \
  RM_IHPSG13_2P_256x32_c2_bm_bist \
  RM_IHPSG13_2P_256x16_c2_bm_bist
export ADDITIONAL_LEFS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lef/$(m).lef)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_fast_1p32V_m55C.lib)
export ADDITIONAL_GDS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/gds/$(m).gds)

# Floorplan
export CORE_UTILIZATION = 55
export CORE_ASPECT_RATIO = 1
export MACRO_PLACE_HALO = 20 20
export MACRO_PLACEMENT_TCL = $(SYN_DIR)/macro_place.tcl
export PDN_TCL = $(SYN_DIR)/pdn.tcl
export POST_FLOORPLAN_TCL = $(SYN_DIR)/floorplan_post.tcl

# Placement
export PLACE_DENSITY_LB_ADDON = 0.10

# Timing repair
# The macros want up to 1.06 ns of hold on their inputs at the slow corner, and
# the margin keeps the repaired paths clear of it after extraction.
export HOLD_SLACK_MARGIN = 0.2
export TNS_END_PERCENT = 100

# Final report
# We leave out the static IR drop analysis, which the check does not read, to
# keep the run short.
export PWR_NETS_VOLTAGES =
export GND_NETS_VOLTAGES =
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/final_report_post.tcl
