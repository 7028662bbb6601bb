# Earliest cycles of the events that the bounded bpd_post records task is
# about, in the same setting as formal/bpd_post.sby: a MALFORMED record
# leaves (6), the second job of an occasion is taken (7), an ABORTED record
# with a retired job leaves (10), an occasion record leaves after a detection
# record of its occasion (14), a COMPLETE record with a detection leaves
# (14), a COMPLETE record of two jobs with a detection leaves (15), and a
# duplicate is counted (15).
[options]
mode cover
depth 22

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D COVER_RECORDS --single-unit --std 1800-2017 -I rtl formal/bpd_post_props.sv rtl/bpd_post_recq.v rtl/bpd_post.v --top bpd_post_props
prep -top bpd_post_props
memory_map
setundef -anyseq
opt -fast

[files]
rtl/bpd_defs.vh rtl/bpd_defs.vh
rtl/bpd_post_recq.v rtl/bpd_post_recq.v
rtl/bpd_post.v rtl/bpd_post.v
formal/bpd_post_props.sv formal/bpd_post_props.sv
