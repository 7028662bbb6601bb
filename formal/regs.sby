# bpb_regs slots, counters and store clears, unbounded by k-induction
# (depth 2)
[tasks]
slots
counters
clears

[options]
slots: mode prove
slots: depth 2
counters: mode prove
counters: depth 2
clears: mode prove
clears: depth 2

[engines]
smtbmc bitwuzla

[script]
slots: read_slang -D FORMAL -D CHECK_SLOTS --std 1800-2017 -I rtl rtl/bpb_regs_ctx.v rtl/bpb_regs.v formal/regs_props.sv --top regs_props
counters: read_slang -D FORMAL -D CHECK_COUNTERS -D CHECK_BALANCE -D BALANCE_W=8 --std 1800-2017 -I rtl rtl/bpb_regs_ctx.v rtl/bpb_regs.v formal/regs_props.sv --top regs_props
clears: read_slang -D FORMAL -D CHECK_CLEARS --std 1800-2017 -I rtl rtl/bpb_regs_ctx.v rtl/bpb_regs.v formal/regs_props.sv --top regs_props
prep -top regs_props
memory_map
setundef -anyseq
opt -fast

[files]
rtl/bpb_defs.vh rtl/bpb_defs.vh
rtl/bpb_regs_ctx.v rtl/bpb_regs_ctx.v
rtl/bpb_regs.v rtl/bpb_regs.v
formal/regs_props.sv formal/regs_props.sv
