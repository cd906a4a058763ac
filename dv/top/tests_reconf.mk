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
