# Beysehir-PBCH build and test entry points
SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c

BUILD ?= build
SEED ?= 1
JOBS ?= $(shell nproc)

include tools/flow.mk
include tools/pnr.mk
include tools/gate.mk

VERILATOR ?= verilator
SLANG ?= slang
VL_FLAGS ?= --binary --assert --timing -Wall -Wno-fatal -O2 --x-assign unique --x-initial unique \
  -j $(JOBS) -CFLAGS -O1

# Unit tests: dv/tests/<name>/files.f with top tb_<name>
UNIT_TESTS := ram regs ingest rrc mask post scd list seq model

# Top-level tests: name, then plusargs
TOP_TESTS := \
  smoke:+test=smoke \
  cases_noiseless:+test=cases+cases=dv/tests/cases/noiseless.txt \
  cases_single:+test=cases+cases=dv/tests/cases/single_l8.txt \
  cases_threshold:+test=cases+cases=dv/tests/cases/threshold.txt \
  cases_length:+test=cases+cases=dv/tests/cases/length.txt \
  lists:+test=lists \
  known_b2b:+test=known_b2b \
  fullscale:+test=fullscale \
  allzero:+test=allzero \
  length:+test=length \
  throughput:+test=throughput \
  reset:+test=reset \
  unconfigured:+test=unconfigured \
  combine:+test=combine \
  regs:+test=regs \
  errors:+test=errors \
  cfg_combine:+test=cases_cfg+cases=dv/tests/cases/combine.txt \
  cfg_hypothesis_crc:+test=cases_cfg+cases=dv/tests/cases/hypothesis_crc.txt \
  cfg_lmax64:+test=cases_cfg+cases=dv/tests/cases/lmax64.txt \
  cfg_gap513:+test=cases_cfg+cases=dv/tests/cases/gap513.txt \
  commit_beat:+test=commit_beat \
  commit16:+test=commit16 \
  flush_marked:+test=flush_marked \
  abort_beat:+test=abort_beat \
  reset_mid:+test=reset_mid \
  meet:+test=meet \
  retarget:+test=retarget+jobs=400 \
  known_unfrozen:+test=known_unfrozen \
  abort_ports:+test=abort_ports \
  retarget_loss:+test=retarget_loss+jobs=300 \
  abort_load:+test=abort_load \

# PDCCH decoder: unit tests (dv/tests/<name>/, top tb_<name>) and
# top-level tests (dv/bpd_tb/, top tb_bpd_top), name then plusargs
BPD_UNIT_TESTS := bpd_model bpd_frozen bpd_core bpd_ingest bpd_rrc bpd_search bpd_regs bpd_seq bpd_post
BPD_TOP_TESTS := \
  smoke:+test=smoke \
  random:+test=random \
  modes:+test=modes \
  boundary:+test=boundary \
  sizes:+test=sizes \
  ncce:+test=ncce \
  coreset:+test=coreset \
  sets:+test=sets \
  jobless:+test=jobless \
  rnti:+test=rnti \
  dup:+test=dup \
  extremes:+test=extremes \
  malformed:+test=malformed \
  commit:+test=commit \
  abort:+test=abort \
  reset:+test=reset \
  backpressure:+test=backpressure \
  throughput:+test=throughput \
  latency:+test=latency \
  retarget:+test=retarget \
  live:+test=live \
  races:+test=races \
  abort_stream:+test=abort_stream \
  abort_queue:+test=abort_queue \
  abort_stall:+test=abort_stall \
  retarget_stall:+test=retarget_stall \
  abort_loss:+test=abort_loss \
  commit_refuse:+test=commit_refuse \
  generation:+test=generation \
  bp_patterns:+test=bp_patterns \
  slots:+test=slots \
  reset_mid:+test=reset_mid \
  malformed_ncce:+test=malformed_ncce \
  phases:+test=phases \
  reset_phase:+test=reset_phase \
  list_rnti:+test=list_rnti \
  abort_slot:+test=abort_slot \
  abort_release:+test=abort_release

