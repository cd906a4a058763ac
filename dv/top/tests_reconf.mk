# =============================================================================
# tests_reconf.mk
# Top-level tests of mode changes and migration
# =============================================================================

TESTS += top_uc5_mode_switch
top_uc5_mode_switch_F               := $(TOP_TB_F)
top_uc5_mode_switch_TOP             := $(TOP_TB_TOP)
top_uc5_mode_switch_SEEDS           := 1
top_uc5_mode_switch_ARGS            := +test=uc5_mode_switch +outdir=$(BUILD)/top/top_uc5_mode_switch

TESTS += top_uc5_weights_rates
top_uc5_weights_rates_F             := $(TOP_TB_F)
top_uc5_weights_rates_TOP           := $(TOP_TB_TOP)
top_uc5_weights_rates_SEEDS         := 1
top_uc5_weights_rates_ARGS          := +test=uc5_weights_rates +outdir=$(BUILD)/top/top_uc5_weights_rates

TESTS += top_move_both_ways
top_move_both_ways_F                := $(TOP_TB_F)
top_move_both_ways_TOP              := $(TOP_TB_TOP)
top_move_both_ways_SEEDS            := 1
top_move_both_ways_ARGS             := +test=move_both_ways +outdir=$(BUILD)/top/top_move_both_ways

TESTS += top_mode_no_engine
top_mode_no_engine_F                := $(TOP_TB_F)
top_mode_no_engine_TOP              := $(TOP_TB_TOP)
top_mode_no_engine_SEEDS            := 1
top_mode_no_engine_ARGS             := +test=mode_no_engine +outdir=$(BUILD)/top/top_mode_no_engine

TESTS += top_mode_auto
top_mode_auto_F                     := $(TOP_TB_F)
top_mode_auto_TOP                   := $(TOP_TB_TOP)
top_mode_auto_SEEDS                 := 1
top_mode_auto_ARGS                  := +test=mode_auto +outdir=$(BUILD)/top/top_mode_auto

TESTS += top_mode_guard
top_mode_guard_F                    := $(TOP_TB_F)
top_mode_guard_TOP                  := $(TOP_TB_TOP)
top_mode_guard_SEEDS                := 1
top_mode_guard_ARGS                 := +test=mode_guard +outdir=$(BUILD)/top/top_mode_guard

TESTS += top_mode_regs
top_mode_regs_F                     := $(TOP_TB_F)
top_mode_regs_TOP                   := $(TOP_TB_TOP)
top_mode_regs_SEEDS                 := 1
top_mode_regs_ARGS                  := +test=mode_regs +outdir=$(BUILD)/top/top_mode_regs

TESTS += top_auto_mode_hysteresis
top_auto_mode_hysteresis_F          := $(TOP_TB_F)
top_auto_mode_hysteresis_TOP        := $(TOP_TB_TOP)
top_auto_mode_hysteresis_SEEDS      := 1
top_auto_mode_hysteresis_ARGS       := +test=auto_mode_hysteresis +outdir=$(BUILD)/top/top_auto_mode_hysteresis

TESTS += top_heap_grow_past_341
top_heap_grow_past_341_F            := $(TOP_TB_F)
top_heap_grow_past_341_TOP          := $(TOP_TB_TOP)
top_heap_grow_past_341_SEEDS        := 1
top_heap_grow_past_341_ARGS         := +test=heap_grow_past_341 +outdir=$(BUILD)/top/top_heap_grow_past_341

TESTS += top_dr22_two_overflow
top_dr22_two_overflow_F             := $(TOP_TB_F)
top_dr22_two_overflow_TOP           := $(TOP_TB_TOP)
top_dr22_two_overflow_SEEDS         := 1
top_dr22_two_overflow_ARGS          := +test=dr22_two_overflow +outdir=$(BUILD)/top/top_dr22_two_overflow

TESTS += top_dr22_move_with_joiners
top_dr22_move_with_joiners_F        := $(TOP_TB_F)
top_dr22_move_with_joiners_TOP      := $(TOP_TB_TOP)
top_dr22_move_with_joiners_SEEDS    := 1
top_dr22_move_with_joiners_ARGS     := +test=dr22_move_with_joiners +outdir=$(BUILD)/top/top_dr22_move_with_joiners

TESTS += top_dr22_forced_400
top_dr22_forced_400_F               := $(TOP_TB_F)
top_dr22_forced_400_TOP             := $(TOP_TB_TOP)
top_dr22_forced_400_SEEDS           := 1
top_dr22_forced_400_ARGS            := +test=dr22_forced_400 +outdir=$(BUILD)/top/top_dr22_forced_400

TESTS += top_move_commit_race
top_move_commit_race_F              := $(TOP_TB_F)
top_move_commit_race_TOP            := $(TOP_TB_TOP)
top_move_commit_race_SEEDS          := 1
top_move_commit_race_ARGS           := +test=move_commit_race +outdir=$(BUILD)/top/top_move_commit_race -GNUM_SUBS=128

TESTS += top_dr23_rebuild
top_dr23_rebuild_F                  := $(TOP_TB_F)
top_dr23_rebuild_TOP                := $(TOP_TB_TOP)
top_dr23_rebuild_SEEDS              := 1
top_dr23_rebuild_ARGS               := +test=dr23_rebuild +outdir=$(BUILD)/top/top_dr23_rebuild

TESTS += top_dr23_move
top_dr23_move_F                     := $(TOP_TB_F)
top_dr23_move_TOP                   := $(TOP_TB_TOP)
top_dr23_move_SEEDS                 := 1
top_dr23_move_ARGS                  := +test=dr23_move +outdir=$(BUILD)/top/top_dr23_move

TESTS += top_dr23_move_back
top_dr23_move_back_F                := $(TOP_TB_F)
top_dr23_move_back_TOP              := $(TOP_TB_TOP)
top_dr23_move_back_SEEDS            := 1
top_dr23_move_back_ARGS             := +test=dr23_move_back +outdir=$(BUILD)/top/top_dr23_move_back

TESTS += top_dr23_overflow
top_dr23_overflow_F                 := $(TOP_TB_F)
top_dr23_overflow_TOP               := $(TOP_TB_TOP)
top_dr23_overflow_SEEDS             := 1
top_dr23_overflow_ARGS              := +test=dr23_overflow +outdir=$(BUILD)/top/top_dr23_overflow
