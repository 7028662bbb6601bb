+incdir+rtl
rtl/bpb_gold.v
rtl/bpb_mask_enc.v
rtl/bpb_mask.v
dv/checkers/bpb_mask_chk.sv
dv/tests/mask/pbch_ref_pkg.sv
dv/tests/mask/tb_mask.sv
