# setup and hold repaired again on the extracted routed layout, where macro pins lose up to 44 ps of hold
repair_routed_timing -hold_margin $::env(ROUTED_HOLD_SLACK_MARGIN) \
  -extract_args [list -ext_model_file $::env(PLATFORM_DIR)/rcx_patterns.rules]
