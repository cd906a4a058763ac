# =============================================================================
# tests.mk
# Top-level tests
# =============================================================================

TOP_TB_F   := dv/top/tb_top.f
TOP_TB_TOP := tb_top

# A top-level test of seeds 1 and 2 with its own cycle limit, top_NAME_CYCLES
define TOP_CYCLES_TEST
TESTS += top_$(1)
top_$(1)_F     := $$(TOP_TB_F)
top_$(1)_TOP   := $$(TOP_TB_TOP)
top_$(1)_SEEDS := 1 2
top_$(1)_ARGS  := +test=$(1) +outdir=$$(BUILD)/top/top_$(1) +max_cycles=$$(top_$(1)_CYCLES)
endef

TESTS += top_smoke
top_smoke_F                         := $(TOP_TB_F)
top_smoke_TOP                       := $(TOP_TB_TOP)
top_smoke_SEEDS                     := 1
top_smoke_ARGS                      := +test=smoke +outdir=$(BUILD)/top/top_smoke

TESTS += top_uc1_dwrr_rate
top_uc1_dwrr_rate_F                 := $(TOP_TB_F)
top_uc1_dwrr_rate_TOP               := $(TOP_TB_TOP)
top_uc1_dwrr_rate_SEEDS             := 1
top_uc1_dwrr_rate_ARGS              := +test=uc1_dwrr_rate +decisions=100000 +preload=110 \
                                       +outdir=$(BUILD)/top/top_uc1_dwrr_rate

TESTS += top_vt_wrap
top_vt_wrap_F                       := $(TOP_TB_F)
top_vt_wrap_TOP                     := $(TOP_TB_TOP)
top_vt_wrap_SEEDS                   := 1
top_vt_wrap_ARGS                    := +test=vt_wrap +outdir=$(BUILD)/top/top_vt_wrap

TESTS += top_small_quantum
top_small_quantum_F                 := $(TOP_TB_F)
top_small_quantum_TOP               := $(TOP_TB_TOP)
top_small_quantum_SEEDS             := 1
top_small_quantum_ARGS              := +test=small_quantum +outdir=$(BUILD)/top/top_small_quantum

TESTS += top_back_to_back_port
top_back_to_back_port_F             := $(TOP_TB_F)
top_back_to_back_port_TOP           := $(TOP_TB_TOP)
top_back_to_back_port_SEEDS         := 1
top_back_to_back_port_ARGS          := +test=back_to_back_port +outdir=$(BUILD)/top/top_back_to_back_port

TESTS += top_turnaround_latency
top_turnaround_latency_F            := $(TOP_TB_F)
top_turnaround_latency_TOP          := $(TOP_TB_TOP)
top_turnaround_latency_SEEDS        := 1
top_turnaround_latency_ARGS         := +test=turnaround_latency +outdir=$(BUILD)/top/top_turnaround_latency

TESTS += top_weight_change
top_weight_change_F                 := $(TOP_TB_F)
top_weight_change_TOP               := $(TOP_TB_TOP)
top_weight_change_SEEDS             := 1
top_weight_change_ARGS              := +test=weight_change +outdir=$(BUILD)/top/top_weight_change

TESTS += top_pfc_xoff
top_pfc_xoff_F                      := $(TOP_TB_F)
top_pfc_xoff_TOP                    := $(TOP_TB_TOP)
top_pfc_xoff_SEEDS                  := 1
top_pfc_xoff_ARGS                   := +test=pfc_xoff +outdir=$(BUILD)/top/top_pfc_xoff

TESTS += top_pfc_small
top_pfc_small_F                     := $(TOP_TB_F)
top_pfc_small_TOP                   := $(TOP_TB_TOP)
top_pfc_small_SEEDS                 := 1
top_pfc_small_ARGS                  := +test=pfc_small +outdir=$(BUILD)/top/top_pfc_small

TESTS += top_xoff_settle
top_xoff_settle_F                   := $(TOP_TB_F)
top_xoff_settle_TOP                 := $(TOP_TB_TOP)
top_xoff_settle_SEEDS               := 1
top_xoff_settle_ARGS                := +test=xoff_settle +outdir=$(BUILD)/top/top_xoff_settle

