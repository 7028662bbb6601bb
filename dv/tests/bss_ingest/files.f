+incdir+rtl
-f dv/models/models.f
rtl/bss_ram_ring.v
rtl/bss_ingest.v
dv/checkers/bss_ingest_chk.sv
dv/tests/bss_ingest/tb_bss_ingest.sv
