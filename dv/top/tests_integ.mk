# =============================================================================
# tests_integ.mk
# Top-level tests of error repair and rebuild
# =============================================================================

TESTS += top_integ_single_flip
top_integ_single_flip_F      := $(TOP_TB_F)
top_integ_single_flip_TOP    := $(TOP_TB_TOP)
top_integ_single_flip_SEEDS  := 1
top_integ_single_flip_ARGS   := +test=integ_single_flip +outdir=$(BUILD)/top/top_integ_single_flip

TESTS += top_integ_double_flip
top_integ_double_flip_F      := $(TOP_TB_F)
top_integ_double_flip_TOP    := $(TOP_TB_TOP)
top_integ_double_flip_SEEDS  := 1
top_integ_double_flip_ARGS   := +test=integ_double_flip +outdir=$(BUILD)/top/top_integ_double_flip

TESTS += top_integ_protocol
top_integ_protocol_F         := $(TOP_TB_F)
top_integ_protocol_TOP       := $(TOP_TB_TOP)
top_integ_protocol_SEEDS     := 1
top_integ_protocol_ARGS      := +test=integ_protocol +outdir=$(BUILD)/top/top_integ_protocol

TESTS += top_integ_watchdog
top_integ_watchdog_F         := $(TOP_TB_F)
top_integ_watchdog_TOP       := $(TOP_TB_TOP)
top_integ_watchdog_SEEDS     := 1
top_integ_watchdog_ARGS      := +test=integ_watchdog +outdir=$(BUILD)/top/top_integ_watchdog

# rebuild and audit
TESTS += top_integ_rebuild_dwrr
top_integ_rebuild_dwrr_F     := $(TOP_TB_F)
top_integ_rebuild_dwrr_TOP   := $(TOP_TB_TOP)
top_integ_rebuild_dwrr_SEEDS := 1
top_integ_rebuild_dwrr_ARGS  := +test=integ_rebuild_dwrr +outdir=$(BUILD)/top/top_integ_rebuild_dwrr

TESTS += top_integ_rebuild_heap
top_integ_rebuild_heap_F     := $(TOP_TB_F)
top_integ_rebuild_heap_TOP   := $(TOP_TB_TOP)
top_integ_rebuild_heap_SEEDS := 1
top_integ_rebuild_heap_ARGS  := +test=integ_rebuild_heap +outdir=$(BUILD)/top/top_integ_rebuild_heap

TESTS += top_integ_rebuild_time_dwrr
top_integ_rebuild_time_dwrr_F     := $(TOP_TB_F)
top_integ_rebuild_time_dwrr_TOP   := $(TOP_TB_TOP)
top_integ_rebuild_time_dwrr_SEEDS := 1
top_integ_rebuild_time_dwrr_ARGS  := +test=integ_rebuild_time_dwrr \
                                     +outdir=$(BUILD)/top/top_integ_rebuild_time_dwrr

TESTS += top_integ_rebuild_time_heap
top_integ_rebuild_time_heap_F     := $(TOP_TB_F)
top_integ_rebuild_time_heap_TOP   := $(TOP_TB_TOP)
top_integ_rebuild_time_heap_SEEDS := 1
top_integ_rebuild_time_heap_ARGS  := +test=integ_rebuild_time_heap \
                                     +outdir=$(BUILD)/top/top_integ_rebuild_time_heap

TESTS += top_integ_scrub_survey
top_integ_scrub_survey_F     := $(TOP_TB_F)
top_integ_scrub_survey_TOP   := $(TOP_TB_TOP)
top_integ_scrub_survey_SEEDS := 1
top_integ_scrub_survey_ARGS  := +test=integ_scrub_survey +outdir=$(BUILD)/top/top_integ_scrub_survey

TESTS += top_integ_scrub_survey_mixed
top_integ_scrub_survey_mixed_F     := $(TOP_TB_F)
top_integ_scrub_survey_mixed_TOP   := $(TOP_TB_TOP)
top_integ_scrub_survey_mixed_SEEDS := 1
top_integ_scrub_survey_mixed_ARGS  := +test=integ_scrub_survey_mixed \
                                      +outdir=$(BUILD)/top/top_integ_scrub_survey_mixed

