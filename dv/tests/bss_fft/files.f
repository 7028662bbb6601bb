+incdir+rtl
dv/models/RM_IHPSG13_1P_1024x32_c2_bm_bist.v
rtl/bss_fft.v
rtl/bss_fft_read.v
rtl/bss_fft_nco.v
rtl/bss_fft_stage.v
rtl/bss_grid.v
rtl/bss_ram_grid.v
dv/checkers/bss_fft_chk.sv
dv/checkers/bss_grid_chk.sv
dv/tests/bss_fft/tb_bss_fft.sv
