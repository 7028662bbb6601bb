-f rtl/bpb_ram.f
-f dv/models/models.f
dv/checkers/bpb_ram_chk.sv
dv/tests/ram/tb_ram.sv
