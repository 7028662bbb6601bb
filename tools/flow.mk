# Command lines of the team tools, included by the top Makefile

# Tools
SIM ?= poppy
SYN ?= gatesyn

FLOW_BUILD ?= $(or $(BUILD),build)

# PDK
PDK_ROOT ?= /opt/pdk
SG13G2_REF := $(PDK_ROOT)/ihp-sg13g2/libs.ref
SG13G2_CELL_LIB := $(SG13G2_REF)/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
SG13G2_TECH_LEF := $(SG13G2_REF)/sg13g2_stdcell/lef/sg13g2_tech.lef
SG13G2_CELL_LEF := $(SG13G2_REF)/sg13g2_stdcell/lef/sg13g2_stdcell.lef

# Macros
BPB_MACROS := \
  RM_IHPSG13_2P_256x32_c2_bm_bist \
  RM_IHPSG13_2P_256x16_c2_bm_bist \
  RM_IHPSG13_1P_512x64_c2_bm_bist
BPB_MACRO_LIBS := $(foreach m,$(BPB_MACROS),$(SG13G2_REF)/sg13g2_sram/lib/$(m)_slow_1p08V_125C.lib)
BPB_MACRO_LEFS := $(foreach m,$(BPB_MACROS),$(SG13G2_REF)/sg13g2_sram/lef/$(m).lef)
BPB_MACRO_MODELS := $(foreach m,$(BPB_MACROS),dv/models/$(m).v)

# Checks
# A recipe line that needs a tool or a file stops with a message when it is
# missing, before anything runs.
FLOW_REQUIRE_TOOL = command -v $(1) >/dev/null 2>&1 || { echo "flow: $(1) is not on PATH" >&2; exit 127; }
FLOW_REQUIRE_FILES = for f in $(1); do test -f "$$f" || { echo "flow: missing $$f" >&2; exit 1; }; done

# Simulation
# $(call SIM_RUN,<filelist.f>,<top>,<seed>,<build dir>,<extra plusargs>)
# Runs in four states but for the modules in SIM_RANDOM_START_MODULES, which
# run in two states from a random start drawn from the seed. The simulator
# passes over a name that matches no module without a message.
SIM_TIMEOUT ?= 3600
SIM_FLAGS ?= --timescale 1ns/1ps --error-exit 1 --violations error
SIM_RANDOM_START_MODULES ?= bpb_top
SIM_RANDOM_START = $(if $(strip $(SIM_RANDOM_START_MODULES)),--two-state=random:$(1) $(addprefix --two-state-module ,$(SIM_RANDOM_START_MODULES)))
SIM_RUN = $(call FLOW_REQUIRE_TOOL,$(SIM)); \
  $(call FLOW_REQUIRE_FILES,$(1)); \
  mkdir -p $(4) && rm -f $(4)/sim.log $(4)/sim.status; \
  timeout $(SIM_TIMEOUT) $(SIM) sim -f $(1) --top $(2) --seed $(3) $(SIM_FLAGS) \
    $(call SIM_RANDOM_START,$(3)) --status $(4)/sim.status --status-ended $(5) \
    > $(4)/sim.log 2>&1; \
  sim_exit=$$?; \
  if [ $$sim_exit -ne 0 ] || ! grep -q '^finish ' $(4)/sim.status 2>/dev/null \
      || grep -q -E '^(ERROR|FATAL)' $(4)/sim.log; then \
    tail -n 40 $(4)/sim.log; \
    echo "sim: FAIL $(2) seed $(3), exit $$sim_exit, end '$$(tail -n 1 $(4)/sim.status 2>/dev/null)' (log $(4)/sim.log)" >&2; \
    exit 1; \
  fi; \
  echo "sim: PASS $(2) seed $(3) (log $(4)/sim.log)"

# Lint and elaboration
# Macros are black boxes declared by their simulation models, which the lint
# trusts and does not judge.
ELAB_TOP ?= bpb_top
ELAB_FILELIST ?= rtl/bpb_top.f
ELAB_DIR ?= $(FLOW_BUILD)/elab
ELAB_RULES ?= --rules chip --no-latches --no-async --rising-only --no-three-state --portable
ELAB_MACRO_FLAGS = $(foreach m,$(BPB_MACROS),--ours dv/models/$(m).v --blackbox $(m))