TESTS += top_pfc_restore
top_pfc_restore_F                   := $(TOP_TB_F)
top_pfc_restore_TOP                 := $(TOP_TB_TOP)
top_pfc_restore_SEEDS               := 1
top_pfc_restore_ARGS                := +test=pfc_restore +outdir=$(BUILD)/top/top_pfc_restore

TESTS += top_strict_deep
top_strict_deep_F                   := $(TOP_TB_F)
top_strict_deep_TOP                 := $(TOP_TB_TOP)
top_strict_deep_SEEDS               := 1
top_strict_deep_ARGS                := +test=strict_deep +subs=4 +outdir=$(BUILD)/top/top_strict_deep

TESTS += top_pace_accuracy
top_pace_accuracy_F                 := $(TOP_TB_F)
top_pace_accuracy_TOP               := $(TOP_TB_TOP)
top_pace_accuracy_SEEDS             := 1
top_pace_accuracy_ARGS              := +test=pace_accuracy +outdir=$(BUILD)/top/top_pace_accuracy

TESTS += top_deq_backpressure
top_deq_backpressure_F              := $(TOP_TB_F)
top_deq_backpressure_TOP            := $(TOP_TB_TOP)
top_deq_backpressure_SEEDS          := 1
top_deq_backpressure_ARGS           := +test=deq_backpressure +outdir=$(BUILD)/top/top_deq_backpressure

TESTS += top_reset_mid_traffic
top_reset_mid_traffic_F             := $(TOP_TB_F)
top_reset_mid_traffic_TOP           := $(TOP_TB_TOP)
top_reset_mid_traffic_SEEDS         := 1
top_reset_mid_traffic_ARGS          := +test=reset_mid_traffic +outdir=$(BUILD)/top/top_reset_mid_traffic -GNUM_SUBS=128

TESTS += top_lost_late_dup
top_lost_late_dup_F                 := $(TOP_TB_F)
top_lost_late_dup_TOP               := $(TOP_TB_TOP)
top_lost_late_dup_SEEDS             := 1
top_lost_late_dup_ARGS              := +test=lost_late_dup +outdir=$(BUILD)/top/top_lost_late_dup

TESTS += top_regs_first_cycle
top_regs_first_cycle_F              := $(TOP_TB_F)
top_regs_first_cycle_TOP            := $(TOP_TB_TOP)
top_regs_first_cycle_SEEDS          := 1
top_regs_first_cycle_ARGS           := +test=regs_first_cycle +outdir=$(BUILD)/top/top_regs_first_cycle

TESTS += top_dr01_lone_reactivate
top_dr01_lone_reactivate_F          := $(TOP_TB_F)
top_dr01_lone_reactivate_TOP        := $(TOP_TB_TOP)
top_dr01_lone_reactivate_SEEDS      := 1
top_dr01_lone_reactivate_ARGS       := +test=dr01_lone_reactivate +outdir=$(BUILD)/top/top_dr01_lone_reactivate

TESTS += top_dr02_no_double_serve
top_dr02_no_double_serve_F          := $(TOP_TB_F)
top_dr02_no_double_serve_TOP        := $(TOP_TB_TOP)
top_dr02_no_double_serve_SEEDS      := 1
top_dr02_no_double_serve_ARGS       := +test=dr02_no_double_serve +outdir=$(BUILD)/top/top_dr02_no_double_serve

TESTS += top_dr03_quantum_above_frame
top_dr03_quantum_above_frame_F      := $(TOP_TB_F)
top_dr03_quantum_above_frame_TOP    := $(TOP_TB_TOP)
top_dr03_quantum_above_frame_SEEDS  := 1
top_dr03_quantum_above_frame_ARGS   := +test=dr03_quantum_above_frame +outdir=$(BUILD)/top/top_dr03_quantum_above_frame

TESTS += top_dr05_tiny_quantum
top_dr05_tiny_quantum_F             := $(TOP_TB_F)
top_dr05_tiny_quantum_TOP           := $(TOP_TB_TOP)
top_dr05_tiny_quantum_SEEDS         := 1
top_dr05_tiny_quantum_ARGS          := +test=dr05_tiny_quantum +outdir=$(BUILD)/top/top_dr05_tiny_quantum

TESTS += top_dr07_rate_change
top_dr07_rate_change_F              := $(TOP_TB_F)
top_dr07_rate_change_TOP            := $(TOP_TB_TOP)
top_dr07_rate_change_SEEDS          := 1
top_dr07_rate_change_ARGS           := +test=dr07_rate_change +outdir=$(BUILD)/top/top_dr07_rate_change

