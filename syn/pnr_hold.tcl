# Narrow unit ports need many hold buffers at each input, more than the repair of the clock tree step adds
# by default, so hold is repaired again here without that cap.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent $::env(HOLD_BUFFER_PERCENT) -verbose
detailed_placement
check_placement
