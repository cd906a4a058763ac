# =============================================================================
# tests.mk
# Register file, error log and configuration bank tests
# =============================================================================

REGS_F   := dv/regs/tb_regs.f
REGS_TOP := tb_regs

TESTS += regs_registers regs_axi regs_indirect regs_errlog regs_commit regs_refuse regs_reset \
         regs_commit_full regs_copy_unreadable regs_errlog_rotation \
         regs_stale

regs_registers_F     := $(REGS_F)
regs_registers_TOP   := $(REGS_TOP)
regs_registers_SEEDS := 1 2 3
regs_registers_ARGS  := +test=registers

regs_axi_F     := $(REGS_F)
regs_axi_TOP   := $(REGS_TOP)
regs_axi_SEEDS := 1 2 3
regs_axi_ARGS  := +test=axi

regs_indirect_F     := $(REGS_F)
regs_indirect_TOP   := $(REGS_TOP)
regs_indirect_SEEDS := 1 2 3
regs_indirect_ARGS  := +test=indirect

regs_errlog_F     := $(REGS_F)
regs_errlog_TOP   := $(REGS_TOP)
regs_errlog_SEEDS := 1 2 3
regs_errlog_ARGS  := +test=errlog

regs_commit_F     := $(REGS_F)
regs_commit_TOP   := $(REGS_TOP)
regs_commit_SEEDS := 1 2 3
regs_commit_ARGS  := +test=commit

regs_refuse_F     := $(REGS_F)
regs_refuse_TOP   := $(REGS_TOP)
regs_refuse_SEEDS := 1 2 3
regs_refuse_ARGS  := +test=refuse

regs_reset_F     := $(REGS_F)
regs_reset_TOP   := $(REGS_TOP)
regs_reset_SEEDS := 1 2 3
regs_reset_ARGS  := +test=reset

# Full-size banks in register-file macros
regs_commit_full_F     := $(REGS_F)
regs_commit_full_TOP   := $(REGS_TOP)
regs_commit_full_SEEDS := 1
regs_commit_full_ARGS  := +test=commit -GNUM_SUBS=2048 -GNUM_PORTS=16

# Bank copy meeting an unreadable active row
regs_copy_unreadable_F     := $(REGS_F)
regs_copy_unreadable_TOP   := $(REGS_TOP)
regs_copy_unreadable_SEEDS := 1 2 3
regs_copy_unreadable_ARGS  := +test=copy_unreadable

# Sources sharing the error log by turns
regs_errlog_rotation_F     := $(REGS_F)
regs_errlog_rotation_TOP   := $(REGS_TOP)
regs_errlog_rotation_SEEDS := 1 2 3
regs_errlog_rotation_ARGS  := +test=errlog_rotation

# Indirect answers that arrive after their access timed out
regs_stale_F     := $(REGS_F)
regs_stale_TOP   := $(REGS_TOP)
regs_stale_SEEDS := 1 2 3
regs_stale_ARGS  := +test=stale
