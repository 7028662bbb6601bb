+incdir+rtl
-f dv/models/models.f
dv/model/bpb_model_pkg.sv
dv/tb/bpb_sys_if.sv
dv/tb/bpb_llr_if.sv
dv/tb/bpb_rec_if.sv
dv/tb/bpb_apb_if.sv
dv/tb/bpb_probe_if.sv
dv/tb/bpb_tb_pkg.sv
dv/gate/tb_gate.sv
