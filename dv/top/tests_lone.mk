# =============================================================================
# tests_lone.mk
# Top-level tests of emptied classes, races and backpressure
# =============================================================================

TESTS += top_lone_enqueue_sweep
top_lone_enqueue_sweep_F       := $(TOP_TB_F)
top_lone_enqueue_sweep_TOP     := $(TOP_TB_TOP)
top_lone_enqueue_sweep_SEEDS   := 1 2
top_lone_enqueue_sweep_ARGS    := +test=lone_enqueue_sweep +max_cycles=400000 \
                                  +outdir=$(BUILD)/top/top_lone_enqueue_sweep -GNUM_SUBS=128

TESTS += top_lone_backpressure
top_lone_backpressure_F        := $(TOP_TB_F)
top_lone_backpressure_TOP      := $(TOP_TB_TOP)
top_lone_backpressure_SEEDS    := 1
top_lone_backpressure_ARGS     := +test=lone_backpressure +max_cycles=400000 \
                                  +outdir=$(BUILD)/top/top_lone_backpressure -GNUM_SUBS=128

TESTS += top_lone_pause_mid
top_lone_pause_mid_F           := $(TOP_TB_F)
top_lone_pause_mid_TOP         := $(TOP_TB_TOP)
top_lone_pause_mid_SEEDS       := 1 2
top_lone_pause_mid_ARGS        := +test=lone_pause_mid +max_cycles=400000 \
                                  +outdir=$(BUILD)/top/top_lone_pause_mid -GNUM_SUBS=128

TESTS += top_lone_reset
top_lone_reset_F               := $(TOP_TB_F)
top_lone_reset_TOP             := $(TOP_TB_TOP)
top_lone_reset_SEEDS           := 1
top_lone_reset_ARGS            := +test=lone_reset +max_cycles=200000 \
                                  +outdir=$(BUILD)/top/top_lone_reset -GNUM_SUBS=128
