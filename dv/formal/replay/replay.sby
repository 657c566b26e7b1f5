[tasks]
prove
bmc
cover

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 10
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
bmc: smtbmc yices
cover: smtbmc yices

[script]
read_slang --top edg_replay_harness edg_pkg.sv edg_fifo.sv edg_rr_arbiter.sv edg_ingress_queue.sv edg_arbiter_inflight.sv edg_arbiter_capture.sv edg_arbiter_dwrr.sv edg_arbiter.sv edg_replay_unpack.sv edg_replay_sequencer.sv edg_replay_harness.sv edg_replay_gate.sv edg_replay_progress.sv
# the in-flight filter only delays heads, so its outputs are left free
select -assert-min 100 c:*u_arbiter.u_capture.u_inflight.*
cutpoint c:*u_arbiter.u_capture.u_inflight.*
prep -top edg_replay_harness

[files]
src/rtl/edg_pkg.sv
src/rtl/common/edg_fifo.sv
src/rtl/common/edg_rr_arbiter.sv
src/rtl/edg_ingress_queue.sv
src/rtl/edg_arbiter_inflight.sv
src/rtl/edg_arbiter_capture.sv
src/rtl/edg_arbiter_dwrr.sv
src/rtl/edg_arbiter.sv
src/rtl/edg_replay_unpack.sv
src/rtl/edg_replay_sequencer.sv
src/dv/formal/replay/edg_replay_harness.sv
src/dv/formal/replay/edg_replay_gate.sv
src/dv/formal/replay/edg_replay_progress.sv
