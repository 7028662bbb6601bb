+incdir+rtl
rtl/bss_seq.v
rtl/bss_seq_recq.v
dv/checkers/bss_seq_chk.sv
dv/tests/bss_seq/tb_bss_seq.sv
