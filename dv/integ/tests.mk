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

LOC_TESTS := move audit child rehead

define LOC_TEST
TESTS += integ_loc_$(1)
integ_loc_$(1)_F     := dv/integ/tb_integ_loc.f
integ_loc_$(1)_TOP   := tb_integ_loc
integ_loc_$(1)_SEEDS := 1 2
integ_loc_$(1)_ARGS  := +test=$(1)
endef

$(foreach t,$(LOC_TESTS),$(eval $(call LOC_TEST,$(t))))

AUDIT_TESTS := ring map owner

define AUDIT_TEST
TESTS += integ_audit_$(1)
integ_audit_$(1)_F     := dv/integ/tb_integ_audit.f
integ_audit_$(1)_TOP   := tb_integ_audit
integ_audit_$(1)_SEEDS := 1 2
integ_audit_$(1)_ARGS  := +test=$(1)
endef

$(foreach t,$(AUDIT_TESTS),$(eval $(call AUDIT_TEST,$(t))))

WALK_TESTS := clean twice loop owner count place late held skip retry

define WALK_TEST
TESTS += integ_walk_$(1)
integ_walk_$(1)_F     := dv/integ/tb_integ_walk.f
integ_walk_$(1)_TOP   := tb_integ_walk
integ_walk_$(1)_SEEDS := 1 2
integ_walk_$(1)_ARGS  := +test=$(1)
endef

$(foreach t,$(WALK_TESTS),$(eval $(call WALK_TEST,$(t))))
