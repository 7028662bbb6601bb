+incdir+rtl
rtl/bpd_seq.v
dv/checkers/bpd_seq_chk.sv
dv/checkers/bpd_seq_formal_chk.sv
dv/tests/bpd_seq/tb_bpd_seq.sv
