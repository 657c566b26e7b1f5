dv/unit/trace_control/edg_trace_control_model_pkg.sv
dv/unit/trace_control/tb_edg_trace_control.sv
