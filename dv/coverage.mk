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
ifeq ($(strip $(BPD_UNIT_TESTS)),)
$(error dv/coverage.mk needs BPD_UNIT_TESTS and BPD_TOP_TESTS, so include it after them)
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
VERILATOR_COVERAGE ?= verilator_coverage

# Blocks
# Each block has its own runs, merge and report. Its figures count only the
# RTL files of its prefix, so the bpb_ units that the PDCCH decoder reuses
# unchanged are counted with the PBCH block alone.
COV_BLOCKS ?= pbch bpd

# PBCH block. Each cover point of the test plan must be in the coverage data,
# and each of their bins must be hit or waived.
COV_TITLE_pbch := PBCH block
COV_OUT_pbch := $(COV_DIR)
COV_RTL_pbch := rtl/bpb_top.f
COV_PREFIX_pbch := bpb_
COV_COVER_POINTS := cg_ending.cp_ending \
  cg_decode.cp_list_size cg_decode.cp_depth cg_decode.cp_periods \
  cg_decode.cp_lmax cg_decode.cp_nu cg_decode.x_lmax_nu cg_decode.cp_search \
  cg_inject.cp_kind cg_inject.cp_length cg_inject.x_kind_length \
  cg_corner.cp_corner cg_abort.cp_position cg_flow.cp_backpressure cg_reset.cp_reset
COV_WAIVERS ?= dv/coverage_waivers.txt
COV_PLAN_pbch = --cover-points $(COV_COVER_POINTS)
COV_WAIVERS_pbch = $(COV_WAIVERS)

# PDCCH decoder. The test plan's cover points and bin waivers are kept beside
# its testbench, and the RTL exclusions here.
COV_TITLE_bpd := PDCCH decoder
COV_OUT_bpd := $(COV_DIR)/bpd
COV_RTL_bpd := rtl/bpd_top.f
COV_PREFIX_bpd := bpd_
COV_PLAN_bpd = --cover-point-list dv/bpd_tb/cover_points.txt
COV_WAIVERS_bpd = dv/bpd_coverage_waivers.txt dv/bpd_tb/cover_waivers.txt

# Runs of each block, named as in the test targets
cov_names = $(foreach t,$(1),$(firstword $(subst :, ,$(t))))
cov_args = $(subst +, +,$(word 2,$(subst :, ,$(filter $(1):%,$(2)))))
cov_results = $(addprefix $(COV_OUT_$(1))/runs/,$(addsuffix .result,$(COV_RUNS_$(1))))

COV_RUNS_pbch := $(addprefix top_,$(call cov_names,$(TOP_TESTS))) $(addprefix unit_,$(UNIT_TESTS))
COV_RUNS_bpd := $(addprefix bpd_top_,$(call cov_names,$(BPD_TOP_TESTS))) \
  $(addprefix unit_,$(BPD_UNIT_TESTS))

# The runs that took over 30 s with COV_JOBS=3 are listed first, longest
# first. Make queues a run once its build is done, so short runs whose build
# finished earlier can still start ahead of them.
COV_LONG_RUNS ?= \
  top_cfg_combine top_retarget_loss top_cfg_hypothesis_crc top_retarget \
  top_cfg_lmax64 top_combine \
  bpd_top_retarget bpd_top_abort_loss bpd_top_abort_stall bpd_top_retarget_stall \
  bpd_top_abort_queue
COV_ALL_RESULTS = $(foreach block,$(COV_BLOCKS),$(call cov_results,$(block)))
COV_FIRST_RESULTS = $(foreach run,$(COV_LONG_RUNS),$(filter %/$(run).result,$(COV_ALL_RESULTS)))
COV_RESULTS = $(COV_FIRST_RESULTS) $(filter-out $(COV_FIRST_RESULTS),$(COV_ALL_RESULTS))

.PHONY: coverage coverage-pbch coverage-bpd cov-runs

