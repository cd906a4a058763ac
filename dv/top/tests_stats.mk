# =============================================================================
# tests_stats.mk
# Top-level tests of the statistics counters
# =============================================================================

TESTS += top_stats_counters
top_stats_counters_F       := $(TOP_TB_F)
top_stats_counters_TOP     := $(TOP_TB_TOP)
top_stats_counters_SEEDS   := 1
top_stats_counters_ARGS    := +test=stats_counters +decisions=12000 \
                              +outdir=$(BUILD)/top/top_stats_counters

TESTS += top_stats_window
top_stats_window_F         := $(TOP_TB_F)
top_stats_window_TOP       := $(TOP_TB_TOP)
top_stats_window_SEEDS     := 1
top_stats_window_ARGS      := +test=stats_window +outdir=$(BUILD)/top/top_stats_window

# Run on the build without statistics only, so not listed in TESTS here
top_stats_absent_F         := $(TOP_TB_F)
top_stats_absent_TOP       := $(TOP_TB_TOP)
top_stats_absent_SEEDS     := 1
top_stats_absent_ARGS      := +test=stats_absent +outdir=$(BUILD)/top/top_stats_absent

TESTS += top_stats_model
top_stats_model_F          := $(TOP_TB_F)
top_stats_model_TOP        := $(TOP_TB_TOP)
top_stats_model_SEEDS      := 1
top_stats_model_ARGS       := +test=stats_model +decisions=12000 -GNUM_SUBS=256 \
                              +outdir=$(BUILD)/top/top_stats_model

TESTS += top_stats_wrap_model
top_stats_wrap_model_F     := $(TOP_TB_F)
top_stats_wrap_model_TOP   := $(TOP_TB_TOP)
top_stats_wrap_model_SEEDS := 1
top_stats_wrap_model_ARGS  := +test=stats_wrap_model +decisions=12000 -GNUM_SUBS=256 \
                              +outdir=$(BUILD)/top/top_stats_wrap_model
