+incdir+rtl
rtl/bss_regs.v
dv/checkers/bss_regs_chk.sv
dv/tests/bss_regs/tb_bss_regs.sv
