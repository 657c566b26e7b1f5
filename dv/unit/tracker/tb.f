dv/unit/tracker/tb_edg_tracker.sv
