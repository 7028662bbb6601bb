# bpb_seq with its neighbours as bounded free responders at small sizes
# (two contexts, at most two passes per job, one or two cycles per answer),
# bounded from reset. Each depth reaches the events that its property needs,
# which formal/cover/seq.sby finds: records to depth 19, stream to 22, order
# to 15, abort to 18, abort_done to 18, and progress (record within 26 cycles
# of tlast) to 32. order_short repeats order with one pass per job and no
# backpressure to depth 30, the first depth at which two decoded records of
# one context can leave.
[tasks]
records
stream
order
order_short
abort
progress
abort_done

[options]
mode bmc
records: depth 19
stream: depth 22
order: depth 15
order_short: depth 30
abort: depth 18
progress: depth 32
abort_done: depth 18

[engines]
smtbmc bitwuzla

[script]
records: read_slang -D FORMAL -D CHECK_RECORDS --std 1800-2017 -I rtl rtl/bpb_seq_load.v rtl/bpb_seq_recq.v rtl/bpb_seq.v formal/seq_props.sv --top seq_props
stream: read_slang -D FORMAL -D CHECK_STREAM -D CHECK_DECODER --std 1800-2017 -I rtl rtl/bpb_seq_load.v rtl/bpb_seq_recq.v rtl/bpb_seq.v formal/seq_props.sv --top seq_props
order: read_slang -D FORMAL -D CHECK_ORDER --std 1800-2017 -I rtl rtl/bpb_seq_load.v rtl/bpb_seq_recq.v rtl/bpb_seq.v formal/seq_props.sv --top seq_props
order_short: read_slang -D FORMAL -D CHECK_ORDER -D SHORT_JOBS --std 1800-2017 -I rtl rtl/bpb_seq_load.v rtl/bpb_seq_recq.v rtl/bpb_seq.v formal/seq_props.sv --top seq_props
abort: read_slang -D FORMAL -D CHECK_ABORT --std 1800-2017 -I rtl rtl/bpb_seq_load.v rtl/bpb_seq_recq.v rtl/bpb_seq.v formal/seq_props.sv --top seq_props
progress: read_slang -D FORMAL -D CHECK_PROGRESS -D PROGRESS_LIMIT=26 --std 1800-2017 -I rtl rtl/bpb_seq_load.v rtl/bpb_seq_recq.v rtl/bpb_seq.v formal/seq_props.sv --top seq_props
abort_done: read_slang -D FORMAL -D CHECK_ABORT_DONE --std 1800-2017 -I rtl rtl/bpb_seq_load.v rtl/bpb_seq_recq.v rtl/bpb_seq.v formal/seq_props.sv --top seq_props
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
