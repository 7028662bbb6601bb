# SSB synchronizer sensitivity, false detection and measurement figures, outside CI

BSS_SENS_DIR := $(BUILD)/bss_sens
BSS_SENS_VTB := $(BSS_SENS_DIR)/vl/Vtb
BSS_SENS_PROCESSES ?= 6
BSS_SENS_SEED ?= 1
BSS_SENS_SNR ?= -9:-2:0.5
BSS_MEAS_COUNT ?= 1000
BSS_SENS_RUN = python3 dv/scripts/bss_sens.py --binary $(BSS_SENS_VTB) \
  --processes $(BSS_SENS_PROCESSES) --seed $(BSS_SENS_SEED)

.PHONY: bss-sens bss-fd bss-meas bss-sens-quick

$(BSS_SENS_VTB): FORCE
	@mkdir -p $(@D)
	@$(VERILATOR) $(VL_FLAGS) -f dv/bss_tb/files.f --top-module tb_bss_top -Mdir $(@D) -o Vtb \
	  > $(@D)/build.log 2>&1 || { tail -n 30 $(@D)/build.log; exit 1; }

# 1,000 SSBs per point on a 0.5 dB grid, on the RTL and the float model
bss-sens: $(BSS_SENS_VTB)
	$(BSS_SENS_RUN) --build $(BSS_SENS_DIR)/sens --snr=$(BSS_SENS_SNR) --count 1000 sens \
	  | tee $(BSS_SENS_DIR)/sens.txt

# 15,360,000 noise-only samples, then all-zero and LSB-only input
bss-fd: $(BSS_SENS_VTB)
	$(BSS_SENS_RUN) --build $(BSS_SENS_DIR)/fd fd | tee $(BSS_SENS_DIR)/fd.txt

# Offset and timing accuracy at 0 dB
bss-meas: $(BSS_SENS_VTB)
	$(BSS_SENS_RUN) --build $(BSS_SENS_DIR)/meas --count $(BSS_MEAS_COUNT) meas \
	  | tee $(BSS_SENS_DIR)/meas.txt

# Too few SSBs and samples to judge a target, so the figures are only
# indicative. It fails when a run cannot run or the testbench fails.
bss-sens-quick: $(BSS_SENS_VTB)
	$(BSS_SENS_RUN) --build $(BSS_SENS_DIR)/quick quick | tee $(BSS_SENS_DIR)/quick.txt
