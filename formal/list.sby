# bpb_list rank network and fork step, L from 1 to 8.
# sort: the rank network for every input, combinational (depth 1).
# candidates, ranks, metric, bits: one leaf from any state between leaves
# with 1 to L paths, the rank network replaced by its contract (depth 4:
# offer, fork stage, answer).
# invariant: every reachable state between leaves is such a state, by
# k-induction.
[tasks]
sort
candidates
ranks
metric
bits
invariant

[options]
sort: mode bmc
sort: depth 1
candidates: mode bmc
candidates: depth 4
ranks: mode bmc
ranks: depth 4
metric: mode bmc
metric: depth 4
bits: mode bmc
bits: depth 4
invariant: mode prove
invariant: depth 4

[engines]
sort: smtbmc bitwuzla
candidates: smtbmc yices
ranks: smtbmc yices
metric: smtbmc yices
bits: smtbmc yices
invariant: smtbmc bitwuzla

[script]
sort: read_slang -D FORMAL --std 1800-2017 -I rtl rtl/bpb_list_sort.v formal/list_sort_props.sv --top list_sort_props
sort: prep -top list_sort_props
candidates: read_slang -D FORMAL -D FORK_STEP -D CHECK_CANDIDATES --std 1800-2017 -I rtl rtl/bpb_list_sort.v rtl/bpb_list.v formal/list_props.sv --top list_props
ranks: read_slang -D FORMAL -D FORK_STEP -D CHECK_RANKS --std 1800-2017 -I rtl rtl/bpb_list_sort.v rtl/bpb_list.v formal/list_props.sv --top list_props
metric: read_slang -D FORMAL -D FORK_STEP -D CHECK_METRIC --std 1800-2017 -I rtl rtl/bpb_list_sort.v rtl/bpb_list.v formal/list_props.sv --top list_props
bits: read_slang -D FORMAL -D FORK_STEP -D CHECK_BITS --std 1800-2017 -I rtl rtl/bpb_list_sort.v rtl/bpb_list.v formal/list_props.sv --top list_props
invariant: read_slang -D FORMAL --std 1800-2017 -I rtl rtl/bpb_list_sort.v rtl/bpb_list.v formal/list_props.sv --top list_props
~sort: prep -top list_props
candidates: cutpoint bpb_list/u_sort
ranks: cutpoint bpb_list/u_sort
metric: cutpoint bpb_list/u_sort
bits: cutpoint bpb_list/u_sort
memory_map
setundef -anyseq
opt -fast

[files]
rtl/bpb_defs.vh rtl/bpb_defs.vh
rtl/bpb_list_sort.v rtl/bpb_list_sort.v
rtl/bpb_list.v rtl/bpb_list.v
formal/list_props.sv formal/list_props.sv
formal/list_sort_props.sv formal/list_sort_props.sv
