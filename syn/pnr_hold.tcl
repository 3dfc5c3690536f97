# Every short path needs hold buffers for the 50 ps clock uncertainty, more than the default cap of the
# clock tree step allows (a fifth of the cells), so hold is repaired again here under the cap of config.mk.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent $::env(HOLD_BUFFER_PERCENT) -verbose
detailed_placement
check_placement
