rtl/checkers/edg_arbiter_sva.sv
rtl/checkers/edg_extent_table_sva.sv
rtl/checkers/edg_fifo_sva.sv
rtl/checkers/edg_filter_sva.sv
rtl/checkers/edg_hazard_sva.sv
rtl/checkers/edg_ingress_sva.sv
rtl/checkers/edg_ingress_snoop_sva.sv
rtl/checkers/edg_qos_sva.sv
rtl/checkers/edg_regs_sva.sv
rtl/checkers/edg_response_sva.sv
rtl/checkers/edg_tracker_sva.sv
rtl/checkers/edg_tracker_ready_sva.sv
rtl/checkers/edg_replay_sequencer_sva.sv
rtl/checkers/edg_trace_control_sva.sv
rtl/checkers/edg_trace_logger_sva.sv
rtl/checkers/edg_replay_control_sva.sv
rtl/checkers/edg_tracker_snoop_sva.sv
