rtl/edg_pkg.sv
rtl/common/edg_ram_asap7_pkg.sv
rtl/common/edg_fifo.sv
rtl/common/edg_rr_arbiter.sv
rtl/common/edg_ram_1rw.sv
rtl/common/edg_ram_1r1w.sv
rtl/common/edg_reset_sync.sv
rtl/edg_counter.sv
rtl/edg_regs_host.sv
rtl/edg_regs_channel.sv
rtl/edg_regs_trace.sv
rtl/edg_regs_filter.sv
rtl/edg_regs.sv
rtl/edg_extent_reverse.sv
rtl/edg_extent_table.sv
rtl/edg_ingress_snoop.sv
rtl/edg_ingress_bank.sv
rtl/edg_ingress_queue.sv
rtl/edg_ingress.sv
rtl/edg_qos_bucket.sv
rtl/edg_qos_account.sv
rtl/edg_qos.sv
rtl/edg_arbiter_inflight.sv
rtl/edg_arbiter_capture.sv
rtl/edg_arbiter_dwrr.sv
rtl/edg_arbiter.sv
rtl/edg_hazard_list.sv
rtl/edg_hazard.sv
rtl/edg_filter_victims.sv
rtl/edg_filter_walk.sv
rtl/edg_filter.sv
rtl/edg_tracker_entries.sv
rtl/edg_tracker_queue.sv
rtl/edg_tracker_issue.sv
rtl/edg_tracker_complete.sv
rtl/edg_tracker_ready.sv
rtl/edg_tracker_slots.sv
rtl/edg_tracker_snoop.sv
rtl/edg_tracker.sv
rtl/edg_response_host.sv
rtl/edg_response.sv
rtl/edg_trace_control.sv
rtl/edg_replay_control.sv
rtl/edg_trace_pack.sv
rtl/edg_trace_ring.sv
rtl/edg_trace_spill.sv
rtl/edg_trace_logger.sv
rtl/edg_replay_unpack.sv
rtl/edg_replay_sequencer.sv
rtl/edg_top.sv
