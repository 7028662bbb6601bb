+incdir+rtl
-f rtl/bpd_top.f
-f dv/models/models.f
dv/model/bpd_model_dec_pkg.sv
dv/tests/bpd_rate/tb_bpd_rate.sv
