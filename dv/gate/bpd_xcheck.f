+incdir+rtl
-f dv/models/models.f
dv/gate/tb_bpd_gate_xcheck.sv
