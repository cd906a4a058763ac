# =============================================================================
# tests.mk
# Head-length mirror tests
# =============================================================================

MIRROR_TESTS := random errors

define MIRROR_TEST
TESTS += mirror_$(1)
mirror_$(1)_F     := dv/rebuild/tb_head_mirror.f
mirror_$(1)_TOP   := tb_head_mirror
mirror_$(1)_SEEDS := 1 2
mirror_$(1)_ARGS  := +test=$(1)
endef

$(foreach t,$(MIRROR_TESTS),$(eval $(call MIRROR_TEST,$(t))))
