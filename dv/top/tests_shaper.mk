# =============================================================================
# tests_shaper.mk
# Top-level tests of shaping
# =============================================================================

TESTS += top_shaper_state
top_shaper_state_F     := $(TOP_TB_F)
top_shaper_state_TOP   := $(TOP_TB_TOP)
top_shaper_state_SEEDS := 1
top_shaper_state_ARGS  := +test=shaper_state +outdir=$(BUILD)/top/top_shaper_state

TESTS += top_uc4_shaping
top_uc4_shaping_F      := $(TOP_TB_F)
top_uc4_shaping_TOP    := $(TOP_TB_TOP)
top_uc4_shaping_SEEDS  := 1
top_uc4_shaping_ARGS   := +test=uc4_shaping +outdir=$(BUILD)/top/top_uc4_shaping
