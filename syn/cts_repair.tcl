# Timing repair after the clock tree

# Repair setup and hold with the unit's own hold buffer cap
repair_timing_helper -max_buffer_percent $::env(FL_HOLD_BUFFER_PERCENT)

# Legalize the inserted buffers
detailed_placement
check_placement -verbose