TESTS += top_dr10_idle_restart
top_dr10_idle_restart_F             := $(TOP_TB_F)
top_dr10_idle_restart_TOP           := $(TOP_TB_TOP)
top_dr10_idle_restart_SEEDS         := 1
top_dr10_idle_restart_ARGS          := +test=dr10_idle_restart +outdir=$(BUILD)/top/top_dr10_idle_restart

TESTS += top_blocked_group_vt
top_blocked_group_vt_F              := $(TOP_TB_F)
top_blocked_group_vt_TOP            := $(TOP_TB_TOP)
top_blocked_group_vt_SEEDS          := 1
top_blocked_group_vt_ARGS           := +test=blocked_group_vt +outdir=$(BUILD)/top/top_blocked_group_vt

TESTS += top_blocked_class_vt
top_blocked_class_vt_F              := $(TOP_TB_F)
top_blocked_class_vt_TOP            := $(TOP_TB_TOP)
top_blocked_class_vt_SEEDS          := 1
top_blocked_class_vt_ARGS           := +test=blocked_class_vt +outdir=$(BUILD)/top/top_blocked_class_vt

TESTS += top_line_rate_group
top_line_rate_group_F               := $(TOP_TB_F)
top_line_rate_group_TOP             := $(TOP_TB_TOP)
top_line_rate_group_SEEDS           := 1
top_line_rate_group_ARGS            := +test=line_rate_group +outdir=$(BUILD)/top/top_line_rate_group

TESTS += top_line_rate_sub
top_line_rate_sub_F                 := $(TOP_TB_F)
top_line_rate_sub_TOP               := $(TOP_TB_TOP)
top_line_rate_sub_SEEDS             := 1
top_line_rate_sub_ARGS              := +test=line_rate_sub +outdir=$(BUILD)/top/top_line_rate_sub

TESTS += top_line_rate_300
top_line_rate_300_F                 := $(TOP_TB_F)
top_line_rate_300_TOP               := $(TOP_TB_TOP)
top_line_rate_300_SEEDS             := 1
top_line_rate_300_ARGS              := +test=line_rate_300 +outdir=$(BUILD)/top/top_line_rate_300

TESTS += top_dr20_lone_quantum
top_dr20_lone_quantum_F             := $(TOP_TB_F)
top_dr20_lone_quantum_TOP           := $(TOP_TB_TOP)
top_dr20_lone_quantum_SEEDS         := 1
top_dr20_lone_quantum_ARGS          := +test=dr20_lone_quantum +outdir=$(BUILD)/top/top_dr20_lone_quantum

TESTS += top_dr20_pair_quantum
top_dr20_pair_quantum_F             := $(TOP_TB_F)
top_dr20_pair_quantum_TOP           := $(TOP_TB_TOP)
top_dr20_pair_quantum_SEEDS         := 1 2
top_dr20_pair_quantum_ARGS          := +test=dr20_pair_quantum +outdir=$(BUILD)/top/top_dr20_pair_quantum

TESTS += top_dr18_rejoin_turns
top_dr18_rejoin_turns_F             := $(TOP_TB_F)
top_dr18_rejoin_turns_TOP           := $(TOP_TB_TOP)
top_dr18_rejoin_turns_SEEDS         := 1
top_dr18_rejoin_turns_ARGS          := +test=dr18_rejoin_turns +outdir=$(BUILD)/top/top_dr18_rejoin_turns

TESTS += top_dr14_activation
top_dr14_activation_F               := $(TOP_TB_F)
top_dr14_activation_TOP             := $(TOP_TB_TOP)
top_dr14_activation_SEEDS           := 1
top_dr14_activation_ARGS            := +test=dr14_activation +outdir=$(BUILD)/top/top_dr14_activation

TESTS += top_dr14_pause
top_dr14_pause_F                    := $(TOP_TB_F)
top_dr14_pause_TOP                  := $(TOP_TB_TOP)
top_dr14_pause_SEEDS                := 1
top_dr14_pause_ARGS                 := +test=dr14_pause +window=96 +outdir=$(BUILD)/top/top_dr14_pause

