# =============================================================================
# hold.tcl
# Hold repair after the clock tree, without a cap on buffers
# =============================================================================

# Input ports arrive with no clock latency, so after the tree every input
# path needs about the tree's insertion delay in padding, and the repair's
# default cap on inserted buffers stops it well short on units with many
# inputs.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -verbose

detailed_placement
check_placement -verbose
