+incdir+rtl
dv/model/bpd_model_dec_pkg.sv
dv/tests/bpd_model/tb_bpd_model.sv
