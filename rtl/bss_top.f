+incdir+rtl
rtl/bpb_gold.v
rtl/bss_compress.v
rtl/bss_cordic.v
rtl/bss_ram_ring.v
rtl/bss_ram_grid.v
rtl/bss_ram_sss.v
rtl/bss_regs.v
rtl/bss_ingest.v
rtl/bss_pss_level.v
rtl/bss_pss_tree.v
rtl/bss_pss.v
rtl/bss_peak_queue.v
rtl/bss_peak.v
rtl/bss_fft_read.v
rtl/bss_fft_nco.v
rtl/bss_fft_stage.v
rtl/bss_fft.v
rtl/bss_grid.v
rtl/bss_sss_chips.v
rtl/bss_sss_corr.v
rtl/bss_sss_energy.v
rtl/bss_sss_fine.v
rtl/bss_sss.v
rtl/bss_dmrs.v
rtl/bss_seq_recq.v
rtl/bss_seq.v
rtl/bss_top.v
