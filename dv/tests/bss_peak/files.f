+incdir+rtl
rtl/bss_compress.v
rtl/bss_cordic.v
rtl/bss_peak_queue.v
rtl/bss_peak.v
dv/checkers/bss_cordic_chk.sv
dv/checkers/bss_peak_chk.sv
dv/tests/bss_peak/tb_bss_peak.sv
