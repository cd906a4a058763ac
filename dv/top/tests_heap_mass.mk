# =============================================================================
# tests_heap_mass.mk
# Top-level tests of mass eligibility in heap groups
# =============================================================================

HEAP_MASS_TESTS := heap_mass_eight heap_mass_tiers heap_mass_wrap heap_mass_flip

top_heap_mass_eight_CYCLES := 600000
top_heap_mass_tiers_CYCLES := 400000
top_heap_mass_wrap_CYCLES  := 400000
top_heap_mass_flip_CYCLES  := 400000

$(foreach t,$(HEAP_MASS_TESTS),$(eval $(call TOP_CYCLES_TEST,$(t))))
