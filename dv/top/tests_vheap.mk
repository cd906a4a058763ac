# =============================================================================
# tests_vheap.mk
# Top-level tests of WF2Q+ children returning from idle
# =============================================================================

VHEAP_TESTS := vheap_one_returns vheap_all_return vheap_heavy_light vheap_vt_wrap vheap_lone_pair

top_vheap_one_returns_CYCLES := 400000
top_vheap_all_return_CYCLES  := 400000
top_vheap_heavy_light_CYCLES := 400000
top_vheap_vt_wrap_CYCLES     := 400000
top_vheap_lone_pair_CYCLES   := 400000

$(foreach t,$(VHEAP_TESTS),$(eval $(call TOP_CYCLES_TEST,$(t))))
