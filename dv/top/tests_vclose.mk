# =============================================================================
# tests_vclose.mk
# Top-level tests of gated openings and unequal port groups
# =============================================================================

VCLOSE_TESTS := gate_sp_close port_rate_shares

top_gate_sp_close_CYCLES    := 300000
top_port_rate_shares_CYCLES := 200000

$(foreach t,$(VCLOSE_TESTS),$(eval $(call TOP_CYCLES_TEST,$(t))))
