+incdir+rtl
-f rtl/bpb_top.f
-f dv/models/models.f
dv/checkers/bpb_ram_chk.sv
dv/checkers/bpb_ingest_chk.sv
dv/checkers/bpb_list_chk.sv
dv/checkers/bpb_mask_chk.sv
dv/checkers/bpb_post_chk.sv
dv/checkers/bpb_regs_chk.sv
dv/checkers/bpb_rrc_chk.sv
dv/checkers/bpb_scd_chk.sv
dv/checkers/bpb_seq_chk.sv
dv/checkers/bpb_top_chk.sv
dv/checkers/bpb_ingest_formal_chk.sv
dv/checkers/bpb_list_formal_chk.sv
dv/checkers/bpb_regs_formal_chk.sv
dv/checkers/bpb_seq_formal_chk.sv
dv/checkers/bpb_seq_recq_formal_chk.sv
dv/model/bpb_model_pkg.sv
dv/tb/bpb_sys_if.sv
dv/tb/bpb_llr_if.sv
dv/tb/bpb_rec_if.sv
dv/tb/bpb_apb_if.sv
dv/tb/bpb_probe_if.sv
dv/tb/bpb_tb_pkg.sv
dv/tb/bpb_ctrl_pkg.sv
dv/tb/bpb_gap_pkg.sv
dv/tb/tb_top.sv
