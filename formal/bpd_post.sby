# bpd_post and its record queue, with bpd_seq and the cores as free
# responders (formal/bpd_post_props.sv), at an 8-bit payload, four remembered
# detections, at most two jobs per occasion and a 4-beat record queue.
# recq: the queue alone, beats leave in push order, none lost or repeated,
# by k-induction. abort: with m_axis_tready high, an abort's occasion records
# leave within 27 cycles of the write (queue + 23), by k-induction on a
# measure of the cycles left. occasion: with m_axis_tready high and no abort,
# a well-formed occasion's record leaves within 50 cycles (queue + 46) of the
# first cycle in which every result of it and of every older occasion is in
# bpd_post, by k-induction on the same kind of measure. records: job order,
# one occasion record per occasion with its counts, whole records, bounded
# from reset to depth 14. formal/cover/bpd_post.sby finds the events it
# reaches: a MALFORMED record (cycle 6), the second job of an occasion taken
# (7), an ABORTED record with a retired job (10). A COMPLETE record with a
# detection (14) and a duplicate (15) lie beyond it, because every further
# step doubles the solver time.
[tasks]
recq
records
abort
occasion

[options]
recq: mode prove
recq: depth 2
records: mode bmc
records: depth 14
abort: mode prove
abort: depth 3
occasion: mode prove
occasion: depth 2

[engines]
records: abc bmc3
~records: smtbmc bitwuzla

[script]
recq: read_slang -D FORMAL --single-unit --std 1800-2017 -I rtl formal/bpd_post_recq_props.sv rtl/bpd_post_recq.v --top bpd_post_recq_props
recq: prep -top bpd_post_recq_props
records: read_slang -D FORMAL -D CHECK_RECORDS --single-unit --std 1800-2017 -I rtl formal/bpd_post_props.sv rtl/bpd_post_recq.v rtl/bpd_post.v --top bpd_post_props
abort: read_slang -D FORMAL -D CHECK_ABORT -D ABORT_LIMIT=27 --single-unit --std 1800-2017 -I rtl formal/bpd_post_props.sv rtl/bpd_post_recq.v rtl/bpd_post.v --top bpd_post_props
occasion: read_slang -D FORMAL -D CHECK_OCCASION -D OCCASION_LIMIT=50 --single-unit --std 1800-2017 -I rtl formal/bpd_post_props.sv rtl/bpd_post_recq.v rtl/bpd_post.v --top bpd_post_props
~recq: prep -top bpd_post_props
memory_map
# The AIG of the records task needs no undefined bits, and the snapshot
# selects map to shifters that would bring them back after setundef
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
