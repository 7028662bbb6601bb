# bpb_seq_recq order, loss, repetition, full flag and m_axis rules,
# unbounded by k-induction (depth 8)
[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --std 1800-2017 -I rtl rtl/bpb_seq_recq.v formal/recq_props.sv --top recq_props
prep -top recq_props
memory_map
setundef -anyseq
opt -fast

[files]
rtl/bpb_defs.vh rtl/bpb_defs.vh
rtl/bpb_seq_recq.v rtl/bpb_seq_recq.v
formal/recq_props.sv formal/recq_props.sv
