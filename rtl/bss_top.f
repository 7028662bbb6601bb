+incdir+rtl
rtl/bpb_gold.v
rtl/bss_compress.v
rtl/bss_cordic.v
rtl/bss_ram_ring.v
rtl/bss_ram_grid.v
rtl/bss_regs.v
rtl/bss_ingest.v
rtl/bss_pss.v
rtl/bss_peak.v
rtl/bss_fft.v
rtl/bss_grid.v
rtl/bss_sss.v
rtl/bss_dmrs.v
rtl/bss_seq.v
rtl/bss_top.v
