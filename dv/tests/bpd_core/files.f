+incdir+rtl
rtl/bpb_list_sort.v
rtl/bpd_scd.v
rtl/bpd_scd_chbuf.v
rtl/bpd_scd_ctrl.v
rtl/bpd_scd_llr_mem.v
rtl/bpd_scd_pe.v
rtl/bpd_scd_psum.v
rtl/bpd_list.v
rtl/bpd_core.v
dv/checkers/bpd_core_chk.sv
dv/checkers/bpd_core_formal_chk.sv
dv/checkers/bpd_scd_chk.sv
dv/model/bpd_model_dec_pkg.sv
dv/tests/bpd_core/tb_bpd_core.sv