# SSB synchronizer: unit tests (dv/tests/<name>/, top tb_<name>) and
# top-level tests (dv/bss_tb/, top tb_bss_top), name then plusargs
BSS_UNIT_TESTS := bss_ingest bss_pss bss_peak bss_regs bss_fft bss_sss bss_dmrs bss_seq
BSS_TOP_TESTS := \
  model:+test=model \
  smoke:+test=smoke \
  regs:+test=regs \
  cases_advance0:+test=cases+cases=dv/tests/cases/bss_advance0.txt \
  cases_advance17:+test=cases+cases=dv/tests/cases/bss_advance17.txt \
  cases_channel:+test=cases+cases=dv/tests/cases/bss_channel.txt \
  cases_fullscale:+test=cases+cases=dv/tests/cases/bss_fullscale.txt \
  cases_ids:+test=cases+cases=dv/tests/cases/bss_ids.txt \
  cases_lmax4:+test=cases+cases=dv/tests/cases/bss_lmax4.txt \
  cases_lmax64:+test=cases+cases=dv/tests/cases/bss_lmax64.txt \
  cases_lsb:+test=cases+cases=dv/tests/cases/bss_lsb.txt \
  cases_segment:+test=cases+cases=dv/tests/cases/bss_segment.txt \
  cases_single:+test=cases+cases=dv/tests/cases/bss_single.txt \
  cases_window:+test=cases+cases=dv/tests/cases/bss_window.txt \
  cases_zero:+test=cases+cases=dv/tests/cases/bss_zero.txt \
  directed:+test=directed \
  random:+test=random \
  throughput:+test=throughput \
  latency:+test=latency \
  tail:+test=tail \
  commit:+test=commit \
  recommit:+test=recommit \
  flush:+test=flush \
  commands:+test=commands \
  rate:+test=rate \
  drop:+test=drop \
  load_b:+test=load_b \
  load_d:+test=load_d+full=1 \
  seg_ssb:+test=seg_ssb \
  seg_window:+test=seg_window \
  seg_close:+test=seg_close \
  seg_read:+test=seg_read \
  retune:+test=retune \
  flush_full:+test=flush_full \
  flush_twice:+test=flush_twice \
  flush_wait:+test=flush_wait \
  flush_edge:+test=flush_edge \
  overload:+test=overload \
  rate_burst:+test=rate_burst \
  cfg_fields:+test=cfg_fields \
  cfg_refused:+test=cfg_refused \
  cfg_search:+test=cfg_search \
  cfg_enqueue:+test=cfg_enqueue \
  cfg_disable:+test=cfg_disable \
  extreme_zero:+test=extreme_zero \
  extreme_lsb:+test=extreme_lsb \
  extreme_fullscale:+test=extreme_fullscale \
  clear:+test=clear \
  irq:+test=irq \
  reset_phases:+test=reset_phases \
  reset_early:+test=reset_early \
  flush_grid:+test=flush_grid \
  reset_apb:+test=reset_apb

# Units whose mutants run in CI
MUTANT_UNITS := scd list ingest rrc mask post seq regs
BPD_MUTANT_UNITS := bpd_core bpd_frozen bpd_ingest bpd_rrc bpd_search bpd_seq bpd_post bpd_regs
BSS_MUTANT_UNITS := bss_ingest bss_pss bss_peak bss_regs bss_fft bss_sss bss_dmrs bss_seq

# Tests that fail today, each with its reason in dv/known_issues.txt
KNOWN_ISSUES := $(shell test -f dv/known_issues.txt && grep -v '^\#' dv/known_issues.txt | awk 'NF {print $$1}')

RESULTS := $(BUILD)/results

.PHONY: all lint test test-py test-unit test-top test-sim elab synth ci clean summary mutants \
  lint-bpd test-bpd test-bpd-unit test-bpd-top test-bpd-py test-bpd-sim \
  lint-bss test-bss test-bss-unit test-bss-top test-bss-py

all: lint test elab

# Lint of the shipped build
lint:
	@mkdir -p $(BUILD)/lint
	$(VERILATOR) --lint-only -Wall -f rtl/bpb_top.f -f dv/models/models.f --top-module bpb_top
	$(SLANG) -f rtl/bpb_top.f -f dv/models/models.f --top bpb_top --quiet
	@echo "lint: PASS bpb_top"

lint-bpd:
	$(VERILATOR) --lint-only -Wall -f rtl/bpd_top.f -f dv/models/models.f --top-module bpd_top
	$(SLANG) -f rtl/bpd_top.f -f dv/models/models.f --top bpd_top --quiet
	@echo "lint: PASS bpd_top"

