-f rtl/edg.f
-Iinclude
dv/tb/edg_tb_pkg.sv
dv/tb/edg_env.sv
dv/tb/edg_tests.sv
dv/tb/edg_pool_tests.sv
dv/tb/edg_trace_tests.sv
dv/tb/edg_replay_tests.sv
dv/tb/edg_capture_rule_tests.sv
dv/tb/edg_cover_tests.sv
dv/tb/edg_coherent_extent_tests.sv
dv/tb/edg_coherent_error_tests.sv
dv/tb/edg_coherent_tests.sv
dv/tb/edg_coherent_model_tests.sv
dv/tb/edg_host_if.sv
dv/tb/edg_apb_if.sv
dv/tb/edg_ctrl_if.sv
dv/tb/edg_axi_memory.sv
dv/tb/edg_coverage.sv
dv/tb/tb_edg.sv
