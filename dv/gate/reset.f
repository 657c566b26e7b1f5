rtl/edg_pkg.sv
-f dv/gate/macro_models.f
dv/gate/tb_gate_reset.sv