TESTS += top_dr14_commit
top_dr14_commit_F                   := $(TOP_TB_F)
top_dr14_commit_TOP                 := $(TOP_TB_TOP)
top_dr14_commit_SEEDS               := 1
top_dr14_commit_ARGS                := +test=dr14_commit +outdir=$(BUILD)/top/top_dr14_commit -GNUM_SUBS=128

TESTS += top_pfc_toggle_dwrr
top_pfc_toggle_dwrr_F               := $(TOP_TB_F)
top_pfc_toggle_dwrr_TOP             := $(TOP_TB_TOP)
top_pfc_toggle_dwrr_SEEDS           := 1
top_pfc_toggle_dwrr_ARGS            := +test=pfc_toggle_dwrr +outdir=$(BUILD)/top/top_pfc_toggle_dwrr

TESTS += top_dr16_quantum_raise
top_dr16_quantum_raise_F            := $(TOP_TB_F)
top_dr16_quantum_raise_TOP          := $(TOP_TB_TOP)
top_dr16_quantum_raise_SEEDS        := 1
top_dr16_quantum_raise_ARGS         := +test=dr16_quantum_raise +outdir=$(BUILD)/top/top_dr16_quantum_raise -GNUM_SUBS=128

TESTS += top_r2_6_small_among_large
top_r2_6_small_among_large_F        := $(TOP_TB_F)
top_r2_6_small_among_large_TOP      := $(TOP_TB_TOP)
top_r2_6_small_among_large_SEEDS    := 1
top_r2_6_small_among_large_ARGS     := +test=r2_6_small_among_large +outdir=$(BUILD)/top/top_r2_6_small_among_large

TESTS += top_r2_6_sender_last
top_r2_6_sender_last_F              := $(TOP_TB_F)
top_r2_6_sender_last_TOP            := $(TOP_TB_TOP)
top_r2_6_sender_last_SEEDS          := 1
top_r2_6_sender_last_ARGS           := +test=r2_6_sender_last +outdir=$(BUILD)/top/top_r2_6_sender_last

TESTS += top_uc1_mixed
top_uc1_mixed_F                     := $(TOP_TB_F)
top_uc1_mixed_TOP                   := $(TOP_TB_TOP)
top_uc1_mixed_SEEDS                 := 1
top_uc1_mixed_ARGS                  := +test=uc1_mixed +decisions=100000 +preload=110 \
                                       +outdir=$(BUILD)/top/top_uc1_mixed

# Use case 1 over 10,000 decisions, for CI. The 100,000-decision runs above
# are in LONG_TESTS.
TESTS += top_uc1_dwrr_rate_ci
top_uc1_dwrr_rate_ci_F              := $(TOP_TB_F)
top_uc1_dwrr_rate_ci_TOP            := $(TOP_TB_TOP)
top_uc1_dwrr_rate_ci_SEEDS          := 1
top_uc1_dwrr_rate_ci_ARGS           := +test=uc1_dwrr_rate +decisions=10000 +preload=16 \
                                       +outdir=$(BUILD)/top/top_uc1_dwrr_rate_ci

TESTS += top_uc1_mixed_ci
top_uc1_mixed_ci_F                  := $(TOP_TB_F)
top_uc1_mixed_ci_TOP                := $(TOP_TB_TOP)
top_uc1_mixed_ci_SEEDS              := 1
top_uc1_mixed_ci_ARGS               := +test=uc1_mixed +decisions=10000 +preload=16 \
                                       +outdir=$(BUILD)/top/top_uc1_mixed_ci

TESTS += top_uc1_mixed_large
top_uc1_mixed_large_F               := $(TOP_TB_F)
top_uc1_mixed_large_TOP             := $(TOP_TB_TOP)
top_uc1_mixed_large_SEEDS           := 1
top_uc1_mixed_large_ARGS            := +test=uc1_mixed_large +decisions=100000 \
                                       +outdir=$(BUILD)/top/top_uc1_mixed_large

TESTS += top_uc1_mixed_jumbo
top_uc1_mixed_jumbo_F               := $(TOP_TB_F)
top_uc1_mixed_jumbo_TOP             := $(TOP_TB_TOP)
top_uc1_mixed_jumbo_SEEDS           := 1
top_uc1_mixed_jumbo_ARGS            := +test=uc1_mixed_jumbo +decisions=4000 \
                                       +outdir=$(BUILD)/top/top_uc1_mixed_jumbo

