# =============================================================================
# tests_vgate.mk
# Top-level tests of gate starts after time steps
# =============================================================================

VGATE_TESTS := step_gate_long_cycle step_gate_other_class step_gate_near_open \
               step_gate_far step_gate_eight_classes

top_step_gate_long_cycle_CYCLES    := 400000
top_step_gate_other_class_CYCLES   := 300000
top_step_gate_near_open_CYCLES     := 300000
top_step_gate_far_CYCLES           := 200000
top_step_gate_eight_classes_CYCLES := 250000

$(foreach t,$(VGATE_TESTS),$(eval $(call TOP_CYCLES_TEST,$(t))))