.PHONY: elab
elab:
	@$(call FLOW_REQUIRE_TOOL,$(SYN))
	@$(call FLOW_REQUIRE_FILES,$(ELAB_FILELIST) $(BPB_MACRO_MODELS))
	@mkdir -p $(ELAB_DIR)
	@$(SYN) lint --top $(ELAB_TOP) $(ELAB_RULES) -f $(ELAB_FILELIST) $(ELAB_MACRO_FLAGS) \
	  > $(ELAB_DIR)/elab.log 2>&1; \
	elab_exit=$$?; \
	grep -v -e '^generated-by:' -e '^Note: \[BASE-00[89]\]' $(ELAB_DIR)/elab.log; \
	if [ $$elab_exit -ne 0 ] || grep -q '^ERROR' $(ELAB_DIR)/elab.log; then \
	  echo "elab: FAIL $(ELAB_TOP), exit $$elab_exit (log $(ELAB_DIR)/elab.log)" >&2; \
	  exit 1; \
	fi; \
	echo "elab: PASS $(ELAB_TOP) (log $(ELAB_DIR)/elab.log)"

# Synthesis
# Slow corner (1.08 V, 125 C). The clock gates and the bus keeper are barred
# because the design gates no clock and has no bus. sg13g2_dfrbp_2 is barred
# as in the OpenROAD flow's platform for this PDK.
SYNTH_TOP ?= bpb_top
SYNTH_FILELIST ?= rtl/bpb_top.f
SYNTH_SDC ?= syn/bpb_top.sdc
SYNTH_DIR ?= $(FLOW_BUILD)/synth
SYNTH_STAGES ?= $(SYNTH_DIR)/stages
SYNTH_THREADS ?= $(shell nproc)
SYNTH_RESET ?= rst_n
SYNTH_LIBS = $(SG13G2_CELL_LIB) $(BPB_MACRO_LIBS)
SYNTH_LEFS = $(SG13G2_CELL_LEF) $(BPB_MACRO_LEFS)
SYNTH_DONT_USE ?= sg13g2_lgcp_1 sg13g2_slgcp_1 sg13g2_sighold sg13g2_dfrbp_2
SYNTH_TIE_HIGH ?= sg13g2_tiehi/L_HI
SYNTH_TIE_LOW ?= sg13g2_tielo/L_LO
SYNTH_EFFORT ?=
SYNTH_KEEP ?=
SYNTH_ARGS = top=$(SYNTH_TOP) filelist=$(SYNTH_FILELIST) sdc=$(SYNTH_SDC) out=$(SYNTH_DIR) \
  stages=$(SYNTH_STAGES) threads=$(SYNTH_THREADS) reset=$(SYNTH_RESET) \
  tie_high=$(SYNTH_TIE_HIGH) tie_low=$(SYNTH_TIE_LOW) \
  $(addprefix lib=,$(SYNTH_LIBS)) tech_lef=$(SG13G2_TECH_LEF) $(addprefix lef=,$(SYNTH_LEFS)) \
  $(addprefix dont_use=,$(SYNTH_DONT_USE)) $(if $(SYNTH_EFFORT),effort=$(SYNTH_EFFORT)) \
  $(addprefix keep=,$(SYNTH_KEEP))
SYNTH_NETLIST = $(SYNTH_DIR)/$(SYNTH_TOP).v
SYNTH_SUMMARY = $(SYNTH_DIR)/summary.txt

# The summary takes cells, area and worst setup slack from results.rpt and
# checks them against area.rpt and wns.rpt. A line it can't find or read as a
# number fails the target.
SYNTH_PARSE = awk ' \
  FILENAME ~ /results.rpt$$/ && /^cells / { cells = $$2 } \
  FILENAME ~ /results.rpt$$/ && /^registers / { registers = $$2 } \
  FILENAME ~ /results.rpt$$/ && /^area / { area = $$2 } \
  FILENAME ~ /results.rpt$$/ && /^worst slack / { slack = $$3 } \
  FILENAME ~ /area.rpt$$/ && /^area / { area_check = $$2 } \
  FILENAME ~ /wns.rpt$$/ && /^worst slack / { slack_check = $$3 } \
  END { \
    number = "^-?[0-9]+([.][0-9]+)?$$"; \
    if (cells !~ number || registers !~ number || area !~ number || slack !~ number) { \
      print "synth: results.rpt lacks cells, registers, area or worst slack" > "/dev/stderr"; exit 1 } \
    if (area != area_check || slack != slack_check) { \
      print "synth: area.rpt or wns.rpt disagrees with results.rpt" > "/dev/stderr"; exit 1 } \
    printf "cells %s\nregisters %s\narea_um2 %s\nworst_setup_slack_ns %s\n", cells, registers, area, slack }'

