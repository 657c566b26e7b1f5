dv/unit/filter/edg_filter_model_pkg.sv
dv/unit/filter/edg_filter_bench.sv
dv/unit/filter/tb_edg_filter.sv
