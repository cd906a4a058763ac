# =============================================================================
# tests.mk
# DWRR engine unit tests
# =============================================================================

DWRR_F   := dv/dwrr/tb_dwrr.f
DWRR_TOP := tb_dwrr

TESTS += dwrr_fairness
dwrr_fairness_F     := $(DWRR_F)
dwrr_fairness_TOP   := $(DWRR_TOP)
dwrr_fairness_SEEDS := 1 2
dwrr_fairness_ARGS  := +test=fairness

TESTS += dwrr_big_quantum
dwrr_big_quantum_F     := $(DWRR_F)
dwrr_big_quantum_TOP   := $(DWRR_TOP)
dwrr_big_quantum_SEEDS := 1 2
dwrr_big_quantum_ARGS  := +test=big_quantum

TESTS += dwrr_small_quantum
dwrr_small_quantum_F     := $(DWRR_F)
dwrr_small_quantum_TOP   := $(DWRR_TOP)
dwrr_small_quantum_SEEDS := 1 2
dwrr_small_quantum_ARGS  := +test=small_quantum

TESTS += dwrr_skip_mixed
dwrr_skip_mixed_F     := $(DWRR_F)
dwrr_skip_mixed_TOP   := $(DWRR_TOP)
dwrr_skip_mixed_SEEDS := 1 2
dwrr_skip_mixed_ARGS  := +test=skip_mixed

TESTS += dwrr_tiny_quantum
dwrr_tiny_quantum_F     := $(DWRR_F)
dwrr_tiny_quantum_TOP   := $(DWRR_TOP)
dwrr_tiny_quantum_SEEDS := 1 2
dwrr_tiny_quantum_ARGS  := +test=tiny_quantum

TESTS += dwrr_tiers
dwrr_tiers_F     := $(DWRR_F)
dwrr_tiers_TOP   := $(DWRR_TOP)
dwrr_tiers_SEEDS := 1 2
dwrr_tiers_ARGS  := +test=tiers

TESTS += dwrr_idle
dwrr_idle_F     := $(DWRR_F)
dwrr_idle_TOP   := $(DWRR_TOP)
dwrr_idle_SEEDS := 1 2
dwrr_idle_ARGS  := +test=idle

TESTS += dwrr_many_groups
dwrr_many_groups_F     := $(DWRR_F)
dwrr_many_groups_TOP   := $(DWRR_TOP)
dwrr_many_groups_SEEDS := 1 2
dwrr_many_groups_ARGS  := +test=many_groups

TESTS += dwrr_backpressure
dwrr_backpressure_F     := $(DWRR_F)
dwrr_backpressure_TOP   := $(DWRR_TOP)
dwrr_backpressure_SEEDS := 1 2
dwrr_backpressure_ARGS  := +test=backpressure

TESTS += dwrr_group_event
dwrr_group_event_F     := $(DWRR_F)
dwrr_group_event_TOP   := $(DWRR_TOP)
dwrr_group_event_SEEDS := 1 2
dwrr_group_event_ARGS  := +test=group_event

TESTS += dwrr_reselect
dwrr_reselect_F     := $(DWRR_F)
dwrr_reselect_TOP   := $(DWRR_TOP)
dwrr_reselect_SEEDS := 1 2
dwrr_reselect_ARGS  := +test=reselect

TESTS += dwrr_mixed
dwrr_mixed_F     := $(DWRR_F)
dwrr_mixed_TOP   := $(DWRR_TOP)
dwrr_mixed_SEEDS := 1 2 3
dwrr_mixed_ARGS  := +test=mixed

TESTS += dwrr_reduced
dwrr_reduced_F     := $(DWRR_F)
dwrr_reduced_TOP   := $(DWRR_TOP)
dwrr_reduced_SEEDS := 1
dwrr_reduced_ARGS  := +test=mixed -G NUM_SUBS=128

TESTS += dwrr_tiny
dwrr_tiny_F     := $(DWRR_F)
dwrr_tiny_TOP   := $(DWRR_TOP)
dwrr_tiny_SEEDS := 1
dwrr_tiny_ARGS  := +test=mixed -G NUM_SUBS=4

TESTS += dwrr_throughput
dwrr_throughput_F     := $(DWRR_F)
dwrr_throughput_TOP   := $(DWRR_TOP)
dwrr_throughput_SEEDS := 1 2
dwrr_throughput_ARGS  := +test=throughput

TESTS += dwrr_turnaround
dwrr_turnaround_F     := $(DWRR_F)
dwrr_turnaround_TOP   := $(DWRR_TOP)
dwrr_turnaround_SEEDS := 1 2
dwrr_turnaround_ARGS  := +test=turnaround

TESTS += dwrr_errors
dwrr_errors_F     := $(DWRR_F)
dwrr_errors_TOP   := $(DWRR_TOP)
dwrr_errors_SEEDS := 1 2
dwrr_errors_ARGS  := +test=errors

TESTS += dwrr_r2_6_small_among_large
dwrr_r2_6_small_among_large_F     := $(DWRR_F)
dwrr_r2_6_small_among_large_TOP   := $(DWRR_TOP)
dwrr_r2_6_small_among_large_SEEDS := 1
dwrr_r2_6_small_among_large_ARGS  := +test=small_among_large

TESTS += dwrr_refile
dwrr_refile_F     := $(DWRR_F)
dwrr_refile_TOP   := $(DWRR_TOP)
dwrr_refile_SEEDS := 1 2
dwrr_refile_ARGS  := +test=refile

TESTS += dwrr_refile_large
dwrr_refile_large_F     := $(DWRR_F)
dwrr_refile_large_TOP   := $(DWRR_TOP)
dwrr_refile_large_SEEDS := 1
dwrr_refile_large_ARGS  := +test=refile_large

TESTS += dwrr_shaping
dwrr_shaping_F     := $(DWRR_F)
dwrr_shaping_TOP   := $(DWRR_TOP)
dwrr_shaping_SEEDS := 1 2 3
dwrr_shaping_ARGS  := +test=shaping

TESTS += dwrr_r2_4_committed_waiting
dwrr_r2_4_committed_waiting_F     := $(DWRR_F)
dwrr_r2_4_committed_waiting_TOP   := $(DWRR_TOP)
dwrr_r2_4_committed_waiting_SEEDS := 1 2
dwrr_r2_4_committed_waiting_ARGS  := +test=committed_waiting
