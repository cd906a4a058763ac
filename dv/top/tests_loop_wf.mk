# =============================================================================
# tests_loop_wf.mk
# Top-level tests of lone WF2Q+ groups at line rate
# =============================================================================

TESTS += top_loop_wf_equal_16
top_loop_wf_equal_16_F        := $(TOP_TB_F)
top_loop_wf_equal_16_TOP      := $(TOP_TB_TOP)
top_loop_wf_equal_16_SEEDS    := 1
top_loop_wf_equal_16_ARGS     := +test=loop_wf_equal_16 +max_cycles=400000 \
                                 +outdir=$(BUILD)/top/top_loop_wf_equal_16

TESTS += top_loop_wf_equal_96
top_loop_wf_equal_96_F        := $(TOP_TB_F)
top_loop_wf_equal_96_TOP      := $(TOP_TB_TOP)
top_loop_wf_equal_96_SEEDS    := 1
top_loop_wf_equal_96_ARGS     := +test=loop_wf_equal_96 +max_cycles=400000 \
                                 +outdir=$(BUILD)/top/top_loop_wf_equal_96

TESTS += top_loop_wf_equal_341
top_loop_wf_equal_341_F       := $(TOP_TB_F)
top_loop_wf_equal_341_TOP     := $(TOP_TB_TOP)
top_loop_wf_equal_341_SEEDS   := 1
top_loop_wf_equal_341_ARGS    := +test=loop_wf_equal_341 +max_cycles=400000 \
                                 +outdir=$(BUILD)/top/top_loop_wf_equal_341

TESTS += top_loop_wf_heavy_holds
top_loop_wf_heavy_holds_F     := $(TOP_TB_F)
top_loop_wf_heavy_holds_TOP   := $(TOP_TB_TOP)
top_loop_wf_heavy_holds_SEEDS := 1
top_loop_wf_heavy_holds_ARGS  := +test=loop_wf_heavy_holds +max_cycles=400000 \
                                 +outdir=$(BUILD)/top/top_loop_wf_heavy_holds

TESTS += top_loop_wf_staggered
top_loop_wf_staggered_F       := $(TOP_TB_F)
top_loop_wf_staggered_TOP     := $(TOP_TB_TOP)
top_loop_wf_staggered_SEEDS   := 1 2
top_loop_wf_staggered_ARGS    := +test=loop_wf_staggered +max_cycles=400000 \
                                 +outdir=$(BUILD)/top/top_loop_wf_staggered

TESTS += top_loop_wf_two_class
top_loop_wf_two_class_F       := $(TOP_TB_F)
top_loop_wf_two_class_TOP     := $(TOP_TB_TOP)
top_loop_wf_two_class_SEEDS   := 1
top_loop_wf_two_class_ARGS    := +test=loop_wf_two_class +max_cycles=400000 \
                                 +outdir=$(BUILD)/top/top_loop_wf_two_class
