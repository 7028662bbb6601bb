rtl/bpb_ram_2p.v
rtl/bpb_ram_1p.v
