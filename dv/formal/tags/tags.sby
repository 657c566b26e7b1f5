[tasks]
prove_h0 prove
prove_h1 prove
bmc
cover

[options]
prove: mode prove
prove: depth 1
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: vcd off
cover: depth 24

[engines]
prove: smtbmc bitwuzla
bmc: abc bmc3
cover: smtbmc bitwuzla

[script]
prove_h0: read_slang -D EDG_FORMAL_HOST=0 -D EDG_FORMAL_LEMMAS -D EDG_FORMAL_CHANNEL_GIVEN --top edg_tags_formal edg_pkg.sv edg_fifo.sv edg_ram_1r1w.sv edg_rr_arbiter.sv edg_ingress_bank.sv edg_ingress_queue.sv edg_ingress.sv edg_arbiter_inflight.sv edg_arbiter_capture.sv edg_arbiter_dwrr.sv edg_arbiter.sv edg_hazard_list.sv edg_hazard.sv edg_tracker_entries.sv edg_tracker_queue.sv edg_tracker_issue.sv edg_tracker_complete.sv edg_tracker_ready.sv edg_tracker.sv edg_response_host.sv edg_response.sv edg_formal_channel.sv edg_formal_free_ingress.sv edg_tags_formal.sv
prove_h1: read_slang -D EDG_FORMAL_HOST=1 -D EDG_FORMAL_LEMMAS -D EDG_FORMAL_CHANNEL_GIVEN --top edg_tags_formal edg_pkg.sv edg_fifo.sv edg_ram_1r1w.sv edg_rr_arbiter.sv edg_ingress_bank.sv edg_ingress_queue.sv edg_ingress.sv edg_arbiter_inflight.sv edg_arbiter_capture.sv edg_arbiter_dwrr.sv edg_arbiter.sv edg_hazard_list.sv edg_hazard.sv edg_tracker_entries.sv edg_tracker_queue.sv edg_tracker_issue.sv edg_tracker_complete.sv edg_tracker_ready.sv edg_tracker.sv edg_response_host.sv edg_response.sv edg_formal_channel.sv edg_formal_free_ingress.sv edg_tags_formal.sv
~prove: read_slang --top edg_tags_formal edg_pkg.sv edg_fifo.sv edg_ram_1r1w.sv edg_rr_arbiter.sv edg_ingress_bank.sv edg_ingress_queue.sv edg_ingress.sv edg_arbiter_inflight.sv edg_arbiter_capture.sv edg_arbiter_dwrr.sv edg_arbiter.sv edg_hazard_list.sv edg_hazard.sv edg_tracker_entries.sv edg_tracker_queue.sv edg_tracker_issue.sv edg_tracker_complete.sv edg_tracker_ready.sv edg_tracker.sv edg_response_host.sv edg_response.sv edg_formal_channel.sv edg_formal_free_ingress.sv edg_tags_formal.sv
prep -top edg_tags_formal
memory_map
opt -fast

[files]
src/rtl/edg_pkg.sv
src/rtl/common/edg_fifo.sv
src/rtl/common/edg_ram_1r1w.sv
src/rtl/common/edg_rr_arbiter.sv
src/rtl/edg_ingress_bank.sv
src/rtl/edg_ingress_queue.sv
src/rtl/edg_ingress.sv
src/rtl/edg_arbiter_inflight.sv
src/rtl/edg_arbiter_capture.sv
src/rtl/edg_arbiter_dwrr.sv
src/rtl/edg_arbiter.sv
src/rtl/edg_hazard_list.sv
src/rtl/edg_hazard.sv
src/rtl/edg_tracker_entries.sv
src/rtl/edg_tracker_queue.sv
src/rtl/edg_tracker_issue.sv
src/rtl/edg_tracker_complete.sv
src/rtl/edg_tracker_ready.sv
src/rtl/edg_tracker.sv
src/rtl/edg_response_host.sv
src/rtl/edg_response.sv
src/dv/formal/order/edg_formal_channel.sv
src/dv/formal/tags/edg_formal_free_ingress.sv
src/dv/formal/tags/edg_tags_formal.sv
