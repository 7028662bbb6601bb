# Block error rate and combining gain figures

PYTHON ?= python3
BLER_DIR := $(BUILD)/bler
BLER_VTB := $(BLER_DIR)/vl/Vtb
GAIN_MODEL := $(BLER_DIR)/vl_gain/Vtb
BLER_SEED ?= 1
BLER_VL_FLAGS := --binary --assert --timing -Wno-fatal -Wno-lint -Wno-style -O2 -j $(JOBS)

.PHONY: bler bler-quick gain gain-rtl

$(BLER_VTB): FORCE
	@mkdir -p $(@D)
	@$(VERILATOR) $(BLER_VL_FLAGS) -f dv/tb/files.f --top-module tb_top -Mdir $(@D) -o Vtb \
	  > $(@D)/build.log 2>&1 || { tail -n 30 $(@D)/build.log; exit 1; }

$(GAIN_MODEL): FORCE
	@mkdir -p $(@D)
	@$(VERILATOR) $(BLER_VL_FLAGS) -f dv/tests/gain/files.f --top-module tb_gain -Mdir $(@D) \
	  -o Vtb > $(@D)/build.log 2>&1 || { tail -n 30 $(@D)/build.log; exit 1; }

# L = 8, one period, 2,000 blocks per point on a 0.25 dB grid
bler: $(BLER_VTB)
	$(PYTHON) dv/scripts/bler_rtl.py --vtb $(BLER_VTB) --work $(BLER_DIR)/rtl \
	  --seed $(BLER_SEED) --jobs $(JOBS) | tee $(BLER_DIR)/bler.txt

# A few hundred blocks on the top-level test binary, so it checks the flow
# and the records but cannot judge the target
bler-quick: $(BUILD)/vl/top/Vtb
	@mkdir -p $(BLER_DIR)
	$(PYTHON) dv/scripts/bler_rtl.py --vtb $(BUILD)/vl/top/Vtb --work $(BLER_DIR)/quick \
	  --seed $(BLER_SEED) --jobs $(JOBS) --blocks 200 --start -9.75 --points 4 --step 0.5 \
	  --indicative | tee $(BLER_DIR)/bler_quick.txt

# Depth 4, unknown SFN, stop at first, against one period
gain: $(BLER_VTB) $(GAIN_MODEL)
	$(PYTHON) dv/scripts/gain.py --vtb $(BLER_VTB) --model $(GAIN_MODEL) \
	  --work $(BLER_DIR)/gain --seed $(BLER_SEED) --jobs $(JOBS) | tee $(BLER_DIR)/gain.txt

# The gain on the RTL itself, from every block of the grid points on either
# side of each crossing that `make gain` found. The script fails when the
# points no longer bracket 10 % BLER.
GAIN_RTL_POINTS ?= --single-start -9.0 --single-points 2 --combined-start -14.75 --combined-points 2

gain-rtl: $(BLER_VTB) $(GAIN_MODEL)
	@mkdir -p $(BLER_DIR)
	$(PYTHON) dv/scripts/gain.py --rtl-full --rtl-chunks $(JOBS) $(GAIN_RTL_POINTS) --vtb $(BLER_VTB) \
	  --model $(GAIN_MODEL) --work $(BLER_DIR)/gain_rtl --seed $(BLER_SEED) --jobs $(JOBS) \
	  | tee $(BLER_DIR)/gain_rtl.txt
