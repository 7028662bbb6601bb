# Line and branch coverage of the RTL and the test plan's cover points, measured with Verilator

ifndef BPB_COVERAGE_MK
BPB_COVERAGE_MK := 1

# Targets below are expanded as this file is read, so the test lists must exist.
ifeq ($(strip $(UNIT_TESTS)),)
$(error dv/coverage.mk needs UNIT_TESTS and TOP_TESTS, so include it after them)
endif
ifeq ($(strip $(TOP_TESTS)),)
$(error dv/coverage.mk needs UNIT_TESTS and TOP_TESTS, so include it after them)
endif

# The sub-make reads the same makefiles, also when this file came in by -f.
COV_MAKEFILES := $(addprefix -f ,$(firstword $(MAKEFILE_LIST)) $(lastword $(MAKEFILE_LIST)))

COV_DIR ?= $(BUILD)/coverage
COV_SEED ?= 1
COV_JOBS ?= $(JOBS)
COV_BUILD_THREADS ?= 2
COV_TIMEOUT ?= 1800
COV_MIN_LINE ?= 90
COV_MIN_BRANCH ?= 90

# Cover points of the test plan. Each must be in the coverage data, and each
# of their bins must be hit or waived.
COV_COVER_POINTS := cg_ending.cp_ending \
  cg_decode.cp_list_size cg_decode.cp_depth cg_decode.cp_periods \
  cg_decode.cp_lmax cg_decode.cp_nu cg_decode.x_lmax_nu cg_decode.cp_search \
  cg_inject.cp_kind cg_inject.cp_length cg_inject.x_kind_length \
  cg_corner.cp_corner cg_abort.cp_position cg_flow.cp_backpressure cg_reset.cp_reset
COV_WAIVERS ?= dv/coverage_waivers.txt
VERILATOR_COVERAGE ?= verilator_coverage

# The unit builds run side by side with fewer threads each, and the later -j
# overrides the one in VL_FLAGS. The top-level build is the longest, so it
# keeps every thread and its runs come first in the list to start it first.
COV_VL_FLAGS = $(VL_FLAGS) --coverage-line --coverage-user \
  $(if $(filter top,$(1)),,-j $(COV_BUILD_THREADS))

COV_TOP_NAMES := $(foreach t,$(TOP_TESTS),$(firstword $(subst :, ,$(t))))
COV_RUNS := $(addprefix top_,$(COV_TOP_NAMES)) $(addprefix unit_,$(UNIT_TESTS))
COV_RESULTS := $(addprefix $(COV_DIR)/runs/,$(addsuffix .result,$(COV_RUNS)))

cov_top_args = $(subst +, +,$(word 2,$(subst :, ,$(filter $(1):%,$(TOP_TESTS)))))

.PHONY: coverage cov-runs cov-report

coverage:
	@command -v $(VERILATOR) >/dev/null && command -v $(VERILATOR_COVERAGE) >/dev/null \
	  || { echo "coverage: $(VERILATOR) or $(VERILATOR_COVERAGE) is not on PATH" >&2; exit 127; }
	@rm -rf $(COV_DIR)/runs $(COV_DIR)/annotated $(COV_DIR)/*.txt $(COV_DIR)/*.dat
	@mkdir -p $(COV_DIR)/runs
	@date +%s > $(COV_DIR)/start
	-@$(MAKE) $(COV_MAKEFILES) --no-print-directory -k -j $(COV_JOBS) cov-runs
	@$(MAKE) $(COV_MAKEFILES) --no-print-directory cov-report

cov-runs: $(COV_RESULTS)

# Builds
$(COV_DIR)/vl/%/Vtb: COV_FORCE
	@mkdir -p $(COV_DIR)/vl/$*
	@echo "coverage: building $*"
	@$(VERILATOR) $(call COV_VL_FLAGS,$*) -f $(if $(filter top,$*),dv/tb/files.f,dv/tests/$*/files.f) \
	  --top-module $(if $(filter top,$*),tb_top,tb_$*) -Mdir $(COV_DIR)/vl/$* -o Vtb \
	  > $(COV_DIR)/vl/$*/build.log 2>&1 \
	  || { tail -n 30 $(COV_DIR)/vl/$*/build.log; echo "coverage: build of $* failed" >&2; exit 1; }

COV_FORCE:

.PRECIOUS: $(COV_DIR)/vl/%/Vtb

