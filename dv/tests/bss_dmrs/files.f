+incdir+rtl
rtl/bpb_gold.v
rtl/bss_compress.v
rtl/bss_dmrs.v
dv/checkers/bss_dmrs_chk.sv
dv/tests/bss_dmrs/tb_bss_dmrs.sv
