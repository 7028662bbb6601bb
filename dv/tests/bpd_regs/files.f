+incdir+rtl
rtl/bpd_regs_ctx.v
rtl/bpd_regs.v
dv/checkers/bpd_regs_chk.sv
dv/tests/bpd_regs/tb_bpd_regs.sv