# Runs
# $(call cov_run,<name>,<binary>,<plusargs>) writes <name>.result with PASS,
# KNOWN or FAIL and the seconds taken. Only a passing run keeps its .dat.
define cov_run
	@start=$$(date +%s); \
	timeout $(COV_TIMEOUT) $(2) +seed=$(COV_SEED) +verilator+rand+reset+2 \
	  +verilator+seed+$$(( $(COV_SEED) + 1 )) $(3) \
	  +verilator+coverage+file+$(COV_DIR)/runs/$(1).dat > $(COV_DIR)/runs/$(1).log 2>&1; \
	exit_code=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	if [ $$exit_code -eq 0 ] && grep -q '^TEST PASSED' $(COV_DIR)/runs/$(1).log \
	    && [ -s $(COV_DIR)/runs/$(1).dat ]; then \
	  result=PASS; \
	else \
	  rm -f $(COV_DIR)/runs/$(1).dat; \
	  if echo " $(KNOWN_ISSUES) " | grep -q " $(1) "; then result=KNOWN; else result=FAIL; fi; \
	  [ $$exit_code -eq 124 ] && echo "coverage: $(1) timed out after $(COV_TIMEOUT) s" >&2; \
	  tail -n 5 $(COV_DIR)/runs/$(1).log; \
	fi; \
	echo "$$result $(1) $${seconds}s exit $$exit_code" | tee $(COV_DIR)/runs/$(1).result
endef

$(COV_DIR)/runs/unit_%.result: $(COV_DIR)/vl/%/Vtb
	$(call cov_run,unit_$*,$<,)

$(COV_DIR)/runs/top_%.result: $(COV_DIR)/vl/top/Vtb
	$(call cov_run,top_$*,$<,$(call cov_top_args,$*))

# Merge and report
# A run without a result had its build fail. A known issue keeps the target
# green as in the test targets, but its coverage is not counted.
cov-report:
	@status=0; \
	for run in $(COV_RUNS); do \
	  if [ ! -f $(COV_DIR)/runs/$$run.result ]; then \
	    echo "FAIL $$run not run" | tee $(COV_DIR)/runs/$$run.result; \
	  fi; \
	done; \
	cat $(COV_RESULTS) > $(COV_DIR)/runs.txt; \
	awk '$$1 == "FAIL" { print "coverage: run " $$2 " failed" > "/dev/stderr"; bad = 1 } \
	  $$1 == "KNOWN" { print "coverage: run " $$2 " failed as listed in dv/known_issues.txt," \
	    " its coverage is left out" } \
	  END { exit bad }' $(COV_DIR)/runs.txt || status=1; \
	dat_files=$$(ls $(COV_DIR)/runs/*.dat 2>/dev/null); \
	if [ -z "$$dat_files" ]; then \
	  echo "coverage: no run wrote coverage" >&2; exit 1; \
	fi; \
	$(VERILATOR_COVERAGE) --write $(COV_DIR)/merged.dat $$dat_files > $(COV_DIR)/merge.log 2>&1 \
	  || { cat $(COV_DIR)/merge.log; echo "coverage: merge failed" >&2; exit 1; }; \
	$(VERILATOR_COVERAGE) --annotate $(COV_DIR)/annotated --annotate-points $(COV_DIR)/merged.dat \
	  > $(COV_DIR)/annotate.log 2>&1 \
	  || { cat $(COV_DIR)/annotate.log; echo "coverage: annotation failed" >&2; status=1; }; \
	echo "coverage: $$(echo $$dat_files | wc -w) runs merged into $(COV_DIR)/merged.dat"; \
	python3 dv/scripts/coverage_report.py $(COV_DIR)/merged.dat --waivers $(COV_WAIVERS) \
	  --rtl-list rtl/bpb_top.f --out $(COV_DIR) \
	  --min-line $(COV_MIN_LINE) --min-branch $(COV_MIN_BRANCH) \
	  --cover-points $(COV_COVER_POINTS) --runs $$dat_files \
	  || status=1; \
	if [ -f $(COV_DIR)/start ]; then \
	  echo "coverage: $$(( $$(date +%s) - $$(cat $(COV_DIR)/start) )) s in all"; \
	fi; \
	if [ $$status -ne 0 ]; then echo "coverage: FAIL" >&2; exit 1; fi; \
	echo "coverage: PASS"

endif
