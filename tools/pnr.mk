# Layout of one whole instance: synthesis, the stock OpenROAD flow on laypnr,
# then the pass check

# Tools
PNR ?= laypnr
FLOW_HOME ?= /opt/orfs/flow

# Settings
PNR_CONFIG ?= syn/config.mk
PNR_CHECK ?= syn/pnr_check.py
PNR_DIR ?= $(FLOW_BUILD)/pnr
PNR_CORES ?= 4
PNR_PLATFORM := ihp-sg13g2
PNR_VARIANT ?= base
PNR_MACRO_COUNT ?= 8
PNR_FLOW_ENV ?=
PNR_WORK = $(abspath $(PNR_DIR))
PNR_RESULTS = $(PNR_WORK)/results/$(PNR_PLATFORM)/$(SYNTH_TOP)/$(PNR_VARIANT)
PNR_REPORTS = $(PNR_WORK)/reports/$(PNR_PLATFORM)/$(SYNTH_TOP)/$(PNR_VARIANT)
PNR_LOGS = $(PNR_WORK)/logs/$(PNR_PLATFORM)/$(SYNTH_TOP)/$(PNR_VARIANT)

# The flow would otherwise run its own synthesis. Our netlist and SDC are
# copied in as its 1_2_yosys.v and 1_2_yosys.sdc and marked old with -o, so it
# starts from 1_synth.
# MAKEFLAGS is cleared so that our command-line variables stay out of the flow.
# PNR_FLOW_ENV holds settings of laypnr's own that the stock flow does not know.
PNR_FLOW = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL $(PNR_FLOW_ENV) \
  $(MAKE) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) \
  WORK_HOME=$(PNR_WORK) \
  FLOW_VARIANT=$(PNR_VARIANT) \
  OPENROAD_EXE=$$(command -v $(PNR)) \
  NUM_CORES=$(PNR_CORES) \
  SYNTH_NETLIST_FILES=$(abspath $(SYNTH_NETLIST)) \
  -o $(PNR_RESULTS)/1_2_yosys.v \
  -o $(PNR_RESULTS)/1_2_yosys.sdc

.PHONY: pnr pnr-layout pnr-check
pnr: synth
	@$(MAKE) --no-print-directory pnr-layout
	@$(MAKE) --no-print-directory pnr-check

pnr-layout:
	@$(call FLOW_REQUIRE_TOOL,$(PNR))
	@$(call FLOW_REQUIRE_FILES,$(FLOW_HOME)/Makefile $(PNR_CONFIG) $(SYNTH_NETLIST) $(SYNTH_SDC))
	@rm -rf $(PNR_WORK)
	@mkdir -p $(PNR_RESULTS)
	@cp $(SYNTH_NETLIST) $(PNR_RESULTS)/1_2_yosys.v
	@cp $(SYNTH_SDC) $(PNR_RESULTS)/1_2_yosys.sdc
	@echo "pnr: flow started $$(date -u '+%F %T'), log $(PNR_WORK)/flow.log"
	@start=$$(date +%s); \
	$(PNR_FLOW) > $(PNR_WORK)/flow.log 2>&1; \
	flow_exit=$$?; \
	echo "pnr: flow ended $$(date -u '+%F %T') after $$(( $$(date +%s) - start )) s, exit $$flow_exit"; \
	if [ $$flow_exit -ne 0 ]; then tail -n 40 $(PNR_WORK)/flow.log; exit 1; fi

pnr-check:
	@python3 $(PNR_CHECK) --results $(PNR_RESULTS) --reports $(PNR_REPORTS) --logs $(PNR_LOGS) \
	  --macros $(PNR_MACRO_COUNT) \
	  | tee $(PNR_WORK)/check.txt

# PDCCH decoder
# The same steps on bpd_top, with its own synthesis, config and work folder.
# The work folder is BPD_PNR_DIR, because PNR_DIR on the command line does not
# reach the inner make, and pnr-layout empties its folder first.
BPD_PNR_DIR ?= $(FLOW_BUILD)/pnr-bpd

# laypnr's clock tree takes up to a tenth of the period as skew unless
# -max_skew bounds it, and hold repair pays for all of that. syn/bpd_config.mk
# adds PNR_CTS_ARGS to its CTS_ARGS.
BPD_PNR_VARS = SYNTH_TOP=bpd_top SYNTH_FILELIST=rtl/bpd_top.f SYNTH_SDC=syn/bpd_top.sdc \
  SYNTH_DIR=$(FLOW_BUILD)/synth-bpd BPB_MACROS="$(BPD_MACROS)" \
  PNR_CONFIG=syn/bpd_config.mk PNR_DIR=$(BPD_PNR_DIR) PNR_MACRO_COUNT=6 \
  PNR_FLOW_ENV="PNR_CTS_ARGS='-max_skew 0.3'"

.PHONY: pnr-bpd pnr-bpd-layout pnr-bpd-check
pnr-bpd:
	@$(MAKE) --no-print-directory pnr $(BPD_PNR_VARS)

pnr-bpd-layout:
	@$(MAKE) --no-print-directory pnr-layout $(BPD_PNR_VARS)

pnr-bpd-check:
	@$(MAKE) --no-print-directory pnr-check $(BPD_PNR_VARS)
