+incdir+rtl
-f rtl/bpb_ram.f
-f dv/models/models.f
rtl/bpb_gold.v
rtl/bpb_ingest.v
dv/checkers/bpb_ram_chk.sv
dv/checkers/bpb_ingest_chk.sv
dv/checkers/bpb_ingest_formal_chk.sv
dv/tests/ingest/tb_ingest.sv
