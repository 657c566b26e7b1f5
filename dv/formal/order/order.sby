[tasks]
prove lemmas
prove_plain lemmas
bmc
cover

[options]
lemmas: mode prove
lemmas: depth 4
bmc: mode bmc
bmc: depth 14
cover: mode cover
cover: vcd off
cover: depth 22

[engines]
lemmas: smtbmc bitwuzla
bmc: abc bmc3
cover: smtbmc bitwuzla

[script]
prove: read_slang -D EDG_FORMAL_LEMMAS --top edg_order_formal edg_pkg.sv edg_fifo.sv edg_ram_1r1w.sv edg_rr_arbiter.sv edg_hazard_list.sv edg_hazard.sv edg_tracker_entries.sv edg_tracker_queue.sv edg_tracker_issue.sv edg_tracker_complete.sv edg_tracker_ready.sv edg_tracker_slots.sv edg_tracker_snoop.sv edg_tracker.sv edg_formal_channel.sv edg_order_formal.sv
prove_plain: read_slang -D EDG_FORMAL_LEMMAS -GCOHERENT=0 --top edg_order_formal edg_pkg.sv edg_fifo.sv edg_ram_1r1w.sv edg_rr_arbiter.sv edg_hazard_list.sv edg_hazard.sv edg_tracker_entries.sv edg_tracker_queue.sv edg_tracker_issue.sv edg_tracker_complete.sv edg_tracker_ready.sv edg_tracker_slots.sv edg_tracker_snoop.sv edg_tracker.sv edg_formal_channel.sv edg_order_formal.sv
~lemmas: read_slang --top edg_order_formal edg_pkg.sv edg_fifo.sv edg_ram_1r1w.sv edg_rr_arbiter.sv edg_hazard_list.sv edg_hazard.sv edg_tracker_entries.sv edg_tracker_queue.sv edg_tracker_issue.sv edg_tracker_complete.sv edg_tracker_ready.sv edg_tracker_slots.sv edg_tracker_snoop.sv edg_tracker.sv edg_formal_channel.sv edg_order_formal.sv
prep -top edg_order_formal
memory_map
opt -fast

[files]
src/rtl/edg_pkg.sv
src/rtl/common/edg_fifo.sv
src/rtl/common/edg_ram_1r1w.sv
src/rtl/common/edg_rr_arbiter.sv
src/rtl/edg_hazard_list.sv
src/rtl/edg_hazard.sv
src/rtl/edg_tracker_entries.sv
src/rtl/edg_tracker_queue.sv
src/rtl/edg_tracker_issue.sv
src/rtl/edg_tracker_complete.sv
src/rtl/edg_tracker_ready.sv
src/rtl/edg_tracker_slots.sv
src/rtl/edg_tracker_snoop.sv
src/rtl/edg_tracker.sv
src/dv/formal/order/edg_formal_channel.sv
src/dv/formal/order/edg_order_formal.sv
