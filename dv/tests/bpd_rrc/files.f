+incdir+rtl
rtl/bpb_gold.v
rtl/bpd_rrc.v
dv/checkers/bpd_rrc_chk.sv
dv/tests/bpd_rrc/tb_bpd_rrc.sv