# $(call cov_measure,<blocks>) runs the tests of all the blocks in one pool
# of COV_JOBS slots, then reports each block, also after one has failed.
define cov_measure
	@command -v $(VERILATOR) >/dev/null && command -v $(VERILATOR_COVERAGE) >/dev/null \
	  || { echo "coverage: $(VERILATOR) or $(VERILATOR_COVERAGE) is not on PATH" >&2; exit 127; }
	@rm -rf $(foreach block,$(1),$(addprefix $(COV_OUT_$(block))/,runs annotated *.txt *.dat report.result))
	@mkdir -p $(foreach block,$(1),$(COV_OUT_$(block))/runs)
	@date +%s > $(COV_DIR)/start
	-@$(MAKE) $(COV_MAKEFILES) --no-print-directory -k -j $(COV_JOBS) cov-runs COV_BLOCKS="$(1)"
	@status=0; \
	for block in $(1); do \
	  $(MAKE) $(COV_MAKEFILES) --no-print-directory cov-report-$$block || status=1; \
	done; \
	echo "coverage: $$(( $$(date +%s) - $$(cat $(COV_DIR)/start) )) s in all"; \
	if [ $$status -ne 0 ]; then echo "coverage: FAIL" >&2; exit 1; fi; \
	echo "coverage: PASS"
endef

coverage:
	$(call cov_measure,$(COV_BLOCKS))

coverage-pbch coverage-bpd: coverage-%:
	$(call cov_measure,$*)

cov-runs: $(COV_RESULTS)

# Builds
# The unit builds run side by side with fewer threads each, and the later -j
# overrides the one in VL_FLAGS. The two top-level builds are the longest, so
# they keep every thread.
COV_TOP_BUILDS := top bpd_top
COV_VL_FLAGS = $(VL_FLAGS) --coverage-line --coverage-user \
  $(if $(filter $(COV_TOP_BUILDS),$(1)),,-j $(COV_BUILD_THREADS))
cov_file_list = $(if $(filter top,$(1)),dv/tb/files.f,$(if $(filter bpd_top,$(1)),dv/bpd_tb/files.f,dv/tests/$(1)/files.f))
cov_top_module = $(if $(filter top,$(1)),tb_top,tb_$(1))

$(COV_DIR)/vl/%/Vtb: COV_FORCE
	@mkdir -p $(COV_DIR)/vl/$*
	@echo "coverage: building $*"
	@$(VERILATOR) $(call COV_VL_FLAGS,$*) -f $(call cov_file_list,$*) \
	  --top-module $(call cov_top_module,$*) -Mdir $(COV_DIR)/vl/$* -o Vtb \
	  > $(COV_DIR)/vl/$*/build.log 2>&1 \
	  || { tail -n 30 $(COV_DIR)/vl/$*/build.log; echo "coverage: build of $* failed" >&2; exit 1; }

COV_FORCE:

.PRECIOUS: $(COV_DIR)/vl/%/Vtb

# Runs
# $(call cov_run,<name>,<binary>,<plusargs>,<folder>) writes <name>.result
# with PASS, KNOWN or FAIL and the seconds taken. Only a passing run keeps its
# .dat.
define cov_run
	@start=$$(date +%s); \
	timeout $(COV_TIMEOUT) $(2) +seed=$(COV_SEED) +verilator+rand+reset+2 \
	  +verilator+seed+$$(( $(COV_SEED) + 1 )) $(3) \
	  +verilator+coverage+file+$(4)/$(1).dat > $(4)/$(1).log 2>&1; \
	exit_code=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	if [ $$exit_code -eq 0 ] && grep -q '^TEST PASSED' $(4)/$(1).log \
	    && [ -s $(4)/$(1).dat ]; then \
	  result=PASS; \
	else \
	  rm -f $(4)/$(1).dat; \
	  if echo " $(KNOWN_ISSUES) " | grep -q " $(1) "; then result=KNOWN; else result=FAIL; fi; \
	  [ $$exit_code -eq 124 ] && echo "coverage: $(1) timed out after $(COV_TIMEOUT) s" >&2; \
	  tail -n 5 $(4)/$(1).log; \
	fi; \
	echo "$$result $(1) $${seconds}s exit $$exit_code" | tee $(4)/$(1).result