lint-bss:
	$(VERILATOR) --lint-only -Wall -f rtl/bss_top.f -f dv/models/models.f --top-module bss_top
	$(SLANG) -f rtl/bss_top.f -f dv/models/models.f --top bss_top --quiet
	@echo "lint: PASS bss_top"

# Verilator builds, one per testbench
$(BUILD)/vl/%/Vtb: FORCE
	@mkdir -p $(BUILD)/vl/$*
	@$(VERILATOR) $(VL_FLAGS) -f $(if $(filter top,$*),dv/tb/files.f,dv/tests/$*/files.f) \
	  --top-module $(if $(filter top,$*),tb_top,tb_$*) -Mdir $(BUILD)/vl/$* -o Vtb \
	  > $(BUILD)/vl/$*/build.log 2>&1 || { tail -n 30 $(BUILD)/vl/$*/build.log; exit 1; }

$(BUILD)/vl/bpd_top/Vtb: FORCE
	@mkdir -p $(BUILD)/vl/bpd_top
	@$(VERILATOR) $(VL_FLAGS) -f dv/bpd_tb/files.f --top-module tb_bpd_top -Mdir $(BUILD)/vl/bpd_top -o Vtb \
	  > $(BUILD)/vl/bpd_top/build.log 2>&1 || { tail -n 30 $(BUILD)/vl/bpd_top/build.log; exit 1; }

$(BUILD)/vl/bss_top/Vtb: FORCE
	@mkdir -p $(BUILD)/vl/bss_top
	@$(VERILATOR) $(VL_FLAGS) -f dv/bss_tb/files.f --top-module tb_bss_top -Mdir $(BUILD)/vl/bss_top -o Vtb \
	  > $(BUILD)/vl/bss_top/build.log 2>&1 || { tail -n 30 $(BUILD)/vl/bss_top/build.log; exit 1; }

FORCE:

# Expected results
# Every target that writes results lists <name>.expected for each of them
# ahead of its build, so the name is recorded also when the build fails.
# Summary counts an expected name without a result as failed.
expected = $(patsubst %,$(RESULTS)/%.expected,$(1))
test_names = $(foreach t,$(1),$(firstword $(subst :, ,$(t))))

$(RESULTS)/%.expected:
	@mkdir -p $(@D) && touch $@

.PRECIOUS: $(RESULTS)/%.expected

# One test: $(call run_test,<name>,<binary>,<plusargs>)
define run_test
	@mkdir -p $(RESULTS)
	@if $(2) +seed=$(SEED) +verilator+rand+reset+2 +verilator+seed+$$(( $(SEED) + 1 )) \
	    $(subst +, +,$(3)) > $(RESULTS)/$(1).log 2>&1 \
	    && grep -q '^TEST PASSED' $(RESULTS)/$(1).log; then \
	  echo "PASS $(1)" | tee $(RESULTS)/$(1).result; \
	elif echo " $(KNOWN_ISSUES) " | grep -q " $(1) "; then \
	  echo "KNOWN $(1)" | tee $(RESULTS)/$(1).result; \
	else \
	  tail -n 20 $(RESULTS)/$(1).log; echo "FAIL $(1)" | tee $(RESULTS)/$(1).result; \
	fi
endef

test-unit: $(addprefix unit-,$(UNIT_TESTS))

unit-%: $(call expected,unit_%) $(BUILD)/vl/%/Vtb
	$(call run_test,unit_$*,$(BUILD)/vl/$*/Vtb,)

# One top-level test as its own recipe lines: $(call run_top,<name>:<plusargs>)
define run_top
$(call run_test,top_$(firstword $(subst :, ,$(1))),$(BUILD)/vl/top/Vtb,$(word 2,$(subst :, ,$(1))))

endef

test-top: $(call expected,$(addprefix top_,$(call test_names,$(TOP_TESTS)))) $(BUILD)/vl/top/Vtb
	$(foreach t,$(TOP_TESTS),$(call run_top,$(t)))

# PDCCH decoder tests
define run_bpd_top
$(call run_test,bpd_top_$(firstword $(subst :, ,$(1))),$(BUILD)/vl/bpd_top/Vtb,$(word 2,$(subst :, ,$(1))))

endef

test-bpd-unit: $(addprefix unit-,$(BPD_UNIT_TESTS))

