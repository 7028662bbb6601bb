# bpb_ingest framing, unbounded by k-induction (depth 3). The job buffer
# and the Gold generators are cut out, their outputs left free.
[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --std 1800-2017 -I rtl --blackboxed-module RM_IHPSG13_2P_256x32_c2_bm_bist --blackboxed-module RM_IHPSG13_2P_256x16_c2_bm_bist --blackboxed-module bpb_ram_2p --blackboxed-module bpb_gold dv/models/RM_IHPSG13_2P_256x32_c2_bm_bist.v dv/models/RM_IHPSG13_2P_256x16_c2_bm_bist.v rtl/bpb_ram_2p.v rtl/bpb_gold.v rtl/bpb_ingest.v formal/ingest_props.sv --top ingest_props
prep -top ingest_props
cutpoint -blackbox
memory_map
setundef -anyseq
opt -fast

[files]
rtl/bpb_defs.vh rtl/bpb_defs.vh
dv/models/RM_IHPSG13_2P_256x32_c2_bm_bist.v dv/models/RM_IHPSG13_2P_256x32_c2_bm_bist.v
dv/models/RM_IHPSG13_2P_256x16_c2_bm_bist.v dv/models/RM_IHPSG13_2P_256x16_c2_bm_bist.v
rtl/bpb_ram_2p.v rtl/bpb_ram_2p.v
rtl/bpb_gold.v rtl/bpb_gold.v
rtl/bpb_gold_tables.vh rtl/bpb_gold_tables.vh
rtl/bpb_ingest.v rtl/bpb_ingest.v
formal/ingest_props.sv formal/ingest_props.sv
