# =============================================================================
# tests.mk
# Class selector unit tests
# =============================================================================

CSEL_TESTS := strict share tie wrap dr01 dr10 allowed reselect bank b2b random reset ecc \
              defer_restore block_return table_defer loop shape_pair shape_mark shape_wrap \
              shape_rekey

TESTS += $(addprefix csel_,$(CSEL_TESTS))

$(foreach t,$(CSEL_TESTS),$(eval csel_$(t)_F     := dv/csel/tb_csel.f))
$(foreach t,$(CSEL_TESTS),$(eval csel_$(t)_TOP   := tb_csel))
$(foreach t,$(CSEL_TESTS),$(eval csel_$(t)_SEEDS := 1 2))
$(foreach t,$(CSEL_TESTS),$(eval csel_$(t)_ARGS  := +test=$(t)))

csel_random_SEEDS := 1 2 3 4
csel_defer_restore_SEEDS := 1 2 3

# The epoch test runs past the default cycle watchdog
csel_dr10_ARGS += +max_cycles=20000000
