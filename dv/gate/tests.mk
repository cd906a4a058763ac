# =============================================================================
# tests.mk
# Gate unit tests
# =============================================================================

GATE_TB_F   := dv/gate/tb_gate.f
GATE_TB_TOP := tb_gate

TESTS += gate_walk
gate_walk_F     := $(GATE_TB_F)
gate_walk_TOP   := $(GATE_TB_TOP)
gate_walk_SEEDS := 1 2 3
gate_walk_ARGS  := +test=walk

TESTS += gate_swap
gate_swap_F     := $(GATE_TB_F)
gate_swap_TOP   := $(GATE_TB_TOP)
gate_swap_SEEDS := 1 2
gate_swap_ARGS  := +test=swap

TESTS += gate_fit_example
gate_fit_example_F     := $(GATE_TB_F)
gate_fit_example_TOP   := $(GATE_TB_TOP)
gate_fit_example_SEEDS := 1
gate_fit_example_ARGS  := +test=fit_example

TESTS += gate_min_interval
gate_min_interval_F     := $(GATE_TB_F)
gate_min_interval_TOP   := $(GATE_TB_TOP)
gate_min_interval_SEEDS := 1 2
gate_min_interval_ARGS  := +test=min_interval

TESTS += gate_regs
gate_regs_F     := $(GATE_TB_F)
gate_regs_TOP   := $(GATE_TB_TOP)
gate_regs_SEEDS := 1
gate_regs_ARGS  := +test=regs

# -----------------------------------------------------------------------------
# Registers and tables through the top, with and without gates
# -----------------------------------------------------------------------------

TESTS += gate_top_regs
gate_top_regs_F     := dv/gate/tb_gate_top.f
gate_top_regs_TOP   := tb_gate_top
gate_top_regs_SEEDS := 1
gate_top_regs_ARGS  := -G GATES_EN=1

TESTS += gate_absent
gate_absent_F     := dv/gate/tb_gate_top.f
gate_absent_TOP   := tb_gate_top
gate_absent_SEEDS := 1
gate_absent_ARGS  := -G GATES_EN=0

TESTS += gate_halt
gate_halt_F     := $(GATE_TB_F)
gate_halt_TOP   := $(GATE_TB_TOP)
gate_halt_SEEDS := 1 2
gate_halt_ARGS  := +test=halt

TESTS += gate_far_base
gate_far_base_F     := $(GATE_TB_F)
gate_far_base_TOP   := $(GATE_TB_TOP)
gate_far_base_SEEDS := 1
gate_far_base_ARGS  := +test=far_base

TESTS += gate_reset
gate_reset_F     := $(GATE_TB_F)
gate_reset_TOP   := $(GATE_TB_TOP)
gate_reset_SEEDS := 1 2
gate_reset_ARGS  := +test=reset

TESTS += gate_tod_step
gate_tod_step_F     := $(GATE_TB_F)
gate_tod_step_TOP   := $(GATE_TB_TOP)
gate_tod_step_SEEDS := 1 2 3
gate_tod_step_ARGS  := +test=tod_step
