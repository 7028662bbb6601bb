# Gate-level checks of the netlists, included by the top Makefile

# Tools
EQ ?= eqcheck

GATE_DIR ?= $(FLOW_BUILD)/gate

# Equivalence
# The reference is the RTL as gatesyn ref writes it, with the macros as
# Liberty cells, so both sides are compared at the macro pins.
EQ_THREADS ?= 2
EQ_BUDGET_S ?= 3600
EQ_LIBS = $(realpath $(SYNTH_LIBS))

# Routed netlist of the layout flow, the synthesized netlist that it started
# from, the tree whose RTL that came from, and the stages of its synthesis
EQ_PNR_NETLIST ?= $(PNR_RESULTS)/6_final.v
EQ_PNR_INPUT ?= $(dir $(EQ_PNR_NETLIST))1_2_yosys.v
EQ_PNR_SOURCE ?= $(CURDIR)
EQ_PNR_HINTS ?= $(SYNTH_STAGES)

# Fill, decap and antenna cells carry no logic. The PDK has no tap cell, and
# the clock tree buffers and repair buffers stay in the comparison.
EQ_PNR_IGNORED_CELLS ?= sg13g2_fill_1 sg13g2_fill_2 sg13g2_fill_4 sg13g2_fill_8 \
  sg13g2_decap_4 sg13g2_decap_8 sg13g2_antennanp

# $(call EQ_RUN,<name>,<netlist>,<source tree>,<hints folder>,<ignored cells>)
# eqcheck refuses inputs in its working folder and paths through symbolic
# links, so it runs in the real path of the work folder with copies of its
# inputs in in/. Only exit 0 passes. Where the findings of the reference name
# an x, the job compares it as don't care, as the help of gatesyn ref asks, and
# the pass line says so.
EQ_RUN = $(call FLOW_REQUIRE_TOOL,$(EQ)); \
  $(call FLOW_REQUIRE_TOOL,$(SYN)); \
  $(call FLOW_REQUIRE_FILES,$(2) $(SYNTH_LIBS) $(3)/$(SYNTH_FILELIST)); \
  test -d $(4) || { echo "eq: missing hints folder $(4)" >&2; exit 1; }; \
  start=$$(date +%s); \
  mkdir -p $(GATE_DIR) && work=$$(realpath $(GATE_DIR))/eq-$(1) && rm -rf $$work && mkdir -p $$work/in; \
  cp $(2) $$work/in/net.v && cp -r $(4) $$work/in/stages || exit 1; \
  ( cd $(3) && $(SYN) ref --top $(SYNTH_TOP) $(addprefix --lib ,$(EQ_LIBS)) --threads $(EQ_THREADS) \
      --findings $$work/in/findings.txt -o $$work/in/ref.v -f $(SYNTH_FILELIST) ) > $$work/ref.log 2>&1; \
  ref_exit=$$?; \
  if [ $$ref_exit -ne 0 ] || grep -q -e '^ERROR' -e '^stop ' $$work/ref.log $$work/in/findings.txt \
      || [ ! -s $$work/in/ref.v ]; then \
    tail -n 20 $$work/ref.log; echo "eq: FAIL $(1), no reference (log $$work/ref.log)" >&2; exit 1; \
  fi; \
  unknown=$$(grep -c -E '^(x|undriven|full_case|parallel_case) ' $$work/in/findings.txt); \
  { echo "input_paths:"; \
    echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
    echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
    echo "verilog_design1_top: '$(SYNTH_TOP)'"; \
    echo "verilog_design2_top: '$(SYNTH_TOP)'"; \
    echo "liberty_files: [$(subst $(GATE_SPACE),$(GATE_COMMA) ,$(foreach l,$(EQ_LIBS),'$(l)'))]"; \
    echo "mode: replace"; \
    if [ $$unknown -gt 0 ]; then echo "golden_x: dont_care"; else echo "golden_x: free"; fi; \
    echo "coarse_cells: true"; \
    echo "clock: ['clk']"; \
    echo "hints: ['in/stages']"; \
    $(if $(strip $(5)),echo "ignored_cells: [$(subst $(GATE_SPACE),$(GATE_COMMA) ,$(strip $(5)))]";) \
    echo "budget_wall_s: $(EQ_BUDGET_S)"; \
    echo "threads: $(EQ_THREADS)"; \
    echo "report_json: 'report.json'"; \
    echo "log_file: 'eqcheck.log'"; \
  } > $$work/job.yaml; \
  ( cd $$work && timeout $$(( $(EQ_BUDGET_S) + 600 )) $(EQ) --config job.yaml ) > $$work/eqcheck.out 2>&1; \
  eq_exit=$$?; \
  grep -v -e '^generated-by:' -e 'the search is at work' $$work/eqcheck.out | tail -n 20; \
  echo "eq: $(1) took $$(( $$(date +%s) - start )) s, golden_x $$([ $$unknown -gt 0 ] && echo dont_care || echo free)"; \
  case $$eq_exit in \
    0) echo "eq: PASS $(1), $(notdir $(2)) equal to the RTL (work $$work)" ;; \
    1) echo "eq: FAIL $(1), not equivalent (report $$work/report.json)" >&2; exit 1 ;; \
    2) echo "eq: FAIL $(1), no answer within $(EQ_BUDGET_S) s (report $$work/report.json)" >&2; exit 1 ;; \
    *) echo "eq: FAIL $(1), exit $$eq_exit (log $$work/eqcheck.out)" >&2; exit 1 ;; \
  esac