test-bpd-top: $(call expected,$(addprefix bpd_top_,$(call test_names,$(BPD_TOP_TESTS)))) \
  $(if $(strip $(BPD_TOP_TESTS)),$(BUILD)/vl/bpd_top/Vtb)
	$(foreach t,$(BPD_TOP_TESTS),$(call run_bpd_top,$(t)))

test-bpd: test-bpd-unit test-bpd-top

# SSB synchronizer tests
define run_bss_top
$(call run_test,bss_top_$(firstword $(subst :, ,$(1))),$(BUILD)/vl/bss_top/Vtb,$(word 2,$(subst :, ,$(1))))

endef

test-bss-unit: $(addprefix unit-,$(BSS_UNIT_TESTS))

test-bss-top: $(call expected,$(addprefix bss_top_,$(call test_names,$(BSS_TOP_TESTS)))) \
  $(if $(strip $(BSS_TOP_TESTS)),$(BUILD)/vl/bss_top/Vtb)
	$(foreach t,$(BSS_TOP_TESTS),$(call run_bss_top,$(t)))

test-bss: test-bss-py test-bss-unit test-bss-top

# SSB synchronizer retuning over 200 segments of 5 ms at 30 kHz, outside CI
.PHONY: bss-retune-full
bss-retune-full: $(BUILD)/vl/bss_top/Vtb
	$(call run_test,bss_top_retune_full,$(BUILD)/vl/bss_top/Vtb,+test=retune+long)

# PDCCH decoder retargeting loss over 1,000 occasions per run, outside CI
.PHONY: bpd-retarget-full
bpd-retarget-full: $(BUILD)/vl/bpd_top/Vtb
	$(call run_test,bpd_top_retarget_full,$(BUILD)/vl/bpd_top/Vtb,+test=retarget+long)

# Retargeting over the requirements' 10,000 jobs, outside CI
.PHONY: retarget-full
retarget-full: $(BUILD)/vl/top/Vtb
	$(call run_test,top_retarget_full,$(BUILD)/vl/top/Vtb,+test=retarget_loss+jobs=10000)

# Top-level smoke and unit tests again in the team simulator
test-sim: $(call expected,$(addprefix sim_,$(UNIT_TESTS)) sim_top_smoke)
	@mkdir -p $(RESULTS)
	@for t in $(UNIT_TESTS); do \
	  if ( $(call SIM_RUN,dv/tests/$$t/files.f,tb_$$t,$(SEED),$(BUILD)/sim/$$t,+seed=$(SEED)) ); then \
	    echo "PASS sim_$$t" | tee $(RESULTS)/sim_$$t.result; \
	  else echo "FAIL sim_$$t" | tee $(RESULTS)/sim_$$t.result; fi; \
	done
	@if ( $(call SIM_RUN,dv/tb/files.f,tb_top,$(SEED),$(BUILD)/sim/top,+seed=$(SEED) +test=smoke) ); then \
	  echo "PASS sim_top_smoke" | tee $(RESULTS)/sim_top_smoke.result; \
	else echo "FAIL sim_top_smoke" | tee $(RESULTS)/sim_top_smoke.result; fi

# PDCCH decoder unit tests and a top-level test again in the team simulator
test-bpd-sim: SIM_RANDOM_START_MODULES = bpd_top
test-bpd-sim: $(call expected,$(addprefix sim_,$(BPD_UNIT_TESTS)) sim_bpd_top_smoke)
	@mkdir -p $(RESULTS)
	@for t in $(BPD_UNIT_TESTS); do \
	  if ( $(call SIM_RUN,dv/tests/$$t/files.f,tb_$$t,$(SEED),$(BUILD)/sim/$$t,+seed=$(SEED)) ); then \
	    echo "PASS sim_$$t" | tee $(RESULTS)/sim_$$t.result; \
	  else echo "FAIL sim_$$t" | tee $(RESULTS)/sim_$$t.result; fi; \
	done
	@if ( $(call SIM_RUN,dv/bpd_tb/files.f,tb_bpd_top,$(SEED),$(BUILD)/sim/bpd_top,+seed=$(SEED) +test=smoke) ); then \
	  echo "PASS sim_bpd_top_smoke" | tee $(RESULTS)/sim_bpd_top_smoke.result; \
	else echo "FAIL sim_bpd_top_smoke" | tee $(RESULTS)/sim_bpd_top_smoke.result; fi