TESTS += top_integ_scrub_single
top_integ_scrub_single_F     := $(TOP_TB_F)
top_integ_scrub_single_TOP   := $(TOP_TB_TOP)
top_integ_scrub_single_SEEDS := 1
top_integ_scrub_single_ARGS  := +test=integ_scrub_single +outdir=$(BUILD)/top/top_integ_scrub_single

TESTS += top_integ_scrub_double
top_integ_scrub_double_F     := $(TOP_TB_F)
top_integ_scrub_double_TOP   := $(TOP_TB_TOP)
top_integ_scrub_double_SEEDS := 1
top_integ_scrub_double_ARGS  := +test=integ_scrub_double +outdir=$(BUILD)/top/top_integ_scrub_double

TESTS += top_integ_uc2_ring_flip
top_integ_uc2_ring_flip_F     := $(TOP_TB_F)
top_integ_uc2_ring_flip_TOP   := $(TOP_TB_TOP)
top_integ_uc2_ring_flip_SEEDS := 1
top_integ_uc2_ring_flip_ARGS  := +test=integ_uc2_ring_flip +outdir=$(BUILD)/top/top_integ_uc2_ring_flip

TESTS += top_integ_uc2_heap_flip
top_integ_uc2_heap_flip_F     := $(TOP_TB_F)
top_integ_uc2_heap_flip_TOP   := $(TOP_TB_TOP)
top_integ_uc2_heap_flip_SEEDS := 1
top_integ_uc2_heap_flip_ARGS  := +test=integ_uc2_heap_flip +outdir=$(BUILD)/top/top_integ_uc2_heap_flip

TESTS += top_integ_uc2_ring_link
top_integ_uc2_ring_link_F     := $(TOP_TB_F)
top_integ_uc2_ring_link_TOP   := $(TOP_TB_TOP)
top_integ_uc2_ring_link_SEEDS := 1
top_integ_uc2_ring_link_ARGS  := +test=integ_uc2_ring_link +outdir=$(BUILD)/top/top_integ_uc2_ring_link

TESTS += top_integ_uc2_heap_link
top_integ_uc2_heap_link_F     := $(TOP_TB_F)
top_integ_uc2_heap_link_TOP   := $(TOP_TB_TOP)
top_integ_uc2_heap_link_SEEDS := 1
top_integ_uc2_heap_link_ARGS  := +test=integ_uc2_heap_link +outdir=$(BUILD)/top/top_integ_uc2_heap_link

TESTS += top_integ_dr17_rebuild
top_integ_dr17_rebuild_F      := $(TOP_TB_F)
top_integ_dr17_rebuild_TOP    := $(TOP_TB_TOP)
top_integ_dr17_rebuild_SEEDS  := 1
top_integ_dr17_rebuild_ARGS   := +test=integ_dr17_rebuild +outdir=$(BUILD)/top/top_integ_dr17_rebuild

TESTS += top_integ_starved_child
top_integ_starved_child_F     := $(TOP_TB_F)
top_integ_starved_child_TOP   := $(TOP_TB_TOP)
top_integ_starved_child_SEEDS := 1
top_integ_starved_child_ARGS  := +test=integ_starved_child +outdir=$(BUILD)/top/top_integ_starved_child

TESTS += top_integ_cfg_flip
top_integ_cfg_flip_F          := $(TOP_TB_F)
top_integ_cfg_flip_TOP        := $(TOP_TB_TOP)
top_integ_cfg_flip_SEEDS      := 1
top_integ_cfg_flip_ARGS       := +test=integ_cfg_flip +outdir=$(BUILD)/top/top_integ_cfg_flip

TESTS += top_integ_stats_flip
top_integ_stats_flip_F        := $(TOP_TB_F)
top_integ_stats_flip_TOP      := $(TOP_TB_TOP)
top_integ_stats_flip_SEEDS    := 1
top_integ_stats_flip_ARGS     := +test=integ_stats_flip +outdir=$(BUILD)/top/top_integ_stats_flip

TESTS += top_integ_reconcile
top_integ_reconcile_F         := $(TOP_TB_F)
top_integ_reconcile_TOP       := $(TOP_TB_TOP)
top_integ_reconcile_SEEDS     := 1
top_integ_reconcile_ARGS      := +test=integ_reconcile +outdir=$(BUILD)/top/top_integ_reconcile
