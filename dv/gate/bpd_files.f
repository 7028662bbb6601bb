+incdir+rtl
-f dv/models/models.f
dv/model/bpd_model_dec_pkg.sv
dv/model/bpd_model_pkg.sv
dv/bpd_tb/bpd_sys_if.sv
dv/bpd_tb/bpd_soft_if.sv
dv/bpd_tb/bpd_rec_if.sv
dv/bpd_tb/bpd_apb_if.sv
dv/bpd_tb/bpd_tb_pkg.sv
dv/bpd_tb/bpd_test_pkg.sv
dv/gate/tb_bpd_gate.sv
