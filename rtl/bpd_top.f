+incdir+rtl
rtl/bpd_ram_1p.v
rtl/bpb_gold.v
rtl/bpb_list_sort.v
rtl/bpd_regs_ctx.v
rtl/bpd_regs.v
rtl/bpd_ingest.v
rtl/bpd_search.v
rtl/bpd_seq.v
rtl/bpd_frozen.v
rtl/bpd_rrc.v
rtl/bpd_scd_chbuf.v
rtl/bpd_scd_ctrl.v
rtl/bpd_scd_llr_mem.v
rtl/bpd_scd_pe.v
rtl/bpd_scd_psum.v
rtl/bpd_scd.v
rtl/bpd_list.v
rtl/bpd_core.v
rtl/bpd_post_recq.v
rtl/bpd_post.v
rtl/bpd_top.v
