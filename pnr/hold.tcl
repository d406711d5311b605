# An input bit that goes straight to a register needs about 100 ps of hold delay
# against the propagated clock, because its minimum input delay is zero. That takes
# more buffers than the flow's default share of the cells, so hold is repaired once
# more after clock tree synthesis without that limit.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -verbose
detailed_placement
check_placement -verbose
