+incdir+rtl
rtl/bpb_list_sort.v
rtl/bpb_list.v
dv/checkers/bpb_list_chk.sv
dv/checkers/bpb_list_formal_chk.sv
dv/tests/list/tb_list.sv
