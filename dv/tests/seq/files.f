+incdir+rtl
rtl/bpb_seq.v
rtl/bpb_seq_load.v
rtl/bpb_seq_recq.v
dv/checkers/bpb_seq_chk.sv
dv/checkers/bpb_seq_formal_chk.sv
dv/checkers/bpb_seq_recq_formal_chk.sv
dv/tests/seq/tb_seq.sv
