# =============================================================================
# tests.mk
# Integrity unit tests
# =============================================================================

INTEG_TESTS := counters regs scrub watchdog ram_errors scrub_reports reset

define INTEG_TEST
TESTS += integ_$(1)
integ_$(1)_F     := dv/integ/tb_integ.f
integ_$(1)_TOP   := tb_integ
integ_$(1)_SEEDS := 1 2
integ_$(1)_ARGS  := +test=$(1)
endef

$(foreach t,$(INTEG_TESTS),$(eval $(call INTEG_TEST,$(t))))
