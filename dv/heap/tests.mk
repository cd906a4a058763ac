# =============================================================================
# tests.mk
# Heap engine unit tests
# =============================================================================

HEAP_F   := dv/heap/tb_heap.f
HEAP_TOP := tb_heap

TESTS += heap_random
heap_random_F     := $(HEAP_F)
heap_random_TOP   := $(HEAP_TOP)
heap_random_SEEDS := 1 2 3
heap_random_ARGS  := +test=random

TESTS += heap_back_to_back
heap_back_to_back_F     := $(HEAP_F)
heap_back_to_back_TOP   := $(HEAP_TOP)
heap_back_to_back_SEEDS := 1 2
heap_back_to_back_ARGS  := +test=back_to_back

TESTS += heap_tiers
heap_tiers_F     := $(HEAP_F)
heap_tiers_TOP   := $(HEAP_TOP)
heap_tiers_SEEDS := 1 2
heap_tiers_ARGS  := +test=tiers

TESTS += heap_wrap
heap_wrap_F     := $(HEAP_F)
heap_wrap_TOP   := $(HEAP_TOP)
heap_wrap_SEEDS := 1 2
heap_wrap_ARGS  := +test=wrap

TESTS += heap_full
heap_full_F     := $(HEAP_F)
heap_full_TOP   := $(HEAP_TOP)
heap_full_SEEDS := 1
heap_full_ARGS  := +test=full

TESTS += heap_mass_one
heap_mass_one_F     := $(HEAP_F)
heap_mass_one_TOP   := $(HEAP_TOP)
heap_mass_one_SEEDS := 1
heap_mass_one_ARGS  := +test=mass_one

TESTS += heap_mass_blocked
heap_mass_blocked_F     := $(HEAP_F)
heap_mass_blocked_TOP   := $(HEAP_TOP)
heap_mass_blocked_SEEDS := 1
heap_mass_blocked_ARGS  := +test=mass_blocked

TESTS += heap_mass_worst
heap_mass_worst_F     := $(HEAP_F)
heap_mass_worst_TOP   := $(HEAP_TOP)
heap_mass_worst_SEEDS := 1
heap_mass_worst_ARGS  := +test=mass_worst

TESTS += heap_mass_loop
heap_mass_loop_F     := $(HEAP_F)
heap_mass_loop_TOP   := $(HEAP_TOP)
heap_mass_loop_SEEDS := 1
heap_mass_loop_ARGS  := +test=mass_loop

TESTS += heap_errors
heap_errors_F     := $(HEAP_F)
heap_errors_TOP   := $(HEAP_TOP)
heap_errors_SEEDS := 1 2
heap_errors_ARGS  := +test=errors

TESTS += heap_reduced
heap_reduced_F     := $(HEAP_F)
heap_reduced_TOP   := $(HEAP_TOP)
heap_reduced_SEEDS := 1
heap_reduced_ARGS  := +test=random -G NUM_SUBS=128

TESTS += heap_tiny
heap_tiny_F     := $(HEAP_F)
heap_tiny_TOP   := $(HEAP_TOP)
heap_tiny_SEEDS := 1 2
heap_tiny_ARGS  := +test=random -G NUM_SUBS=4 -G HEAP_LEVELS=3

TESTS += heap_tiny_full
heap_tiny_full_F     := $(HEAP_F)
heap_tiny_full_TOP   := $(HEAP_TOP)
heap_tiny_full_SEEDS := 1
heap_tiny_full_ARGS  := +test=full -G NUM_SUBS=32 -G HEAP_LEVELS=3

TESTS += heap_loop
heap_loop_F     := $(HEAP_F)
heap_loop_TOP   := $(HEAP_TOP)
heap_loop_SEEDS := 1 2
heap_loop_ARGS  := +test=loop

TESTS += heap_loop_return
heap_loop_return_F     := $(HEAP_F)
heap_loop_return_TOP   := $(HEAP_TOP)
heap_loop_return_SEEDS := 1 2
heap_loop_return_ARGS  := +test=loop_return

TESTS += heap_rebind
heap_rebind_F     := $(HEAP_F)
heap_rebind_TOP   := $(HEAP_TOP)
heap_rebind_SEEDS := 1 2
heap_rebind_ARGS  := +test=rebind

TESTS += heap_loop_tight
heap_loop_tight_F     := $(HEAP_F)
heap_loop_tight_TOP   := $(HEAP_TOP)
heap_loop_tight_SEEDS := 1 2
heap_loop_tight_ARGS  := +test=loop +gap=6

TESTS += heap_free
heap_free_F     := dv/heap/tb_heap_free.f
heap_free_TOP   := tb_heap_free
heap_free_SEEDS := 1 2
heap_free_ARGS  :=

TESTS += heap_free_tiny
heap_free_tiny_F     := dv/heap/tb_heap_free.f
heap_free_tiny_TOP   := tb_heap_free
heap_free_tiny_SEEDS := 1
heap_free_tiny_ARGS  := -G LEVELS=3

TESTS += heap_shaping
heap_shaping_F     := $(HEAP_F)
heap_shaping_TOP   := $(HEAP_TOP)
heap_shaping_SEEDS := 1 2 3
heap_shaping_ARGS  := +test=shaping

TESTS += heap_r2_4_committed_waiting
heap_r2_4_committed_waiting_F     := $(HEAP_F)
heap_r2_4_committed_waiting_TOP   := $(HEAP_TOP)
heap_r2_4_committed_waiting_SEEDS := 1 2
heap_r2_4_committed_waiting_ARGS  := +test=committed_waiting
