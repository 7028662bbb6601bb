+incdir+rtl
-f rtl/bpd_top.f
-f dv/models/models.f
dv/checkers/bpd_regs_chk.sv
dv/checkers/bpd_ingest_chk.sv
dv/checkers/bpd_ingest_formal_chk.sv
dv/checkers/bpd_rrc_chk.sv
dv/checkers/bpd_search_chk.sv
dv/checkers/bpd_seq_chk.sv
dv/checkers/bpd_seq_formal_chk.sv
dv/checkers/bpd_frozen_chk.sv
dv/checkers/bpd_core_chk.sv
dv/checkers/bpd_core_formal_chk.sv
dv/checkers/bpd_scd_chk.sv
dv/checkers/bpd_post_chk.sv
dv/checkers/bpd_post_formal_chk.sv
dv/model/bpd_model_dec_pkg.sv
dv/model/bpd_model_pkg.sv
dv/bpd_tb/bpd_sys_if.sv
dv/bpd_tb/bpd_soft_if.sv
dv/bpd_tb/bpd_rec_if.sv
dv/bpd_tb/bpd_apb_if.sv
dv/bpd_tb/bpd_probe_if.sv
dv/bpd_tb/bpd_tb_pkg.sv
dv/bpd_tb/bpd_test_pkg.sv
dv/bpd_tb/tb_bpd_top.sv