endef

$(COV_OUT_pbch)/runs/unit_%.result: $(COV_DIR)/vl/%/Vtb
	$(call cov_run,unit_$*,$<,,$(COV_OUT_pbch)/runs)

$(COV_OUT_pbch)/runs/top_%.result: $(COV_DIR)/vl/top/Vtb
	$(call cov_run,top_$*,$<,$(call cov_args,$*,$(TOP_TESTS)),$(COV_OUT_pbch)/runs)

$(COV_OUT_bpd)/runs/unit_%.result: $(COV_DIR)/vl/%/Vtb
	$(call cov_run,unit_$*,$<,,$(COV_OUT_bpd)/runs)

$(COV_OUT_bpd)/runs/bpd_top_%.result: $(COV_DIR)/vl/bpd_top/Vtb
	$(call cov_run,bpd_top_$*,$<,$(call cov_args,$*,$(BPD_TOP_TESTS)),$(COV_OUT_bpd)/runs)

# Merge and report, one block at a time
# A run without a result had its build fail. A known issue keeps the target
# green as in the test targets, but its coverage is not counted. The block's
# verdict also goes to report.result, which CI counts as a check.
cov-report-%:
	@out=$(COV_OUT_$*); status=0; \
	echo "coverage of the $(COV_TITLE_$*)"; \
	echo "FAIL coverage_$*" > $$out/report.result; \
	for run in $(COV_RUNS_$*); do \
	  if [ ! -f $$out/runs/$$run.result ]; then \
	    echo "FAIL $$run not run" | tee $$out/runs/$$run.result; \
	  fi; \
	done; \
	cat $(call cov_results,$*) > $$out/runs.txt; \
	awk '$$1 == "FAIL" { print "coverage: run " $$2 " failed" > "/dev/stderr"; bad = 1 } \
	  $$1 == "KNOWN" { print "coverage: run " $$2 " failed as listed in dv/known_issues.txt," \
	    " its coverage is left out" } \
	  END { exit bad }' $$out/runs.txt || status=1; \
	dat_files=$$(for run in $(COV_RUNS_$*); do \
	  if [ -f $$out/runs/$$run.dat ]; then echo $$out/runs/$$run.dat; fi; done); \
	if [ -z "$$dat_files" ]; then \
	  echo "coverage: no run of the $(COV_TITLE_$*) wrote coverage" >&2; exit 1; \
	fi; \
	$(VERILATOR_COVERAGE) --write $$out/merged.dat $$dat_files > $$out/merge.log 2>&1 \
	  || { cat $$out/merge.log; echo "coverage: merge failed" >&2; exit 1; }; \
	$(VERILATOR_COVERAGE) --annotate $$out/annotated --annotate-points $$out/merged.dat \
	  > $$out/annotate.log 2>&1 \
	  || { cat $$out/annotate.log; echo "coverage: annotation failed" >&2; status=1; }; \
	echo "coverage: $$(echo $$dat_files | wc -w) runs merged into $$out/merged.dat"; \
	python3 dv/scripts/coverage_report.py $$out/merged.dat --waivers $(COV_WAIVERS_$*) \
	  --rtl-list $(COV_RTL_$*) --prefix $(COV_PREFIX_$*) --out $$out \
	  --min-line $(COV_MIN_LINE) --min-branch $(COV_MIN_BRANCH) \
	  $(COV_PLAN_$*) --runs $$dat_files \
	  || status=1; \
	if [ $$status -ne 0 ]; then echo "coverage: FAIL, $(COV_TITLE_$*)" >&2; exit 1; fi; \
	echo "PASS coverage_$*" > $$out/report.result; \
	echo "coverage: PASS, $(COV_TITLE_$*)"

endif