# Python self test of the DCI transmit chain
test-bpd-py: $(call expected,py_pdcch_tx)
	@mkdir -p $(RESULTS)
	@if python3 dv/scripts/test_pdcch_tx.py > $(RESULTS)/py_pdcch_tx.log 2>&1; then \
	  echo "PASS py_pdcch_tx" | tee $(RESULTS)/py_pdcch_tx.result; \
	else tail -n 20 $(RESULTS)/py_pdcch_tx.log; echo "FAIL py_pdcch_tx" | tee $(RESULTS)/py_pdcch_tx.result; fi

# Python self test of the SSB transmit chain
test-bss-py: $(call expected,py_ssb_tx)
	@mkdir -p $(RESULTS)
	@if python3 dv/scripts/test_ssb_tx.py > $(RESULTS)/py_ssb_tx.log 2>&1; then \
	  echo "PASS py_ssb_tx" | tee $(RESULTS)/py_ssb_tx.result; \
	else tail -n 20 $(RESULTS)/py_ssb_tx.log; echo "FAIL py_ssb_tx" | tee $(RESULTS)/py_ssb_tx.result; fi

# Python self test of the transmit chain and case files
test-py: $(call expected,py_tx)
	@mkdir -p $(RESULTS)
	@if python3 dv/scripts/test_pbch_tx.py > $(RESULTS)/py_tx.log 2>&1; then \
	  echo "PASS py_tx" | tee $(RESULTS)/py_tx.result; \
	else tail -n 20 $(RESULTS)/py_tx.log; echo "FAIL py_tx" | tee $(RESULTS)/py_tx.result; fi

# Deliberate one-line RTL faults of dv/mutants/table.tsv, each against its unit test
mutants: $(call expected,mutants)
	@mkdir -p $(RESULTS)
	-@$(CI_CACHE) python3 dv/mutants/mutants.py run --jobs $$(( $(JOBS) / 2 > 2 ? $(JOBS) / 2 : 2 )) \
	  --units $(MUTANT_UNITS) $(BPD_MUTANT_UNITS) $(BSS_MUTANT_UNITS)
	@if [ -s $(BUILD)/mutants/results.txt ]; then cp $(BUILD)/mutants/results.txt $(RESULTS)/mutants.result; \
	else echo "FAIL mutants no results" > $(RESULTS)/mutants.result; fi

test:
	@rm -rf $(RESULTS)
	-@$(MAKE) --no-print-directory -k test-py test-unit test-top test-sim test-bpd-py test-bpd test-bpd-sim \
	  test-bss
	@$(MAKE) --no-print-directory summary

# A make target as one CI check: $(call check,<name>,<target>)
define check
	@mkdir -p $(RESULTS)
	@if $(MAKE) --no-print-directory $(2) > $(RESULTS)/$(1).log 2>&1; then \
	  echo "PASS $(1)" | tee $(RESULTS)/$(1).result; \
	else tail -n 30 $(RESULTS)/$(1).log; echo "FAIL $(1)" | tee $(RESULTS)/$(1).result; fi
endef

# CI runs every check once, side by side. The unit and top-level tests of both
# blocks run once each, from the coverage build with assertions on, so every
# run counts both as a test and toward coverage.
CI_CHECKS := ci-coverage ci-mutants ci-formal ci-lint ci-elab ci-py ci-sim \
  ci-bpd-lint ci-bpd-elab ci-bpd-py ci-bpd-sim ci-bss-lint ci-bss-elab ci-bss-test ci-bss-py
.PHONY: $(CI_CHECKS)

# Every Verilator build of CI goes through the compiler cache. The cache is
# kept in the build folder, so a fresh clone starts with an empty one.
CI_CACHE = OBJCACHE=ccache CCACHE_DIR=$(abspath $(BUILD))/ccache

ci:
	@rm -rf $(RESULTS)
	@mkdir -p $(RESULTS)
	@date +%s > $(RESULTS)/ci.start
	-@$(CI_CACHE) $(MAKE) --no-print-directory -k -j $(words $(CI_CHECKS)) $(CI_CHECKS)
	@echo "ci: $$(( $$(date +%s) - $$(cat $(RESULTS)/ci.start) )) s on $(JOBS) cores"
	@$(MAKE) --no-print-directory summary

ci-lint: $(call expected,lint)
	$(call check,lint,lint)

ci-elab: $(call expected,elab)
	$(call check,elab,elab)

ci-formal: $(call expected,formal)
	$(call check,formal,formal)

