# units of the small build: top module, parameters and, where the default
# of the floorplan does not fit, its utilization
PNR_UNITS := filter ingress extent_table qos arbiter hazard tracker response \
  trace_logger replay_sequencer regs trace_control replay_control

PNR_TOP.filter := edg_filter
PNR_PARAMETERS.filter := NUM_HOSTS=2 NUM_CHANNELS=1 CHANNEL=0 TRACKERS=64 FILTER_SETS=256 \
  FILTER_WAYS=4
PNR_TOP.ingress := edg_ingress
PNR_PARAMETERS.ingress := NUM_CHANNELS=1 HOST_ID=0 TRACKERS=64 COHERENT=1
PNR_TOP.extent_table := edg_extent_table
PNR_PARAMETERS.extent_table := NUM_HOSTS=2 NUM_CHANNELS=1 COHERENT=1
PNR_UTILIZATION.extent_table := 20
PNR_TOP.qos := edg_qos
PNR_PARAMETERS.qos := NUM_HOSTS=2 NUM_CHANNELS=1
PNR_TOP.arbiter := edg_arbiter
PNR_PARAMETERS.arbiter := NUM_HOSTS=2 TRACKERS=64 COHERENT=1
PNR_TOP.hazard := edg_hazard
PNR_PARAMETERS.hazard := TRACKERS=64
PNR_TOP.tracker := edg_tracker
PNR_PARAMETERS.tracker := NUM_HOSTS=2 NUM_CHANNELS=1 CHANNEL=0 TRACKERS=64 COHERENT=1
PNR_TOP.response := edg_response
PNR_PARAMETERS.response := NUM_HOSTS=2 NUM_CHANNELS=1 COHERENT=1
PNR_TOP.trace_logger := edg_trace_logger
PNR_PARAMETERS.trace_logger := NUM_HOSTS=2 NUM_CHANNELS=1 CHANNEL=0 LOG_RECORDS=2048
PNR_TOP.replay_sequencer := edg_replay_sequencer
PNR_PARAMETERS.replay_sequencer := NUM_HOSTS=2 NUM_CHANNELS=1 CHANNEL=0
PNR_UTILIZATION.replay_sequencer := 35
PNR_TOP.regs := edg_regs
PNR_PARAMETERS.regs := NUM_HOSTS=2 NUM_CHANNELS=1 TRACKERS=64 LOG_RECORDS=2048 COHERENT=1
PNR_UTILIZATION.regs := 20
PNR_TOP.trace_control := edg_trace_control
PNR_PARAMETERS.trace_control := NUM_HOSTS=2 NUM_CHANNELS=1
PNR_TOP.replay_control := edg_replay_control
PNR_PARAMETERS.replay_control := NUM_HOSTS=2 NUM_CHANNELS=1
