# =============================================================================
# tests_vport.mk
# Top-level tests of port decision rate beside the port GPS bound
# =============================================================================

VPORT_TESTS := port_rate_lead32 port_rate_lead2000 port_rate_alone port_rate_lead0 \
               port_rate_lead65535 port_rate_heavy15_one port_rate_heavy15_many \
               port_rate_half_one port_rate_half_many port_rate_all_wf2q \
               port_rate_all_dwrr port_rate_jumbo

top_port_rate_lead32_CYCLES       := 200000
top_port_rate_lead2000_CYCLES     := 200000
top_port_rate_alone_CYCLES        := 200000
top_port_rate_lead0_CYCLES        := 200000
top_port_rate_lead65535_CYCLES    := 300000
top_port_rate_heavy15_one_CYCLES  := 200000
top_port_rate_heavy15_many_CYCLES := 200000
top_port_rate_half_one_CYCLES     := 200000
top_port_rate_half_many_CYCLES    := 200000
top_port_rate_all_wf2q_CYCLES     := 200000
top_port_rate_all_dwrr_CYCLES     := 200000
top_port_rate_jumbo_CYCLES        := 300000

$(foreach t,$(VPORT_TESTS),$(eval $(call TOP_CYCLES_TEST,$(t))))
