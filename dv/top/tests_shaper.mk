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

TESTS += top_r2_4_committed_first
top_r2_4_committed_first_F     := $(TOP_TB_F)
top_r2_4_committed_first_TOP   := $(TOP_TB_TOP)
top_r2_4_committed_first_SEEDS := 1
top_r2_4_committed_first_ARGS  := +test=r2_4_committed_first \
                                  +outdir=$(BUILD)/top/top_r2_4_committed_first

TESTS += top_r2_3_shaped_return
top_r2_3_shaped_return_F       := $(TOP_TB_F)
top_r2_3_shaped_return_TOP     := $(TOP_TB_TOP)
top_r2_3_shaped_return_SEEDS   := 1
top_r2_3_shaped_return_ARGS    := +test=r2_3_shaped_return \
                                  +outdir=$(BUILD)/top/top_r2_3_shaped_return

TESTS += top_uc4_group_peak
top_uc4_group_peak_F           := $(TOP_TB_F)
top_uc4_group_peak_TOP         := $(TOP_TB_TOP)
top_uc4_group_peak_SEEDS       := 1
top_uc4_group_peak_ARGS        := +test=uc4_group_peak +outdir=$(BUILD)/top/top_uc4_group_peak

TESTS += top_uc4_peak_competing
top_uc4_peak_competing_F       := $(TOP_TB_F)
top_uc4_peak_competing_TOP     := $(TOP_TB_TOP)
top_uc4_peak_competing_SEEDS   := 1
top_uc4_peak_competing_ARGS    := +test=uc4_peak_competing \
                                  +outdir=$(BUILD)/top/top_uc4_peak_competing

TESTS += top_shaper_model_state
top_shaper_model_state_F       := $(TOP_TB_F)
top_shaper_model_state_TOP     := $(TOP_TB_TOP)
top_shaper_model_state_SEEDS   := 1
top_shaper_model_state_ARGS    := +test=shaper_model_state \
                                  +outdir=$(BUILD)/top/top_shaper_model_state

TESTS += top_shaper_model_state_bare
top_shaper_model_state_bare_F     := $(TOP_TB_F)
top_shaper_model_state_bare_TOP   := $(TOP_TB_TOP)
top_shaper_model_state_bare_SEEDS := 1
top_shaper_model_state_bare_ARGS  := +test=shaper_model_state +overhead=0 \
                                     +outdir=$(BUILD)/top/top_shaper_model_state_bare
