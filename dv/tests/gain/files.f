+incdir+rtl
dv/model/bpb_model_pkg.sv
dv/tests/gain/tb_gain.sv
