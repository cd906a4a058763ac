# =============================================================================
# tests_verify.mk
# Top-level tests of heap placement and gate re-heads
# =============================================================================

TESTS += top_heap_one_subtree_mass
top_heap_one_subtree_mass_F     := $(TOP_TB_F)
top_heap_one_subtree_mass_TOP   := $(TOP_TB_TOP)
top_heap_one_subtree_mass_SEEDS := 1
top_heap_one_subtree_mass_ARGS  := +test=heap_one_subtree_mass \
                                   +outdir=$(BUILD)/top/top_heap_one_subtree_mass

TESTS += top_dr24_withdraw_rehead
top_dr24_withdraw_rehead_F      := $(TOP_TB_F)
top_dr24_withdraw_rehead_TOP    := $(TOP_TB_TOP)
top_dr24_withdraw_rehead_SEEDS  := 1
top_dr24_withdraw_rehead_ARGS   := +test=dr24_withdraw_rehead \
                                   +outdir=$(BUILD)/top/top_dr24_withdraw_rehead

TESTS += top_dr24_shaped_return
top_dr24_shaped_return_F        := $(TOP_TB_F)
top_dr24_shaped_return_TOP      := $(TOP_TB_TOP)
top_dr24_shaped_return_SEEDS    := 1
top_dr24_shaped_return_ARGS     := +test=dr24_shaped_return \
                                   +outdir=$(BUILD)/top/top_dr24_shaped_return
