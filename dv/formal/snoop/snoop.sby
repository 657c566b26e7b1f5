[tasks]
prove_port prove ingress
prove_tracker prove
bmc ingress
cover ingress

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 10
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
bmc: abc bmc3
cover: smtbmc yices

[script]
prove_port: read_slang --top edg_snoop_formal -GTRACKER=0 -GLINK=0 edg_pkg.sv edg_fifo.sv edg_ram_1r1w.sv edg_rr_arbiter.sv edg_ingress_bank.sv edg_ingress_queue.sv edg_ingress_snoop.sv edg_ingress.sv edg_tracker_slots.sv edg_tracker_snoop.sv edg_tracker_ready.sv edg_response_host.sv edg_response.sv edg_snoop_port.sv edg_snoop_tracker.sv edg_snoop_link.sv edg_snoop_formal.sv
prove_tracker: read_slang --top edg_snoop_formal -GPORT=0 -GLINK=0 edg_pkg.sv edg_fifo.sv edg_ram_1r1w.sv edg_rr_arbiter.sv edg_ingress_bank.sv edg_ingress_queue.sv edg_ingress_snoop.sv edg_ingress.sv edg_tracker_slots.sv edg_tracker_snoop.sv edg_tracker_ready.sv edg_response_host.sv edg_response.sv edg_snoop_port.sv edg_snoop_tracker.sv edg_snoop_link.sv edg_snoop_formal.sv
~prove: read_slang --top edg_snoop_formal edg_pkg.sv edg_fifo.sv edg_ram_1r1w.sv edg_rr_arbiter.sv edg_ingress_bank.sv edg_ingress_queue.sv edg_ingress_snoop.sv edg_ingress.sv edg_tracker_slots.sv edg_tracker_snoop.sv edg_tracker_ready.sv edg_response_host.sv edg_response.sv edg_snoop_port.sv edg_snoop_tracker.sv edg_snoop_link.sv edg_snoop_formal.sv
# the request path of the port only adds causes of its own, so its queues and banks are left free
ingress: select -assert-min 1 c:*u_ingress.g_channel*.u_queue.* c:*u_ingress.g_channel*.u_bank.* c:*u_ingress.u_error_queue.*
ingress: cutpoint c:*u_ingress.g_channel*.u_queue.* c:*u_ingress.g_channel*.u_bank.* c:*u_ingress.u_error_queue.*
prep -top edg_snoop_formal
memory_map
opt -fast

[files]
src/rtl/edg_pkg.sv
src/rtl/common/edg_fifo.sv
src/rtl/common/edg_ram_1r1w.sv
src/rtl/common/edg_rr_arbiter.sv
src/rtl/edg_ingress_bank.sv
src/rtl/edg_ingress_queue.sv
src/rtl/edg_ingress_snoop.sv
src/rtl/edg_ingress.sv
src/rtl/edg_tracker_slots.sv
src/rtl/edg_tracker_snoop.sv
src/rtl/edg_tracker_ready.sv
src/rtl/edg_response_host.sv
src/rtl/edg_response.sv
src/dv/formal/snoop/edg_snoop_port.sv
src/dv/formal/snoop/edg_snoop_tracker.sv
src/dv/formal/snoop/edg_snoop_link.sv
src/dv/formal/snoop/edg_snoop_formal.sv
