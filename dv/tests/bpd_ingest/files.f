+incdir+rtl
-f dv/models/models.f
rtl/bpd_ram_1p.v
rtl/bpd_ingest.v
dv/checkers/bpd_ingest_chk.sv
dv/checkers/bpd_ingest_formal_chk.sv
dv/tests/bpd_ingest/tb_bpd_ingest.sv
