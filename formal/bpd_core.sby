# bpd_core control, unbounded by k-induction (depth 8), with the datapath cut
# away. The channel buffer and frozen descriptors (bpd_scd_chbuf), the LLR
# memories, min-sum elements and partial sums, and the rank network of the
# list are black boxes, and the list's metrics, payload bits, syndromes,
# lookups and selected result are cut points. All of them only carry data:
# none reaches the halves, the walk's pipeline and leaf handshake, the list's
# path count and selection stages or the result register, which stay whole,
# so every value they take, even one that changes every cycle, is a case the
# proof covers. The cover task shows a decoded result, a stopped cancelled
# job, a cancelled loaded job dropped in its turn, one dropped ahead of a
# decode that goes on and one that waits for a run ending in that cycle, and
# a cancelled walk still busy two cycles after its cancel, all within depth
# 20 (the decoded result at step 19, the others by step 6).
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
read_slang -D FORMAL --std 1800-2017 -I rtl --blackboxed-module bpd_scd_chbuf --blackboxed-module bpd_scd_llr_mem --blackboxed-module bpd_scd_pe --blackboxed-module bpd_scd_psum --blackboxed-module bpb_list_sort rtl/bpb_list_sort.v rtl/bpd_scd_chbuf.v rtl/bpd_scd_llr_mem.v rtl/bpd_scd_pe.v rtl/bpd_scd_psum.v rtl/bpd_scd_ctrl.v rtl/bpd_scd.v rtl/bpd_list.v rtl/bpd_core.v dv/checkers/bpd_core_formal_chk.sv formal/bpd_core_props.sv --top bpd_core_props
prep -top bpd_core_props
cutpoint -blackbox
cutpoint w:u_core.u_list.metric_reg w:u_core.u_list.bits_reg w:u_core.u_list.synd_reg w:u_core.u_list.hard_reg w:u_core.u_list.sum_reg w:u_core.u_list.pos_reg w:u_core.u_list.onehot_reg w:u_core.u_list.column_reg w:u_core.u_list.info_count_reg w:u_core.u_list.dec_bits_reg w:u_core.u_list.parent_reg w:u_core.u_list.final_rank_reg w:u_core.u_list.final_pass_reg w:u_core.u_list.final_idx_reg w:u_core.u_list.sel_detected_reg w:u_core.u_list.sel_rnti_idx_reg w:u_core.u_list.sel_metric_reg w:u_core.u_list.sel_payload_reg
opt_clean
techmap t:$shiftx
memory_map
setundef -anyseq
opt -fast

[files]
rtl/bpd_defs.vh rtl/bpd_defs.vh
rtl/bpb_defs.vh rtl/bpb_defs.vh
rtl/bpd_tables.vh rtl/bpd_tables.vh
rtl/bpb_list_sort.v rtl/bpb_list_sort.v
rtl/bpd_scd_chbuf.v rtl/bpd_scd_chbuf.v
rtl/bpd_scd_llr_mem.v rtl/bpd_scd_llr_mem.v
rtl/bpd_scd_pe.v rtl/bpd_scd_pe.v
rtl/bpd_scd_psum.v rtl/bpd_scd_psum.v
rtl/bpd_scd_ctrl.v rtl/bpd_scd_ctrl.v
rtl/bpd_scd.v rtl/bpd_scd.v
rtl/bpd_list.v rtl/bpd_list.v
rtl/bpd_core.v rtl/bpd_core.v
dv/checkers/bpd_core_formal_chk.sv dv/checkers/bpd_core_formal_chk.sv
formal/bpd_core_props.sv formal/bpd_core_props.sv