# $(call EQ_NETS_RUN,<name>,<golden netlist>,<netlist>,<ignored cells>)
# Two netlists of library cells, so no reference and no hints.
EQ_NETS_RUN = $(call FLOW_REQUIRE_TOOL,$(EQ)); \
  $(call FLOW_REQUIRE_FILES,$(2) $(3) $(SYNTH_LIBS)); \
  start=$$(date +%s); \
  mkdir -p $(GATE_DIR) && work=$$(realpath $(GATE_DIR))/eq-$(1) && rm -rf $$work && mkdir -p $$work/in; \
  cp $(2) $$work/in/golden.v && cp $(3) $$work/in/net.v || exit 1; \
  { echo "input_paths: ['in/golden.v', 'in/net.v']"; \
    echo "verilog_design1_top: '$(SYNTH_TOP)'"; \
    echo "verilog_design2_top: '$(SYNTH_TOP)'"; \
    echo "liberty_files: [$(subst $(GATE_SPACE),$(GATE_COMMA) ,$(foreach l,$(EQ_LIBS),'$(l)'))]"; \
    echo "mode: replace"; \
    echo "clock: ['clk']"; \
    $(if $(strip $(4)),echo "ignored_cells: [$(subst $(GATE_SPACE),$(GATE_COMMA) ,$(strip $(4)))]";) \
    echo "budget_wall_s: $(EQ_BUDGET_S)"; \
    echo "threads: $(EQ_THREADS)"; \
    echo "report_json: 'report.json'"; \
    echo "log_file: 'eqcheck.log'"; \
  } > $$work/job.yaml; \
  ( cd $$work && timeout $$(( $(EQ_BUDGET_S) + 600 )) $(EQ) --config job.yaml ) > $$work/eqcheck.out 2>&1; \
  eq_exit=$$?; \
  grep -v -e '^generated-by:' -e 'the search is at work' $$work/eqcheck.out | tail -n 20; \
  echo "eq: $(1) took $$(( $$(date +%s) - start )) s"; \
  case $$eq_exit in \
    0) echo "eq: PASS $(1), $(notdir $(3)) equal to $(notdir $(2)) (work $$work)" ;; \
    1) echo "eq: FAIL $(1), not equivalent (report $$work/report.json)" >&2; exit 1 ;; \
    2) echo "eq: FAIL $(1), no answer within $(EQ_BUDGET_S) s (report $$work/report.json)" >&2; exit 1 ;; \
    *) echo "eq: FAIL $(1), exit $$eq_exit (log $$work/eqcheck.out)" >&2; exit 1 ;; \
  esac

GATE_COMMA := ,
GATE_SPACE := $(subst ,, )

.PHONY: eq-synth eq-pnr gate-sim gate-xcheck gate

# Synthesized netlist, made first when missing
eq-synth:
	@test -f $(SYNTH_NETLIST) -a -d $(SYNTH_STAGES) || $(MAKE) --no-print-directory synth
	@$(call EQ_RUN,synth,$(SYNTH_NETLIST),$(CURDIR),$(SYNTH_STAGES),)

# Routed netlist, made by make pnr and never here
# A direct proof against the RTL found no answer in 25 minutes, so it goes in
# two steps: the routed netlist against the synthesized one that the layout
# started from, then that one against the RTL.
eq-pnr:
	@test -f $(EQ_PNR_NETLIST) -a -f $(EQ_PNR_INPUT) || { \
	  echo "eq: FAIL pnr, no routed netlist at $(EQ_PNR_NETLIST) or no layout input at $(EQ_PNR_INPUT) (run make pnr, or set EQ_PNR_NETLIST)" >&2; \
	  exit 1; }
	@$(call EQ_NETS_RUN,pnr-route,$(abspath $(EQ_PNR_INPUT)),$(abspath $(EQ_PNR_NETLIST)),$(EQ_PNR_IGNORED_CELLS))
	@$(call EQ_RUN,pnr-synth,$(abspath $(EQ_PNR_INPUT)),$(abspath $(EQ_PNR_SOURCE)),$(abspath $(EQ_PNR_HINTS)),)
	@echo "eq: PASS pnr, $(notdir $(EQ_PNR_NETLIST)) equal to the RTL in two steps"

# Simulation of the synthesized netlist
# Fully four-state, with the kit's cell models and without their specify
# blocks, so the run is zero-delay.
GATE_SIM_NETLIST ?= $(SYNTH_NETLIST)
GATE_CELL_MODELS = $(SG13G2_REF)/sg13g2_stdcell/verilog/sg13g2_stdcell.v \
  $(SG13G2_REF)/sg13g2_stdcell/verilog/sg13g2_udp.v
