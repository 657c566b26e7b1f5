dv/unit/tracker/tb_edg_tracker_bench.sv
dv/unit/tracker/tb_edg_tracker_coherent_bench.sv
dv/unit/tracker/tb_edg_tracker.sv
