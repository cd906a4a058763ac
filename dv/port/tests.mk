# =============================================================================
# tests.mk
# Group and port stage unit tests
# =============================================================================

PORT_TESTS := wf2q rate dr01 dr02 dr07 dr10 epoch_carry pacing lead xoff_pfc latency backpressure random tier errors \
              serve loop buffer gate arm arm_withdraw arm_pause fit_block tie rehead \
              share tod_step stale_vtime gps_lead group_rate \
              pair_rate

define PORT_TEST
TESTS += port_$(1)
port_$(1)_F     := dv/port/tb_port.f
port_$(1)_TOP   := tb_port
port_$(1)_SEEDS := 1 2
port_$(1)_ARGS  := +test=$(1)
endef

$(foreach t,$(PORT_TESTS),$(eval $(call PORT_TEST,$(t))))

port_random_SEEDS := 1 2 3 4

# Shares with 64-byte frames, where a group can still be locked when its
# port is next decided
TESTS += port_wf2q_small
port_wf2q_small_F     := dv/port/tb_port.f
port_wf2q_small_TOP   := tb_port
port_wf2q_small_SEEDS := 1 2
port_wf2q_small_ARGS  := +test=wf2q +min_frame=64

# The same with one more seed
TESTS += port_wf2q_small_locked
port_wf2q_small_locked_F     := dv/port/tb_port.f
port_wf2q_small_locked_TOP   := tb_port
port_wf2q_small_locked_SEEDS := 6
port_wf2q_small_locked_ARGS  := +test=wf2q +min_frame=64