GATE_SIM_TEST ?= +test=lists +jobs=8 +backpressure=50 +min_records=8
GATE_SIM_TOP ?= tb_gate
GATE_SIM_FILES ?= dv/gate/files.f
GATE_XCHECK_TOP ?= tb_gate_xcheck
GATE_XCHECK_FILES ?= dv/gate/xcheck.f

# $(call GATE_FILES,<file list>,<own list>)
GATE_FILES = mkdir -p $(dir $(1)) && \
  { echo "-f $(2)"; echo "$(abspath $(GATE_SIM_NETLIST))"; \
    $(foreach m,$(GATE_CELL_MODELS),echo "-v $(m)";) } > $(1)

gate-sim gate-xcheck: SIM_RANDOM_START_MODULES :=
gate-sim gate-xcheck: SIM_FLAGS += -nospecify

gate-sim:
	@test -f $(GATE_SIM_NETLIST) || $(MAKE) --no-print-directory synth
	@$(call FLOW_REQUIRE_FILES,$(GATE_SIM_NETLIST) $(GATE_CELL_MODELS))
	@$(call GATE_FILES,$(GATE_DIR)/sim/files.f,$(GATE_SIM_FILES))
	@start=$$(date +%s); \
	( $(call SIM_RUN,$(GATE_DIR)/sim/files.f,$(GATE_SIM_TOP),$(SEED),$(GATE_DIR)/sim,+seed=$(SEED) $(GATE_SIM_TEST)) ) \
	  && grep -q '^TEST PASSED' $(GATE_DIR)/sim/sim.log; \
	sim_exit=$$?; \
	grep -E '^[0-9]+ (records|jobs accepted)' $(GATE_DIR)/sim/sim.log; \
	echo "gate-sim: $$(( $$(date +%s) - start )) s"; \
	exit $$sim_exit

gate-xcheck:
	@test -f $(GATE_SIM_NETLIST) || $(MAKE) --no-print-directory synth
	@$(call FLOW_REQUIRE_FILES,$(GATE_SIM_NETLIST) $(GATE_CELL_MODELS))
	@$(call GATE_FILES,$(GATE_DIR)/xcheck/files.f,$(GATE_XCHECK_FILES))
	@start=$$(date +%s); \
	( $(call SIM_RUN,$(GATE_DIR)/xcheck/files.f,$(GATE_XCHECK_TOP),$(SEED),$(GATE_DIR)/xcheck,) ) \
	  && grep -q '^TEST PASSED' $(GATE_DIR)/xcheck/sim.log; \
	sim_exit=$$?; \
	echo "gate-xcheck: $$(( $$(date +%s) - start )) s"; \
	exit $$sim_exit

# All of them on a new synthesis. The routed netlist is checked only when the
# layout has made one, and its absence fails the target.
gate:
	@$(MAKE) --no-print-directory synth
	@failed=""; \
	for check in eq-synth gate-sim gate-xcheck eq-pnr; do \
	  if $(MAKE) --no-print-directory $$check; then echo "gate: PASS $$check"; \
	  else echo "gate: FAIL $$check"; failed="$$failed $$check"; fi; \
	done; \
	if [ -n "$$failed" ]; then echo "gate: failed:$$failed" >&2; exit 1; fi

# PDCCH decoder
# The same targets on bpd_top, run by make with the settings of synth-bpd and
# the testbenches of the decoder. They work in build/gate-bpd, so the PBCH
# results are left alone.
BPD_SYNTH_DIR ?= $(FLOW_BUILD)/synth-bpd
BPD_PNR_DIR ?= $(FLOW_BUILD)/pnr-bpd
BPD_GATE_DIR ?= $(FLOW_BUILD)/gate-bpd
BPD_GATE_SIM_TEST ?= +test=gate +occasions=8 +bp=50
BPD_GATE = $(MAKE) --no-print-directory \
  SYNTH_TOP=bpd_top SYNTH_FILELIST=rtl/bpd_top.f SYNTH_SDC=syn/bpd_top.sdc \
  SYNTH_DIR=$(BPD_SYNTH_DIR) BPB_MACROS="$(BPD_MACROS)" PNR_DIR=$(BPD_PNR_DIR) \
  GATE_DIR=$(BPD_GATE_DIR) GATE_SIM_TEST="$(BPD_GATE_SIM_TEST)" \
  GATE_SIM_TOP=tb_bpd_gate GATE_SIM_FILES=dv/gate/bpd_files.f \
  GATE_XCHECK_TOP=tb_bpd_gate_xcheck GATE_XCHECK_FILES=dv/gate/bpd_xcheck.f

.PHONY: eq-synth-bpd eq-pnr-bpd gate-sim-bpd gate-xcheck-bpd gate-bpd
eq-synth-bpd eq-pnr-bpd gate-sim-bpd gate-xcheck-bpd gate-bpd:
	+@$(BPD_GATE) $(@:-bpd=)
