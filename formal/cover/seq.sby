# Earliest cycles of the events that the bounded bpb_seq tasks must reach,
# in the same setting as formal/seq.sby. cover: a record with a younger job
# of its context waiting, a decoded record, one held by backpressure, an
# abort that cuts a running pass, and an abort that ends no job while a pass
# decodes. cover_short: with one pass per job and no backpressure, a second
# decoded record of one context.
[tasks]
cover
cover_short

[options]
mode cover
cover: depth 20
cover_short: depth 30

# cover_short runs on boolector, because bitwuzla stalled for minutes
# writing the trace and yices searched several times slower.
[engines]
cover: smtbmc yices
cover_short: smtbmc boolector

[script]
cover: read_slang -D FORMAL -D COVER_DEPTHS --std 1800-2017 -I rtl rtl/bpb_seq_load.v rtl/bpb_seq_recq.v rtl/bpb_seq.v formal/seq_props.sv --top seq_props
cover_short: read_slang -D FORMAL -D COVER_DEPTHS -D SHORT_JOBS --std 1800-2017 -I rtl rtl/bpb_seq_load.v rtl/bpb_seq_recq.v rtl/bpb_seq.v formal/seq_props.sv --top seq_props
prep -top seq_props
memory_map
setundef -anyseq
opt -fast

[files]
rtl/bpb_defs.vh rtl/bpb_defs.vh
rtl/bpb_seq_load.v rtl/bpb_seq_load.v
rtl/bpb_seq_recq.v rtl/bpb_seq_recq.v
rtl/bpb_seq.v rtl/bpb_seq.v
formal/seq_props.sv formal/seq_props.sv
