# Register bus hold repair

# Repair hold without the resizer's buffer limit, then legalize the buffers
repair_timing -setup_margin 0 -hold_margin $::env(HOLD_SLACK_MARGIN) -repair_tns 100 \
  -max_buffer_percent 100 -verbose
detailed_placement
check_placement -verbose
