+incdir+rtl
-f rtl/bss_top.f
-f dv/models/models.f
dv/checkers/bss_grid_chk.sv
dv/model/bss_model_pkg.sv
dv/bss_tb/bss_sys_if.sv
dv/bss_tb/bss_sample_if.sv
dv/bss_tb/bss_rec_if.sv
dv/bss_tb/bss_apb_if.sv
dv/bss_tb/bss_tb_pkg.sv
dv/bss_tb/bss_test_pkg.sv
dv/bss_tb/tb_bss_top.sv
