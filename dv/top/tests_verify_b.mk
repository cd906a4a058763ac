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

TESTS += top_uc4_heap_pair_200us
top_uc4_heap_pair_200us_F       := $(TOP_TB_F)
top_uc4_heap_pair_200us_TOP     := $(TOP_TB_TOP)
top_uc4_heap_pair_200us_SEEDS   := 1 2
top_uc4_heap_pair_200us_ARGS    := +test=uc4_heap_pair_200us +max_cycles=250000 \
                                   +outdir=$(BUILD)/top/top_uc4_heap_pair_200us

TESTS += top_shaped_accounting
top_shaped_accounting_F         := $(TOP_TB_F)
top_shaped_accounting_TOP       := $(TOP_TB_TOP)
top_shaped_accounting_SEEDS     := 1 2
top_shaped_accounting_ARGS      := +test=shaped_accounting +max_cycles=400000 \
                                   +outdir=$(BUILD)/top/top_shaped_accounting

TESTS += top_tod_step_dwrr_shaped
top_tod_step_dwrr_shaped_F      := $(TOP_TB_F)
top_tod_step_dwrr_shaped_TOP    := $(TOP_TB_TOP)
top_tod_step_dwrr_shaped_SEEDS  := 1 2
top_tod_step_dwrr_shaped_ARGS   := +test=tod_step_dwrr_shaped +max_cycles=600000 \
                                   +outdir=$(BUILD)/top/top_tod_step_dwrr_shaped

TESTS += top_tod_step_gate_lists
top_tod_step_gate_lists_F       := $(TOP_TB_F)
top_tod_step_gate_lists_TOP     := $(TOP_TB_TOP)
top_tod_step_gate_lists_SEEDS   := 1 2 3
top_tod_step_gate_lists_ARGS    := +test=tod_step_gate_lists +max_cycles=800000 \
                                   +outdir=$(BUILD)/top/top_tod_step_gate_lists

AUDIT_TESTS := audit_ring_twice audit_ring_loop audit_ring_cross audit_heap_order

define AUDIT_TEST
TESTS += top_$(1)
top_$(1)_F     := $$(TOP_TB_F)
top_$(1)_TOP   := $$(TOP_TB_TOP)
top_$(1)_SEEDS := 1
top_$(1)_ARGS  := +test=$(1) +outdir=$$(BUILD)/top/top_$(1)
endef
$(foreach t,$(AUDIT_TESTS),$(eval $(call AUDIT_TEST,$(t))))
