dv/unit/tracker/tb_edg_tracker_ready_bench.sv
dv/unit/tracker/tb_edg_tracker_ready.sv
