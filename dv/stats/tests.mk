# =============================================================================
# tests.mk
# Statistics counter tests
# =============================================================================

STATS_F   := dv/stats/tb_stats.f
STATS_TOP := tb_stats

TESTS += stats_back_to_back
stats_back_to_back_F      := $(STATS_F)
stats_back_to_back_TOP    := $(STATS_TOP)
stats_back_to_back_SEEDS  := 1 2
stats_back_to_back_ARGS   := +test=back_to_back

TESTS += stats_wrap
stats_wrap_F              := $(STATS_F)
stats_wrap_TOP            := $(STATS_TOP)
stats_wrap_SEEDS          := 1 2
stats_wrap_ARGS           := +test=wrap

TESTS += stats_snapshot
stats_snapshot_F          := $(STATS_F)
stats_snapshot_TOP        := $(STATS_TOP)
stats_snapshot_SEEDS      := 1 2
stats_snapshot_ARGS       := +test=snapshot

TESTS += stats_clear
stats_clear_F             := $(STATS_F)
stats_clear_TOP           := $(STATS_TOP)
stats_clear_SEEDS         := 1 2
stats_clear_ARGS          := +test=clear

TESTS += stats_uncorrectable
stats_uncorrectable_F     := $(STATS_F)
stats_uncorrectable_TOP   := $(STATS_TOP)
stats_uncorrectable_SEEDS := 1 2
stats_uncorrectable_ARGS  := +test=uncorrectable

TESTS += stats_regs
stats_regs_F              := $(STATS_F)
stats_regs_TOP            := $(STATS_TOP)
stats_regs_SEEDS          := 1
stats_regs_ARGS           := +test=regs
