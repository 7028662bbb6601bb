+incdir+rtl
rtl/bpd_search.v
dv/checkers/bpd_search_chk.sv
dv/tests/bpd_search/tb_bpd_search.sv
