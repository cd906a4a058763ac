# =============================================================================
# tests.mk
# Shaper unit tests
# =============================================================================

SHAPER_F   := dv/shaper/tb_shaper.f
SHAPER_TOP := tb_shaper

TESTS += shaper_basic
shaper_basic_F     := $(SHAPER_F)
shaper_basic_TOP   := $(SHAPER_TOP)
shaper_basic_SEEDS := 1 2
shaper_basic_ARGS  := +test=basic +late_slots=64

TESTS += shaper_tod_wrap
shaper_tod_wrap_F     := $(SHAPER_F)
shaper_tod_wrap_TOP   := $(SHAPER_TOP)
shaper_tod_wrap_SEEDS := 1
shaper_tod_wrap_ARGS  := +test=tod_wrap +late_slots=64

TESTS += shaper_horizon
shaper_horizon_F     := $(SHAPER_F)
shaper_horizon_TOP   := $(SHAPER_TOP)
shaper_horizon_SEEDS := 1
shaper_horizon_ARGS  := +test=horizon +late_slots=4

TESTS += shaper_many_returns
shaper_many_returns_F     := $(SHAPER_F)
shaper_many_returns_TOP   := $(SHAPER_TOP)
shaper_many_returns_SEEDS := 1
shaper_many_returns_ARGS  := +test=many_returns +late_slots=64

TESTS += shaper_rate_change
shaper_rate_change_F     := $(SHAPER_F)
shaper_rate_change_TOP   := $(SHAPER_TOP)
shaper_rate_change_SEEDS := 1 2 3
shaper_rate_change_ARGS  := +test=rate_change +late_slots=64

TESTS += shaper_state
shaper_state_F     := $(SHAPER_F)
shaper_state_TOP   := $(SHAPER_TOP)
shaper_state_SEEDS := 1
shaper_state_ARGS  := +test=state +late_slots=64

TESTS += shaper_rate
shaper_rate_F     := $(SHAPER_F)
shaper_rate_TOP   := $(SHAPER_TOP)
shaper_rate_SEEDS := 1 2 3 4
shaper_rate_ARGS  := +test=rate +late_slots=3

TESTS += shaper_rate_small
shaper_rate_small_F     := $(SHAPER_F)
shaper_rate_small_TOP   := $(SHAPER_TOP)
shaper_rate_small_SEEDS := 1 2
shaper_rate_small_ARGS  := +test=rate_small +late_slots=3

TESTS += shaper_far
shaper_far_F     := $(SHAPER_F)
shaper_far_TOP   := $(SHAPER_TOP)
shaper_far_SEEDS := 1
shaper_far_ARGS  := +test=far +late_slots=64