.PHONY: synth
synth:
	@$(call FLOW_REQUIRE_TOOL,$(SYN))
	@$(call FLOW_REQUIRE_FILES,tools/synth.tcl $(SYNTH_FILELIST) $(SYNTH_SDC) $(SYNTH_LIBS) $(SG13G2_TECH_LEF) $(SYNTH_LEFS))
	@mkdir -p $(SYNTH_DIR)
	@rm -f $(SYNTH_DIR)/*.rpt $(SYNTH_SUMMARY) $(SYNTH_NETLIST)
	@$(SYN) tools/synth.tcl $(SYNTH_ARGS) > $(SYNTH_DIR)/synth.log 2>&1; \
	synth_exit=$$?; \
	grep -v -e '^generated-by:' -e '^Note: \[BASE-00[89]\]' $(SYNTH_DIR)/synth.log; \
	if [ $$synth_exit -ne 0 ] || grep -q '^ERROR' $(SYNTH_DIR)/synth.log; then \
	  echo "synth: FAIL $(SYNTH_TOP), exit $$synth_exit (log $(SYNTH_DIR)/synth.log)" >&2; \
	  exit 1; \
	fi
	@$(call FLOW_REQUIRE_FILES,$(SYNTH_NETLIST) $(addprefix $(SYNTH_DIR)/,results.rpt cells.rpt area.rpt wns.rpt timing.rpt))
	@$(SYNTH_PARSE) $(SYNTH_DIR)/results.rpt $(SYNTH_DIR)/area.rpt $(SYNTH_DIR)/wns.rpt > $(SYNTH_SUMMARY).tmp
	@mv $(SYNTH_SUMMARY).tmp $(SYNTH_SUMMARY)
	@cat $(SYNTH_SUMMARY)

# PDCCH decoder
# The same elaboration and synthesis steps on bpd_top, with its own macros in
# place of the PBCH ones.
BPD_MACROS := RM_IHPSG13_1P_2048x64_c2_bm_bist RM_IHPSG13_1P_1024x8_c2_bm_bist

.PHONY: elab-bpd synth-bpd
elab-bpd:
	@$(MAKE) --no-print-directory elab ELAB_TOP=bpd_top ELAB_FILELIST=rtl/bpd_top.f \
	  ELAB_DIR=$(FLOW_BUILD)/elab-bpd BPB_MACROS="$(BPD_MACROS)"

synth-bpd:
	@$(MAKE) --no-print-directory synth SYNTH_TOP=bpd_top SYNTH_FILELIST=rtl/bpd_top.f \
	  SYNTH_SDC=syn/bpd_top.sdc SYNTH_DIR=$(FLOW_BUILD)/synth-bpd BPB_MACROS="$(BPD_MACROS)"

# SSB synchronizer
# The same elaboration and synthesis steps on bss_top, with its macros.
BSS_MACROS := RM_IHPSG13_1P_2048x64_c2_bm_bist RM_IHPSG13_1P_1024x32_c2_bm_bist \
  RM_IHPSG13_2P_256x32_c2_bm_bist

.PHONY: elab-bss synth-bss
elab-bss:
	@$(MAKE) --no-print-directory elab ELAB_TOP=bss_top ELAB_FILELIST=rtl/bss_top.f \
	  ELAB_DIR=$(FLOW_BUILD)/elab-bss BPB_MACROS="$(BSS_MACROS)"

synth-bss:
	@$(MAKE) --no-print-directory synth SYNTH_TOP=bss_top SYNTH_FILELIST=rtl/bss_top.f \
	  SYNTH_SDC=syn/bss_top.sdc SYNTH_DIR=$(FLOW_BUILD)/synth-bss BPB_MACROS="$(BSS_MACROS)"
