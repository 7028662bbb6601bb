+incdir+rtl
rtl/bpb_regs_ctx.v
rtl/bpb_regs.v
dv/checkers/bpb_regs_chk.sv
dv/checkers/bpb_regs_formal_chk.sv
dv/tests/regs/tb_regs.sv
