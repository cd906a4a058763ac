# =============================================================================
# tests_verify_b.mk
# Top-level tests of shaped groups and armed withdrawals
# =============================================================================

TESTS += top_shaped_heap_pair
top_shaped_heap_pair_F          := $(TOP_TB_F)
top_shaped_heap_pair_TOP        := $(TOP_TB_TOP)
top_shaped_heap_pair_SEEDS      := 1 2
top_shaped_heap_pair_ARGS       := +test=shaped_heap_pair +max_cycles=200000 \
                                   +outdir=$(BUILD)/top/top_shaped_heap_pair

TESTS += top_dwrr_rekey_no_head
top_dwrr_rekey_no_head_F        := $(TOP_TB_F)
top_dwrr_rekey_no_head_TOP      := $(TOP_TB_TOP)
top_dwrr_rekey_no_head_SEEDS    := 1 2
top_dwrr_rekey_no_head_ARGS     := +test=dwrr_rekey_no_head +max_cycles=400000 \
                                   +outdir=$(BUILD)/top/top_dwrr_rekey_no_head

TESTS += top_gate_withdraw_rehead
top_gate_withdraw_rehead_F      := $(TOP_TB_F)
top_gate_withdraw_rehead_TOP    := $(TOP_TB_TOP)
top_gate_withdraw_rehead_SEEDS  := 1 2
top_gate_withdraw_rehead_ARGS   := +test=gate_withdraw_rehead +max_cycles=400000 \
                                   +outdir=$(BUILD)/top/top_gate_withdraw_rehead
