dv/unit/hazard/edg_hazard_model_pkg.sv
dv/unit/hazard/edg_hazard_bench_pkg.sv
dv/unit/hazard/tb_edg_hazard.sv
