+incdir+rtl
rtl/bpb_post.v
dv/checkers/bpb_post_chk.sv
dv/tests/mask/pbch_ref_pkg.sv
dv/tests/post/tb_post.sv
