+incdir+rtl
rtl/bpb_ram_1p.v
rtl/bpb_ram_2p.v
rtl/bpb_gold.v
rtl/bpb_regs_ctx.v
rtl/bpb_regs.v
rtl/bpb_ingest.v
rtl/bpb_rrc.v
rtl/bpb_mask_enc.v
rtl/bpb_mask.v
rtl/bpb_scd_chbuf.v
rtl/bpb_scd_ctrl.v
rtl/bpb_scd_llr_mem.v
rtl/bpb_scd_pe.v
rtl/bpb_scd_psum.v
rtl/bpb_scd.v
rtl/bpb_list_sort.v
rtl/bpb_list.v
rtl/bpb_post.v
rtl/bpb_seq_load.v
rtl/bpb_seq_recq.v
rtl/bpb_seq.v
rtl/bpb_top.v
