dv/unit/replay/edg_replay_model_pkg.sv
dv/unit/replay/edg_replay_bench.sv
dv/unit/replay/tb_edg_replay_sequencer.sv
