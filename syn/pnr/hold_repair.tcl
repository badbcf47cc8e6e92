# Hold repair past the buffer cap

# Allow hold repair more buffers than the flow's own call does. That call
# stops at 20% of the instance count, which left paths from the unit's input
# ports to the far end of its clock tree short of hold.
estimate_parasitics -placement
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent $::env(HOLD_BUFFER_PERCENT) -verbose

# Legalize the new buffers
detailed_placement
check_placement -verbose
