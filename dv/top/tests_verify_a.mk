# =============================================================================
# tests_verify_a.mk
# Top-level tests of enable order, commit moves and time steps
# =============================================================================

VERIFY_A_TESTS := enable_order_commit_first enable_order_toggle enable_order_interleaved \
                  tod_step_gate tod_step_shaper commit_move_traffic \
                  commit_move_arrivals port_gps_lead

top_enable_order_commit_first_CYCLES := 200000
top_enable_order_toggle_CYCLES       := 300000
top_enable_order_interleaved_CYCLES  := 300000
top_tod_step_gate_CYCLES             := 600000
top_tod_step_shaper_CYCLES           := 800000
top_commit_move_traffic_CYCLES       := 400000
top_commit_move_arrivals_CYCLES      := 400000
top_port_gps_lead_CYCLES             := 400000

$(foreach t,$(VERIFY_A_TESTS),$(eval $(call TOP_CYCLES_TEST,$(t))))

# Each seed draws its own arrivals around the two commits. Seed 21 is the
# one of seeds 1 to 24 whose draw stops group 0.
top_commit_move_arrivals_SEEDS := 1 2 3 4 5 6 7 8 9 10 11 12 21

# The GPS input is the same on every seed.
top_port_gps_lead_SEEDS := 1

CI_TOP += top_commit_move_arrivals