TESTS += top_r2_5_mass_eligible
top_r2_5_mass_eligible_F            := $(TOP_TB_F)
top_r2_5_mass_eligible_TOP          := $(TOP_TB_TOP)
top_r2_5_mass_eligible_SEEDS        := 1
top_r2_5_mass_eligible_ARGS         := +test=r2_5_mass_eligible +outdir=$(BUILD)/top/top_r2_5_mass_eligible

TESTS += top_r2_5_mixed_weight
top_r2_5_mixed_weight_F             := $(TOP_TB_F)
top_r2_5_mixed_weight_TOP           := $(TOP_TB_TOP)
top_r2_5_mixed_weight_SEEDS         := 1
top_r2_5_mixed_weight_ARGS          := +test=r2_5_mixed_weight +outdir=$(BUILD)/top/top_r2_5_mixed_weight

TESTS += top_heap_back_to_back
top_heap_back_to_back_F             := $(TOP_TB_F)
top_heap_back_to_back_TOP           := $(TOP_TB_TOP)
top_heap_back_to_back_SEEDS         := 1
top_heap_back_to_back_ARGS          := +test=heap_back_to_back +outdir=$(BUILD)/top/top_heap_back_to_back

TESTS += top_heap_weight_change
top_heap_weight_change_F            := $(TOP_TB_F)
top_heap_weight_change_TOP          := $(TOP_TB_TOP)
top_heap_weight_change_SEEDS        := 1
top_heap_weight_change_ARGS         := +test=heap_weight_change +outdir=$(BUILD)/top/top_heap_weight_change -GNUM_SUBS=128

TESTS += top_heap_ninth_group
top_heap_ninth_group_F              := $(TOP_TB_F)
top_heap_ninth_group_TOP            := $(TOP_TB_TOP)
top_heap_ninth_group_SEEDS          := 1
top_heap_ninth_group_ARGS           := +test=heap_ninth_group +outdir=$(BUILD)/top/top_heap_ninth_group

# -----------------------------------------------------------------------------
# Run order and CI
# -----------------------------------------------------------------------------
# CI runs the top-level tests in CI_TOP: each use case, the corner cases of
# the specification, a test of every unit at the top level and the builds
# without gates and without statistics. The others run in make test-long,
# because the whole list takes the simulator past the CI time limit. The
# longest of CI_TOP are in FIRST_TESTS, which start ahead of the rest.
CI_TOP      += top_smoke top_regs_first_cycle top_reset_mid_traffic
CI_TOP      += top_smoke_nogates top_regs_first_cycle_nogates top_stats_counters_nogates
CI_TOP      += top_smoke_nostats top_regs_first_cycle_nostats top_stats_absent_nostats
CI_TOP      += top_uc1_dwrr_rate_ci top_uc1_mixed_ci top_turnaround_latency top_line_rate_group
CI_TOP      += top_vt_wrap top_small_quantum top_weight_change top_gate_close_in_flight
CI_TOP      += top_pfc_xoff top_deq_backpressure top_lost_late_dup top_dr02_no_double_serve
CI_TOP      += top_dr05_tiny_quantum top_dr18_rejoin_turns
CI_TOP      += top_uc3_gate_fit top_uc3_six_ports top_uc3_pfc_gate top_r2_1_gate_fit
CI_TOP      += top_gate_dr24_armed_paused top_gate_response_burst top_gate_swap_traffic
CI_TOP      += top_integ_single_flip top_integ_double_flip top_integ_protocol
CI_TOP      += top_integ_rebuild_dwrr top_integ_uc2_heap_flip top_integ_dr17_rebuild
CI_TOP      += top_integ_cfg_flip top_integ_reconcile
CI_TOP      += top_uc5_weights_rates top_move_both_ways top_mode_auto top_dr23_move
CI_TOP      += top_uc4_shaping top_r2_3_shaped_return top_shaper_state top_shaped_heap_audit
CI_TOP      += top_stats_counters top_stats_model
CI_TOP      += top_loop_heap_96 top_lone_backpressure top_lone_pause_mid top_lone_reset
FIRST_TESTS += top_uc4_shaping top_gate_close_in_flight top_uc1_dwrr_rate_ci top_uc1_mixed_ci
FIRST_TESTS += top_line_rate_group top_move_both_ways top_gate_swap_traffic
FIRST_TESTS += top_integ_dr17_rebuild top_integ_uc2_heap_flip
