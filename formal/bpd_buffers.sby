# bpd_ingest with bpd_seq, unbounded by k-induction (depth 8). The CCE buffer
# RAMs are cut out and their read data left free, and bpd_regs, bpd_search,
# the front end, the cores and bpd_post are free responders in the wrapper.
# The cover task shows a buffer released after two jobs, with no job, after
# a malformed occasion, after an abort while streaming and after an abort
# with a job issued, within depth 20 (the last at step 16).
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 20
cover: vcd off

[engines]
prove: smtbmc yices
cover: smtbmc bitwuzla

[script]
read_slang -D FORMAL --std 1800-2017 -I rtl --blackboxed-module RM_IHPSG13_1P_2048x64_c2_bm_bist --blackboxed-module RM_IHPSG13_1P_1024x8_c2_bm_bist --blackboxed-module bpd_ram_1p dv/models/RM_IHPSG13_1P_2048x64_c2_bm_bist.v dv/models/RM_IHPSG13_1P_1024x8_c2_bm_bist.v rtl/bpd_ram_1p.v rtl/bpd_ingest.v rtl/bpd_seq.v dv/checkers/bpd_ingest_formal_chk.sv dv/checkers/bpd_seq_formal_chk.sv formal/bpd_buffers_props.sv --top bpd_buffers_props
prep -top bpd_buffers_props
cutpoint -blackbox
memory_map
setundef -anyseq
opt -fast

[files]
rtl/bpd_defs.vh rtl/bpd_defs.vh
dv/models/RM_IHPSG13_1P_2048x64_c2_bm_bist.v dv/models/RM_IHPSG13_1P_2048x64_c2_bm_bist.v
dv/models/RM_IHPSG13_1P_1024x8_c2_bm_bist.v dv/models/RM_IHPSG13_1P_1024x8_c2_bm_bist.v
rtl/bpd_ram_1p.v rtl/bpd_ram_1p.v
rtl/bpd_ingest.v rtl/bpd_ingest.v
rtl/bpd_seq.v rtl/bpd_seq.v
dv/checkers/bpd_ingest_formal_chk.sv dv/checkers/bpd_ingest_formal_chk.sv
dv/checkers/bpd_seq_formal_chk.sv dv/checkers/bpd_seq_formal_chk.sv
formal/bpd_buffers_props.sv formal/bpd_buffers_props.sv
