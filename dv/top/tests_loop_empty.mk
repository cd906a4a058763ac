# =============================================================================
# tests_loop_empty.mk
# Lone groups whose every decision empties its child
# =============================================================================

top_loop_empty_dwrr_CYCLES := 400000

$(eval $(call TOP_CYCLES_TEST,loop_empty_dwrr))
