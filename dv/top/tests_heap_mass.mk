# =============================================================================
# tests_heap_mass.mk
# Top-level tests of mass eligibility in heap groups
# =============================================================================

HEAP_MASS_TESTS := heap_mass_eight heap_mass_tiers heap_mass_wrap heap_mass_flip

top_heap_mass_eight_CYCLES := 600000
top_heap_mass_tiers_CYCLES := 400000
top_heap_mass_wrap_CYCLES  := 400000
top_heap_mass_flip_CYCLES  := 400000

define HEAP_MASS_TEST
TESTS += top_$(1)
top_$(1)_F     := $$(TOP_TB_F)
top_$(1)_TOP   := $$(TOP_TB_TOP)
top_$(1)_SEEDS := 1 2
top_$(1)_ARGS  := +test=$(1) +outdir=$$(BUILD)/top/top_$(1) +max_cycles=$$(top_$(1)_CYCLES)
endef
$(foreach t,$(HEAP_MASS_TESTS),$(eval $(call HEAP_MASS_TEST,$(t))))
