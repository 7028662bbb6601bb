+incdir+rtl
rtl/bpd_post.v
rtl/bpd_post_recq.v
dv/checkers/bpd_post_chk.sv
dv/checkers/bpd_post_formal_chk.sv
dv/tests/bpd_post/tb_bpd_post.sv
