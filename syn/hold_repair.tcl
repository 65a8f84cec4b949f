# Hold repair after clock tree synthesis

# Repair hold again with a higher cap on hold buffers. A chip port reaches its registers with only
# its 50 ps minimum delay against the whole clock tree, and an inner port against the part of the
# tree past the outside latency, so many input paths need padding, and the flow's repair stops at
# 20 % more buffers.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60
detailed_placement
check_placement -verbose
