+incdir+rtl
rtl/bss_pss_level.v
rtl/bss_pss_tree.v
rtl/bss_pss.v
dv/checkers/bss_pss_chk.sv
dv/tests/bss_pss/tb_bss_pss.sv
