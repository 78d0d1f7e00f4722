# Hold repair after clock tree synthesis

# Repair hold again with a larger buffer allowance. Every register of the
# ROB holds its value through a short feedback path, and the clock
# uncertainty makes most of them hold endpoints, more than the flow's own
# repair may buffer.
log_cmd estimate_parasitics -placement
log_cmd repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60 -verbose
log_cmd detailed_placement
