+incdir+rtl
rtl/bpd_frozen.v
dv/checkers/bpd_frozen_chk.sv
dv/tests/bpd_frozen/tb_bpd_frozen.sv
