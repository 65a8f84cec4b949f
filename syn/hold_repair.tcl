# Hold repair after clock tree synthesis

# Repair hold again with a higher cap on hold buffers. Every input port reaches its registers with
# only its 50 ps minimum delay against the whole clock tree (about 270 ps at the slow corner), so
# thousands of input paths need padding, and the flow's repair stops at 20 % more buffers.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60
detailed_placement
check_placement -verbose
