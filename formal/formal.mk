# Formal proofs, included by the top Makefile
#
# `make formal` runs every formal/*.sby with all its tasks in parallel and
# prints one line per task: PASS with "proved" or the bounded depth, FAIL, or
# UNDECIDED. Only a proof that finished with PASS counts. A failed, unknown,
# timed-out or missing task fails the target.

SBY ?= sby
FORMAL_DIR ?= $(or $(BUILD),build)/formal
FORMAL_SBY ?= $(sort $(wildcard formal/*.sby))
FORMAL_TIMEOUT ?= 900

.PHONY: formal
formal:
	@command -v $(SBY) >/dev/null 2>&1 || { echo "formal: $(SBY) is not on PATH" >&2; exit 127; }
	@command -v yosys >/dev/null 2>&1 || { echo "formal: yosys is not on PATH" >&2; exit 127; }
	@test -n "$(FORMAL_SBY)" || { echo "formal: no formal/*.sby" >&2; exit 1; }
	@mkdir -p $(FORMAL_DIR)
	@for file in $(FORMAL_SBY); do \
	  name=$$(basename $$file .sby); \
	  rm -rf $(FORMAL_DIR)/$$name $(FORMAL_DIR)/$${name}_*; \
	  TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) $(SBY) -f --prefix $(FORMAL_DIR)/$$name $$file \
	    > $(FORMAL_DIR)/$$name.log 2>&1 & \
	done; wait
	@failed=0; passed=0; \
	for file in $(FORMAL_SBY); do \
	  name=$$(basename $$file .sby); \
	  tasks=$$(awk '/^\[/ { in_tasks = ($$0 == "[tasks]"); next } \
	    in_tasks && NF && $$1 !~ /^#/ { print $$1 }' $$file); \
	  for task in $${tasks:-.}; do \
	    if [ "$$task" = "." ]; then run=$$name; else run=$${name}_$$task; fi; \
	    dir=$(FORMAL_DIR)/$$run; \
	    status=$$(awk 'NR == 1 { print $$1 }' $$dir/status 2>/dev/null); \
	    mode=$$(awk '$$1 == "mode" { print $$2 }' $$dir/config.sby 2>/dev/null); \
	    depth=$$(awk '$$1 == "depth" { print $$2 }' $$dir/config.sby 2>/dev/null); \
	    if [ "$$status" = "PASS" ] && [ "$$mode" = "prove" ]; then \
	      verdict="PASS $$run (proved)"; \
	    elif [ "$$status" = "PASS" ] && [ "$$mode" = "bmc" ] && [ -n "$$depth" ]; then \
	      verdict="PASS $$run (bounded to depth $$depth)"; \
	    elif [ "$$status" = "PASS" ] && [ "$$mode" = "cover" ]; then \
	      verdict="PASS $$run (covered)"; \
	    elif [ "$$status" = "FAIL" ]; then \
	      trace=$$(ls $$dir/engine_*/trace*.vcd 2>/dev/null | head -n 1); \
	      verdict="FAIL $$run ($${trace:-no trace})"; \
	    else \
	      verdict="UNDECIDED $$run ($${status:-no result}, log $(FORMAL_DIR)/$$name.log)"; \
	    fi; \
	    echo "formal: $$verdict"; \
	    case "$$verdict" in PASS*) passed=$$((passed + 1)) ;; *) failed=$$((failed + 1)) ;; esac; \
	  done; \
	done; \
	echo "formal: $$passed passed, $$failed failed"; \
	test $$failed -eq 0
