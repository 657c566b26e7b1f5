# The flow's hold repair stops at a cap on the buffers it adds, a share of the
# cells. A small unit whose outputs leave straight from flops needs a buffer on
# nearly every output to meet the 5% hold budget of its ports, which can pass
# that cap, so hold is repaired once more here without it.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -verbose
detailed_placement
check_placement -verbose
