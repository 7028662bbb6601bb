+incdir+rtl
-f rtl/bpb_ram.f
-f dv/models/models.f
rtl/bpb_rrc.v
dv/checkers/bpb_ram_chk.sv
dv/checkers/bpb_rrc_chk.sv
dv/tests/rrc/tb_rrc.sv
