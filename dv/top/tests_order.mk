# =============================================================================
# tests_order.mk
# Top-level tests of command order, ports and starts
# =============================================================================

ORDER_TESTS := qtab_full_tracker_hold enable_after_enqueue commit_group_move tod_step \
               port_share_pullup port_stale_vtime gate_sixteen_charge gate_six_enqueues

define ORDER_TEST
TESTS += top_$(1)
top_$(1)_F     := $$(TOP_TB_F)
top_$(1)_TOP   := $$(TOP_TB_TOP)
top_$(1)_SEEDS := 1
top_$(1)_ARGS  := +test=$(1) +outdir=$$(BUILD)/top/top_$(1)
endef
$(foreach t,$(ORDER_TESTS),$(eval $(call ORDER_TEST,$(t))))

CI_TOP += top_port_stale_vtime top_tod_step
