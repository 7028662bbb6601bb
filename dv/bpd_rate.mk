# PDCCH decoder missed and false detection rates, outside CI

RATE_DIR := $(BUILD)/rate
RATE_VTB := $(RATE_DIR)/vl/Vtb
RATE_PROCESSES ?= 6
RATE_SEED ?= 1
RATE_VL_FLAGS := --binary --assert --timing -Wall -Wno-fatal -O2 --x-assign unique --x-initial unique \
  -j 2 -CFLAGS -O1

.PHONY: bpd-md bpd-md-quick bpd-fd

$(RATE_VTB): FORCE
	@mkdir -p $(@D)
	@$(VERILATOR) $(RATE_VL_FLAGS) -f dv/tests/bpd_rate/files.f --top-module tb_bpd_rate -Mdir $(@D) \
	  -o Vtb > $(@D)/build.log 2>&1 || { tail -n 30 $(@D)/build.log; exit 1; }

# L = 8, A = 40 at AL 1, 4 and 16, 2,000 blocks per point on a 0.25 dB grid
bpd-md: $(RATE_VTB)
	python3 dv/scripts/bpd_rate.py --vtb $(RATE_VTB) --work $(RATE_DIR)/md --seed $(RATE_SEED) \
	  --processes $(RATE_PROCESSES) --split 2 md | tee $(RATE_DIR)/md.txt

# Checks the flow only, too few blocks to judge the gap
bpd-md-quick: $(RATE_VTB)
	python3 dv/scripts/bpd_rate.py --vtb $(RATE_VTB) --work $(RATE_DIR)/md_quick --seed $(RATE_SEED) \
	  --processes $(RATE_PROCESSES) md --blocks 200 --points 5 --step 0.5 --indicative \
	  | tee $(RATE_DIR)/md_quick.txt

# 100,000 blind decodes of noise-only occasions on the RTL
bpd-fd: $(RATE_VTB)
	python3 dv/scripts/bpd_rate.py --vtb $(RATE_VTB) --work $(RATE_DIR)/fd --seed $(RATE_SEED) \
	  --processes $(RATE_PROCESSES) fd | tee $(RATE_DIR)/fd.txt
