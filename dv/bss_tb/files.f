+incdir+rtl
-f rtl/bss_top.f
-f dv/models/models.f
dv/checkers/bss_ingest_chk.sv
dv/checkers/bss_pss_chk.sv
dv/checkers/bss_peak_chk.sv
dv/checkers/bss_cordic_chk.sv
dv/checkers/bss_regs_chk.sv
dv/checkers/bss_fft_chk.sv
dv/checkers/bss_grid_chk.sv
dv/checkers/bss_sss_chk.sv
dv/checkers/bss_dmrs_chk.sv
dv/checkers/bss_seq_chk.sv
dv/model/bss_model_pkg.sv
dv/bss_tb/bss_sys_if.sv
dv/bss_tb/bss_sample_if.sv
dv/bss_tb/bss_rec_if.sv
dv/bss_tb/bss_apb_if.sv
dv/bss_tb/bss_tb_pkg.sv
dv/bss_tb/bss_test_pkg.sv
dv/bss_tb/tb_bss_top.sv