ci-py: test-py

ci-sim: test-sim

# One line for each run and one for each block's report. A block that was
# not reported fails.
ci-coverage:
	@mkdir -p $(RESULTS)
	@$(MAKE) --no-print-directory coverage > $(RESULTS)/coverage.log 2>&1 \
	  || tail -n 30 $(RESULTS)/coverage.log
	@$(foreach block,$(COV_BLOCKS),\
	  if [ -f $(COV_OUT_$(block))/report.result ]; then \
	    cp $(COV_OUT_$(block))/report.result $(RESULTS)/coverage_$(block).result; \
	  else echo "FAIL coverage_$(block) not reported" > $(RESULTS)/coverage_$(block).result; fi; \
	  for result in $(COV_OUT_$(block))/runs/*.result; do \
	    test -f "$$result" && cp "$$result" $(RESULTS)/; \
	  done;) true
	@cat $(foreach block,$(COV_BLOCKS),$(RESULTS)/coverage_$(block).result)

ci-mutants: mutants

ci-bpd-lint: $(call expected,lint_bpd)
	$(call check,lint_bpd,lint-bpd)

ci-bpd-elab: $(call expected,elab_bpd)
	$(call check,elab_bpd,elab-bpd)

ci-bpd-py: test-bpd-py

ci-bpd-sim: test-bpd-sim

ci-bss-lint: $(call expected,lint_bss)
	$(call check,lint_bss,lint-bss)

ci-bss-elab: $(call expected,elab_bss)
	$(call check,elab_bss,elab-bss)

ci-bss-py: test-bss-py

# The SSB tests of test-bss, each top-level test as a target of its own, so
# that they run side by side rather than one after another
ci-bss-test: $(addprefix unit-,$(BSS_UNIT_TESTS)) bss-sens-ci \
  $(foreach t,$(BSS_TOP_TESTS),bss-top-$(firstword $(subst :, ,$(t))))

# The short sensitivity, false-detection and measurement run on the test
# build. Its figures are indicative, and it fails only when a run cannot run
# or a record differs from the model.
bss-sens-ci: $(call expected,bss_sens_quick) $(BUILD)/vl/bss_top/Vtb
	@mkdir -p $(RESULTS)
	@if python3 dv/scripts/bss_sens.py --binary $(BUILD)/vl/bss_top/Vtb --processes 2 \
	    --build $(BUILD)/bss_sens_ci quick > $(RESULTS)/bss_sens_quick.log 2>&1; then \
	  echo "PASS bss_sens_quick" | tee $(RESULTS)/bss_sens_quick.result; \
	else tail -n 20 $(RESULTS)/bss_sens_quick.log; \
	  echo "FAIL bss_sens_quick" | tee $(RESULTS)/bss_sens_quick.result; fi

bss-top-%: $(call expected,bss_top_%) $(BUILD)/vl/bss_top/Vtb
	$(call run_test,bss_top_$*,$(BUILD)/vl/bss_top/Vtb,$(word 2,$(subst :, ,$(filter $*:%,$(BSS_TOP_TESTS)))))

summary:
	@{ for expected in $(RESULTS)/*.expected; do \
	    test -f "$$expected" && test ! -f "$${expected%.expected}.result" \
	      && echo "MISSING $$(basename "$$expected" .expected)"; \
	  done; cat $(RESULTS)/*.result 2>/dev/null; } | awk '\
	  $$1 == "PASS" { pass++ } $$1 == "FAIL" { fail++; print "failed: " $$2 } \
	  $$1 == "MISSING" { fail++; print "failed: " $$2 " no result" } \
	  $$1 == "KNOWN" { known++; print "known issue: " $$2 } \
	  $$1 == "WAIVED" { print "waived: " $$0 } \
	  END { if (known > 0) printf "%d known issues failed as listed in dv/known_issues.txt\n", known; \
	        printf "%d passed, %d failed\n", pass, fail; exit (fail > 0) }'

clean:
	rm -rf $(BUILD)

include dv/coverage.mk
include dv/bler.mk
include dv/bpd_rate.mk
include dv/bss_sens.mk
include formal/formal.mk

# The coverage runs are named in dv/coverage.mk, so this comes after it
ci-coverage: $(call expected,$(foreach block,$(COV_BLOCKS),coverage_$(block) $(COV_RUNS_$(block))))
