+incdir+rtl
dv/model/bpb_model_pkg.sv
dv/tests/model/tb_model.sv
