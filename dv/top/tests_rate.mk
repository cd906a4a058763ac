# =============================================================================
# tests_rate.mk
# Top-level tests of lone-group line rate and shaped rates
# =============================================================================

# -----------------------------------------------------------------------------
# Lone-group line rate
# -----------------------------------------------------------------------------

TESTS += top_loop_dwrr_pair64
top_loop_dwrr_pair64_F           := $(TOP_TB_F)
top_loop_dwrr_pair64_TOP         := $(TOP_TB_TOP)
top_loop_dwrr_pair64_SEEDS       := 1 2
top_loop_dwrr_pair64_ARGS        := +test=loop_dwrr_pair64 \
                                    +outdir=$(BUILD)/top/top_loop_dwrr_pair64

TESTS += top_loop_dwrr_sixteen
top_loop_dwrr_sixteen_F          := $(TOP_TB_F)
top_loop_dwrr_sixteen_TOP        := $(TOP_TB_TOP)
top_loop_dwrr_sixteen_SEEDS      := 1 2
top_loop_dwrr_sixteen_ARGS       := +test=loop_dwrr_sixteen \
                                    +outdir=$(BUILD)/top/top_loop_dwrr_sixteen

TESTS += top_loop_dwrr_tiny_quanta
top_loop_dwrr_tiny_quanta_F      := $(TOP_TB_F)
top_loop_dwrr_tiny_quanta_TOP    := $(TOP_TB_TOP)
top_loop_dwrr_tiny_quanta_SEEDS  := 1 2
top_loop_dwrr_tiny_quanta_ARGS   := +test=loop_dwrr_tiny_quanta \
                                    +outdir=$(BUILD)/top/top_loop_dwrr_tiny_quanta

TESTS += top_loop_dwrr_1024
top_loop_dwrr_1024_F             := $(TOP_TB_F)
top_loop_dwrr_1024_TOP           := $(TOP_TB_TOP)
top_loop_dwrr_1024_SEEDS         := 1 2 3 4
top_loop_dwrr_1024_ARGS          := +test=loop_dwrr_1024 \
                                    +outdir=$(BUILD)/top/top_loop_dwrr_1024

TESTS += top_loop_heap_96
top_loop_heap_96_F               := $(TOP_TB_F)
top_loop_heap_96_TOP             := $(TOP_TB_TOP)
top_loop_heap_96_SEEDS           := 1
top_loop_heap_96_ARGS            := +test=loop_heap_96 +outdir=$(BUILD)/top/top_loop_heap_96

# -----------------------------------------------------------------------------
# Shaped rates, re-keys and drain
# -----------------------------------------------------------------------------

TESTS += top_shaped_heap_audit
top_shaped_heap_audit_F          := $(TOP_TB_F)
top_shaped_heap_audit_TOP        := $(TOP_TB_TOP)
top_shaped_heap_audit_SEEDS      := 1
top_shaped_heap_audit_ARGS       := +test=shaped_heap_audit \
                                    +outdir=$(BUILD)/top/top_shaped_heap_audit

TESTS += top_dwrr_rekey_committed
top_dwrr_rekey_committed_F       := $(TOP_TB_F)
top_dwrr_rekey_committed_TOP     := $(TOP_TB_TOP)
top_dwrr_rekey_committed_SEEDS   := 1 2
top_dwrr_rekey_committed_ARGS    := +test=dwrr_rekey_committed \
                                    +outdir=$(BUILD)/top/top_dwrr_rekey_committed

TESTS += top_shaped_drain
top_shaped_drain_F               := $(TOP_TB_F)
top_shaped_drain_TOP             := $(TOP_TB_TOP)
top_shaped_drain_SEEDS           := 1 2 3 4
top_shaped_drain_ARGS            := +test=shaped_drain +outdir=$(BUILD)/top/top_shaped_drain

