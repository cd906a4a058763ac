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
