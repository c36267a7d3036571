# ============================================================================
# hold.tcl : second hold repair after clock tree synthesis
# ============================================================================

# The first repair stops at its default buffer budget while input ports still
# miss hold against the clock insertion delay. This pass allows more delay
# buffers and never trades setup slack for hold.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60 -verbose
detailed_placement
check_placement -verbose
