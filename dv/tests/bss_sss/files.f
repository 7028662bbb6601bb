+incdir+rtl
dv/models/RM_IHPSG13_2P_256x32_c2_bm_bist.v
rtl/bss_compress.v
rtl/bss_ram_sss.v
rtl/bss_sss_energy.v
rtl/bss_sss_chips.v
rtl/bss_sss_fine.v
rtl/bss_sss_corr.v
rtl/bss_sss.v
dv/checkers/bss_sss_chk.sv
dv/tests/bss_sss/tb_bss_sss.sv
