dv/unit/arbiter/edg_arbiter_model_pkg.sv
dv/unit/arbiter/tb_edg_arbiter.sv
