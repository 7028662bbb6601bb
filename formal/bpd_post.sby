# bpd_post and its record queue at small sizes, with bpd_seq and the cores
# as free responders (formal/bpd_post_props.sv). recq: the queue alone, beats
# leave in push order, by k-induction. abort and occasion: the progress bounds
# with m_axis_tready high, for every reachable state by PDR, with a record
# queue of 4 beats.
[tasks]
recq
records
abort
occasion

[options]
recq: mode prove
recq: depth 2
records: mode bmc
records: depth 16
abort: mode prove
occasion: mode prove

[engines]
recq: smtbmc bitwuzla
records: smtbmc bitwuzla
abort: abc pdr
occasion: abc pdr

[script]
recq: read_slang -D FORMAL --single-unit --std 1800-2017 -I rtl formal/bpd_post_recq_props.sv rtl/bpd_post_recq.v --top bpd_post_recq_props
recq: prep -top bpd_post_recq_props
records: read_slang -D FORMAL -D CHECK_RECORDS --single-unit --std 1800-2017 -I rtl formal/bpd_post_props.sv rtl/bpd_post_recq.v rtl/bpd_post.v --top bpd_post_props
abort: read_slang -D FORMAL -D CHECK_ABORT -D ABORT_LIMIT=22 --single-unit --std 1800-2017 -I rtl formal/bpd_post_props.sv rtl/bpd_post_recq.v rtl/bpd_post.v --top bpd_post_props
occasion: read_slang -D FORMAL -D CHECK_OCCASION -D OCCASION_LIMIT=42 --single-unit --std 1800-2017 -I rtl formal/bpd_post_props.sv rtl/bpd_post_recq.v rtl/bpd_post.v --top bpd_post_props
records,abort,occasion: prep -top bpd_post_props
memory_map
# PDR needs a model without undefined bits, and the slot selects of the
# snapshots map to shifters that would bring them back after setundef
flatten
techmap t:$shiftx
opt -fast
setundef -anyseq
opt -fast

[files]
rtl/bpd_defs.vh rtl/bpd_defs.vh
rtl/bpd_post_recq.v rtl/bpd_post_recq.v
rtl/bpd_post.v rtl/bpd_post.v
formal/bpd_post_recq_props.sv formal/bpd_post_recq_props.sv
formal/bpd_post_props.sv formal/bpd_post_props.sv
