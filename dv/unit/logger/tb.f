dv/unit/logger/edg_trace_logger_model_pkg.sv
dv/unit/logger/tb_edg_trace_logger.sv
