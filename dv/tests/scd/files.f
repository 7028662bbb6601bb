+incdir+rtl
rtl/bpb_scd_chbuf.v
rtl/bpb_scd_llr_mem.v
rtl/bpb_scd_pe.v
rtl/bpb_scd_psum.v
rtl/bpb_scd_ctrl.v
rtl/bpb_scd.v
dv/checkers/bpb_scd_chk.sv
dv/tests/scd/tb_scd.sv
