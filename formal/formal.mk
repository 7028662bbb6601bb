# Formal proofs, included by the top Makefile
#
# `make formal` runs every task of every formal/*.sby on one core each, at most
# FORMAL_JOBS at once, and prints one line per task: PASS with "proved", the
# bounded depth or the cover depth, FAIL, or UNDECIDED, with its wall and CPU
# seconds. Only a task that finished with PASS counts. A failed, unknown,
# timed-out or missing task fails the target.

SBY ?= sby
FORMAL_DIR ?= $(or $(BUILD),build)/formal
FORMAL_SBY ?= $(sort $(wildcard formal/*.sby))
FORMAL_JOBS ?= $(shell nproc)
FORMAL_TIMEOUT ?= 1800

# Longest tasks start first, which shortens the wall time at few jobs
FORMAL_FIRST ?= seq_abort seq_order seq_stream seq_records seq_order_short seq_progress seq_abort_done \
  bpd_post_records bpd_post_occasion bpd_core_cover bpd_core_prove

.PHONY: formal
formal:
	@command -v $(SBY) >/dev/null 2>&1 || { echo "formal: $(SBY) is not on PATH" >&2; exit 127; }
	@command -v yosys >/dev/null 2>&1 || { echo "formal: yosys is not on PATH" >&2; exit 127; }
	@test -n "$(FORMAL_SBY)" || { echo "formal: no formal/*.sby" >&2; exit 1; }
	@rm -rf $(FORMAL_DIR)
	@mkdir -p $(FORMAL_DIR)
	@for file in $(FORMAL_SBY); do \
	  name=$$(basename $$file .sby); \
	  tasks=$$(awk '/^\[/ { in_tasks = ($$0 == "[tasks]"); next } \
	    in_tasks && NF && $$1 !~ /^#/ { print $$1 }' $$file); \
	  for task in $${tasks:--}; do \
	    if [ "$$task" = "-" ]; then run=$$name; else run=$${name}_$$task; fi; \
	    echo "$$file $$task $$run"; \
	  done; \
	done > $(FORMAL_DIR)/tasks.txt
	@date +%s > $(FORMAL_DIR)/start
	@awk -v first="$(FORMAL_FIRST)" 'BEGIN { n = split(first, names); for (i = 1; i <= n; i++) rank[names[i]] = i } \
	  { print (($$3 in rank) ? rank[$$3] : n + NR), $$0 }' $(FORMAL_DIR)/tasks.txt \
	  | sort -n -k 1,1 | cut -d ' ' -f 2- \
	  | xargs -L 1 -P $(FORMAL_JOBS) bash formal/run_task.sh $(SBY) $(FORMAL_TIMEOUT) $(FORMAL_DIR)
	@failed=0; passed=0; cpu_total=0; \
	wall=$$(( $$(date +%s) - $$(cat $(FORMAL_DIR)/start) )); \
	while read -r file task run; do \
	  name=$$(basename $$file .sby); \
	  dir=$(FORMAL_DIR)/$$run; \
	  read -r task_wall task_cpu task_exit 2>/dev/null < $$dir.time || task_exit=none; \
	  cpu_total=$$(( cpu_total + $${task_cpu:-0} )); \
	  status=$$(awk 'NR == 1 { print $$1 }' $$dir/status 2>/dev/null); \
	  mode=$$(awk '$$1 == "mode" { print $$2 }' $$dir/config.sby 2>/dev/null); \
	  depth=$$(awk '$$1 == "depth" { print $$2 }' $$dir/config.sby 2>/dev/null); \
	  spent="$${task_wall:-?} s wall, $${task_cpu:-?} s CPU"; \
	  if [ "$$status" = "PASS" ] && [ "$$mode" = "prove" ]; then \
	    verdict="PASS $$run (proved, $$spent)"; \
	  elif [ "$$status" = "PASS" ] && [ "$$mode" = "bmc" ] && [ -n "$$depth" ]; then \
	    verdict="PASS $$run (bounded to depth $$depth, $$spent)"; \
	  elif [ "$$status" = "PASS" ] && [ "$$mode" = "cover" ] && [ -n "$$depth" ]; then \
	    verdict="PASS $$run (covered within depth $$depth, $$spent)"; \
	  elif [ "$$status" = "FAIL" ]; then \
	    trace=$$(ls $$dir/engine_*/trace*.vcd 2>/dev/null | head -n 1); \
	    verdict="FAIL $$run ($${trace:-no trace}, $$spent)"; \
	  elif [ "$$task_exit" = "124" ] || [ "$$task_exit" = "137" ]; then \
	    verdict="UNDECIDED $$run (timed out after $(FORMAL_TIMEOUT) s, log $$dir.log)"; \
	  else \
	    verdict="UNDECIDED $$run ($${status:-no result}, log $$dir.log)"; \
	  fi; \
	  echo "formal: $$verdict"; \
	  case "$$verdict" in PASS*) passed=$$((passed + 1)) ;; *) failed=$$((failed + 1)) ;; esac; \
	  task_wall=; task_cpu=; task_exit=; \
	done < $(FORMAL_DIR)/tasks.txt; \
	echo "formal: $$passed passed, $$failed failed, $$wall s wall, $$cpu_total s CPU, $(FORMAL_JOBS) tasks at once"; \
	test $$failed -eq 0

# Cover runs behind the depths of the bounded sequencer tasks. They stay out
# of CI, because every step before the last event costs as much as a proof.
.PHONY: formal-cover
formal-cover:
	@$(MAKE) --no-print-directory formal FORMAL_SBY="$(sort $(wildcard formal/cover/*.sby))" \
	  FORMAL_DIR=$(or $(BUILD),build)/formal_cover FORMAL_FIRST=seq_cover_short
