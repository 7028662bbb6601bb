# bpd_ingest with bpd_seq: CCE buffer ownership and release, slot release
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 30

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
