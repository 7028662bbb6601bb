+incdir+rtl
-f dv/models/models.f
dv/gate/tb_gate_xcheck.sv
