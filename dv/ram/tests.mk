# =============================================================================
# tests.mk
# RAM wrapper and SECDED tests
# =============================================================================

# -----------------------------------------------------------------------------
# Encoder and decoder, every segment width from 1 to 64
# -----------------------------------------------------------------------------

TESTS += ram_secded
ram_secded_F     := dv/ram/tb_secded.f
ram_secded_TOP   := tb_secded
ram_secded_SEEDS := 1
ram_secded_ARGS  :=

# -----------------------------------------------------------------------------
# Wrapper shapes
# -----------------------------------------------------------------------------
# Flop arrays (32x40, 16x100), depth tiles (1024x32), width tiles (128x120,
# 32x200), a depth that is not a power of two (300x70), and both directions
# with the mirror (2048x400).

RAM_FLOPS_G        := -G DEPTH=32 -G WIDTH=40 -G MIRROR=0
RAM_FLOPS_MIRROR_G := -G DEPTH=16 -G WIDTH=100 -G MIRROR=1
RAM_DEEP_G         := -G DEPTH=1024 -G WIDTH=32 -G MIRROR=0
RAM_WIDE_G         := -G DEPTH=128 -G WIDTH=120 -G MIRROR=0
RAM_WIDE_MIRROR_G  := -G DEPTH=32 -G WIDTH=200 -G MIRROR=1
RAM_ODD_G          := -G DEPTH=300 -G WIDTH=70 -G MIRROR=0
RAM_TILED_MIRROR_G := -G DEPTH=2048 -G WIDTH=400 -G MIRROR=1

# 32 x 40

TESTS += ram_flops_init
ram_flops_init_F     := dv/ram/tb_ram.f
ram_flops_init_TOP   := tb_ram
ram_flops_init_SEEDS := 1 2
ram_flops_init_ARGS  := $(RAM_FLOPS_G) +test=init

TESTS += ram_flops_rw
ram_flops_rw_F     := dv/ram/tb_ram.f
ram_flops_rw_TOP   := tb_ram
ram_flops_rw_SEEDS := 1 2
ram_flops_rw_ARGS  := $(RAM_FLOPS_G) +test=rw

TESTS += ram_flops_single
ram_flops_single_F     := dv/ram/tb_ram.f
ram_flops_single_TOP   := tb_ram
ram_flops_single_SEEDS := 1 2
ram_flops_single_ARGS  := $(RAM_FLOPS_G) +test=single

TESTS += ram_flops_double
ram_flops_double_F     := dv/ram/tb_ram.f
ram_flops_double_TOP   := tb_ram
ram_flops_double_SEEDS := 1 2
ram_flops_double_ARGS  := $(RAM_FLOPS_G) +test=double

TESTS += ram_flops_repair
ram_flops_repair_F     := dv/ram/tb_ram.f
ram_flops_repair_TOP   := tb_ram
ram_flops_repair_SEEDS := 1 2
ram_flops_repair_ARGS  := $(RAM_FLOPS_G) +test=repair

TESTS += ram_flops_reset
ram_flops_reset_F     := dv/ram/tb_ram.f
ram_flops_reset_TOP   := tb_ram
ram_flops_reset_SEEDS := 1 2
ram_flops_reset_ARGS  := $(RAM_FLOPS_G) +test=reset

TESTS += ram_flops_stress
ram_flops_stress_F     := dv/ram/tb_ram.f
ram_flops_stress_TOP   := tb_ram
ram_flops_stress_SEEDS := 1 2
ram_flops_stress_ARGS  := $(RAM_FLOPS_G) +test=stress

# 16 x 100, mirrored

TESTS += ram_flops_mirror_init
ram_flops_mirror_init_F     := dv/ram/tb_ram.f
ram_flops_mirror_init_TOP   := tb_ram
ram_flops_mirror_init_SEEDS := 1 2
ram_flops_mirror_init_ARGS  := $(RAM_FLOPS_MIRROR_G) +test=init

TESTS += ram_flops_mirror_rw
ram_flops_mirror_rw_F     := dv/ram/tb_ram.f
ram_flops_mirror_rw_TOP   := tb_ram
ram_flops_mirror_rw_SEEDS := 1 2
ram_flops_mirror_rw_ARGS  := $(RAM_FLOPS_MIRROR_G) +test=rw

TESTS += ram_flops_mirror_single
ram_flops_mirror_single_F     := dv/ram/tb_ram.f
ram_flops_mirror_single_TOP   := tb_ram
ram_flops_mirror_single_SEEDS := 1 2
ram_flops_mirror_single_ARGS  := $(RAM_FLOPS_MIRROR_G) +test=single

TESTS += ram_flops_mirror_double
ram_flops_mirror_double_F     := dv/ram/tb_ram.f
ram_flops_mirror_double_TOP   := tb_ram
ram_flops_mirror_double_SEEDS := 1 2
ram_flops_mirror_double_ARGS  := $(RAM_FLOPS_MIRROR_G) +test=double

TESTS += ram_flops_mirror_repair
ram_flops_mirror_repair_F     := dv/ram/tb_ram.f
ram_flops_mirror_repair_TOP   := tb_ram
ram_flops_mirror_repair_SEEDS := 1 2
ram_flops_mirror_repair_ARGS  := $(RAM_FLOPS_MIRROR_G) +test=repair

TESTS += ram_flops_mirror_reset
ram_flops_mirror_reset_F     := dv/ram/tb_ram.f
ram_flops_mirror_reset_TOP   := tb_ram
ram_flops_mirror_reset_SEEDS := 1 2
ram_flops_mirror_reset_ARGS  := $(RAM_FLOPS_MIRROR_G) +test=reset

TESTS += ram_flops_mirror_stress
ram_flops_mirror_stress_F     := dv/ram/tb_ram.f
ram_flops_mirror_stress_TOP   := tb_ram
ram_flops_mirror_stress_SEEDS := 1 2
ram_flops_mirror_stress_ARGS  := $(RAM_FLOPS_MIRROR_G) +test=stress

# 1024 x 32

TESTS += ram_deep_init
ram_deep_init_F     := dv/ram/tb_ram.f
ram_deep_init_TOP   := tb_ram
ram_deep_init_SEEDS := 1 2
ram_deep_init_ARGS  := $(RAM_DEEP_G) +test=init

TESTS += ram_deep_rw
ram_deep_rw_F     := dv/ram/tb_ram.f
ram_deep_rw_TOP   := tb_ram
ram_deep_rw_SEEDS := 1 2
ram_deep_rw_ARGS  := $(RAM_DEEP_G) +test=rw

TESTS += ram_deep_single
ram_deep_single_F     := dv/ram/tb_ram.f
ram_deep_single_TOP   := tb_ram
ram_deep_single_SEEDS := 1 2
ram_deep_single_ARGS  := $(RAM_DEEP_G) +test=single

TESTS += ram_deep_double
ram_deep_double_F     := dv/ram/tb_ram.f
ram_deep_double_TOP   := tb_ram
ram_deep_double_SEEDS := 1 2
ram_deep_double_ARGS  := $(RAM_DEEP_G) +test=double

TESTS += ram_deep_repair
ram_deep_repair_F     := dv/ram/tb_ram.f
ram_deep_repair_TOP   := tb_ram
ram_deep_repair_SEEDS := 1 2
ram_deep_repair_ARGS  := $(RAM_DEEP_G) +test=repair

TESTS += ram_deep_reset
ram_deep_reset_F     := dv/ram/tb_ram.f
ram_deep_reset_TOP   := tb_ram
ram_deep_reset_SEEDS := 1 2
ram_deep_reset_ARGS  := $(RAM_DEEP_G) +test=reset

TESTS += ram_deep_stress
ram_deep_stress_F     := dv/ram/tb_ram.f
ram_deep_stress_TOP   := tb_ram
ram_deep_stress_SEEDS := 1 2
ram_deep_stress_ARGS  := $(RAM_DEEP_G) +test=stress

# 128 x 120

TESTS += ram_wide_init
ram_wide_init_F     := dv/ram/tb_ram.f
ram_wide_init_TOP   := tb_ram
ram_wide_init_SEEDS := 1 2
ram_wide_init_ARGS  := $(RAM_WIDE_G) +test=init

TESTS += ram_wide_rw
ram_wide_rw_F     := dv/ram/tb_ram.f
ram_wide_rw_TOP   := tb_ram
ram_wide_rw_SEEDS := 1 2
ram_wide_rw_ARGS  := $(RAM_WIDE_G) +test=rw

TESTS += ram_wide_single
ram_wide_single_F     := dv/ram/tb_ram.f
ram_wide_single_TOP   := tb_ram
ram_wide_single_SEEDS := 1 2
ram_wide_single_ARGS  := $(RAM_WIDE_G) +test=single

TESTS += ram_wide_double
ram_wide_double_F     := dv/ram/tb_ram.f
ram_wide_double_TOP   := tb_ram
ram_wide_double_SEEDS := 1 2
ram_wide_double_ARGS  := $(RAM_WIDE_G) +test=double

TESTS += ram_wide_repair
ram_wide_repair_F     := dv/ram/tb_ram.f
ram_wide_repair_TOP   := tb_ram
ram_wide_repair_SEEDS := 1 2
ram_wide_repair_ARGS  := $(RAM_WIDE_G) +test=repair

TESTS += ram_wide_reset
ram_wide_reset_F     := dv/ram/tb_ram.f
ram_wide_reset_TOP   := tb_ram
ram_wide_reset_SEEDS := 1 2
ram_wide_reset_ARGS  := $(RAM_WIDE_G) +test=reset

TESTS += ram_wide_stress
ram_wide_stress_F     := dv/ram/tb_ram.f
ram_wide_stress_TOP   := tb_ram
ram_wide_stress_SEEDS := 1 2
ram_wide_stress_ARGS  := $(RAM_WIDE_G) +test=stress

# 32 x 200, mirrored

TESTS += ram_wide_mirror_init
ram_wide_mirror_init_F     := dv/ram/tb_ram.f
ram_wide_mirror_init_TOP   := tb_ram
ram_wide_mirror_init_SEEDS := 1 2
ram_wide_mirror_init_ARGS  := $(RAM_WIDE_MIRROR_G) +test=init

TESTS += ram_wide_mirror_rw
ram_wide_mirror_rw_F     := dv/ram/tb_ram.f
ram_wide_mirror_rw_TOP   := tb_ram
ram_wide_mirror_rw_SEEDS := 1 2
ram_wide_mirror_rw_ARGS  := $(RAM_WIDE_MIRROR_G) +test=rw

TESTS += ram_wide_mirror_single
ram_wide_mirror_single_F     := dv/ram/tb_ram.f
ram_wide_mirror_single_TOP   := tb_ram
ram_wide_mirror_single_SEEDS := 1 2
ram_wide_mirror_single_ARGS  := $(RAM_WIDE_MIRROR_G) +test=single

TESTS += ram_wide_mirror_double
ram_wide_mirror_double_F     := dv/ram/tb_ram.f
ram_wide_mirror_double_TOP   := tb_ram
ram_wide_mirror_double_SEEDS := 1 2
ram_wide_mirror_double_ARGS  := $(RAM_WIDE_MIRROR_G) +test=double

TESTS += ram_wide_mirror_repair
ram_wide_mirror_repair_F     := dv/ram/tb_ram.f
ram_wide_mirror_repair_TOP   := tb_ram
ram_wide_mirror_repair_SEEDS := 1 2
ram_wide_mirror_repair_ARGS  := $(RAM_WIDE_MIRROR_G) +test=repair

TESTS += ram_wide_mirror_reset
ram_wide_mirror_reset_F     := dv/ram/tb_ram.f
ram_wide_mirror_reset_TOP   := tb_ram
ram_wide_mirror_reset_SEEDS := 1 2
ram_wide_mirror_reset_ARGS  := $(RAM_WIDE_MIRROR_G) +test=reset

TESTS += ram_wide_mirror_stress
ram_wide_mirror_stress_F     := dv/ram/tb_ram.f
ram_wide_mirror_stress_TOP   := tb_ram
ram_wide_mirror_stress_SEEDS := 1 2
ram_wide_mirror_stress_ARGS  := $(RAM_WIDE_MIRROR_G) +test=stress

# 300 x 70

TESTS += ram_odd_init
ram_odd_init_F     := dv/ram/tb_ram.f
ram_odd_init_TOP   := tb_ram
ram_odd_init_SEEDS := 1 2
ram_odd_init_ARGS  := $(RAM_ODD_G) +test=init

TESTS += ram_odd_rw
ram_odd_rw_F     := dv/ram/tb_ram.f
ram_odd_rw_TOP   := tb_ram
ram_odd_rw_SEEDS := 1 2
ram_odd_rw_ARGS  := $(RAM_ODD_G) +test=rw

TESTS += ram_odd_single
ram_odd_single_F     := dv/ram/tb_ram.f
ram_odd_single_TOP   := tb_ram
ram_odd_single_SEEDS := 1 2
ram_odd_single_ARGS  := $(RAM_ODD_G) +test=single

TESTS += ram_odd_double
ram_odd_double_F     := dv/ram/tb_ram.f
ram_odd_double_TOP   := tb_ram
ram_odd_double_SEEDS := 1 2
ram_odd_double_ARGS  := $(RAM_ODD_G) +test=double

TESTS += ram_odd_repair
ram_odd_repair_F     := dv/ram/tb_ram.f
ram_odd_repair_TOP   := tb_ram
ram_odd_repair_SEEDS := 1 2
ram_odd_repair_ARGS  := $(RAM_ODD_G) +test=repair

TESTS += ram_odd_reset
ram_odd_reset_F     := dv/ram/tb_ram.f
ram_odd_reset_TOP   := tb_ram
ram_odd_reset_SEEDS := 1 2
ram_odd_reset_ARGS  := $(RAM_ODD_G) +test=reset

TESTS += ram_odd_stress
ram_odd_stress_F     := dv/ram/tb_ram.f
ram_odd_stress_TOP   := tb_ram
ram_odd_stress_SEEDS := 1 2
ram_odd_stress_ARGS  := $(RAM_ODD_G) +test=stress

# 2048 x 400, mirrored

TESTS += ram_tiled_mirror_init
ram_tiled_mirror_init_F     := dv/ram/tb_ram.f
ram_tiled_mirror_init_TOP   := tb_ram
ram_tiled_mirror_init_SEEDS := 1 2
ram_tiled_mirror_init_ARGS  := $(RAM_TILED_MIRROR_G) +test=init

TESTS += ram_tiled_mirror_rw
ram_tiled_mirror_rw_F     := dv/ram/tb_ram.f
ram_tiled_mirror_rw_TOP   := tb_ram
ram_tiled_mirror_rw_SEEDS := 1 2
ram_tiled_mirror_rw_ARGS  := $(RAM_TILED_MIRROR_G) +test=rw

TESTS += ram_tiled_mirror_single
ram_tiled_mirror_single_F     := dv/ram/tb_ram.f
ram_tiled_mirror_single_TOP   := tb_ram
ram_tiled_mirror_single_SEEDS := 1 2
ram_tiled_mirror_single_ARGS  := $(RAM_TILED_MIRROR_G) +test=single

TESTS += ram_tiled_mirror_double
ram_tiled_mirror_double_F     := dv/ram/tb_ram.f
ram_tiled_mirror_double_TOP   := tb_ram
ram_tiled_mirror_double_SEEDS := 1 2
ram_tiled_mirror_double_ARGS  := $(RAM_TILED_MIRROR_G) +test=double

TESTS += ram_tiled_mirror_repair
ram_tiled_mirror_repair_F     := dv/ram/tb_ram.f
ram_tiled_mirror_repair_TOP   := tb_ram
ram_tiled_mirror_repair_SEEDS := 1 2
ram_tiled_mirror_repair_ARGS  := $(RAM_TILED_MIRROR_G) +test=repair

TESTS += ram_tiled_mirror_reset
ram_tiled_mirror_reset_F     := dv/ram/tb_ram.f
ram_tiled_mirror_reset_TOP   := tb_ram
ram_tiled_mirror_reset_SEEDS := 1 2
ram_tiled_mirror_reset_ARGS  := $(RAM_TILED_MIRROR_G) +test=reset

TESTS += ram_tiled_mirror_stress
ram_tiled_mirror_stress_F     := dv/ram/tb_ram.f
ram_tiled_mirror_stress_TOP   := tb_ram
ram_tiled_mirror_stress_SEEDS := 1 2
ram_tiled_mirror_stress_ARGS  := $(RAM_TILED_MIRROR_G) +test=stress

# -----------------------------------------------------------------------------
# Repair slots behind a busy write port
# -----------------------------------------------------------------------------

TESTS += ram_flops_busy
ram_flops_busy_F     := dv/ram/tb_ram.f
ram_flops_busy_TOP   := tb_ram
ram_flops_busy_SEEDS := 1 2
ram_flops_busy_ARGS  := $(RAM_FLOPS_G) +test=busy

TESTS += ram_flops_mirror_busy
ram_flops_mirror_busy_F     := dv/ram/tb_ram.f
ram_flops_mirror_busy_TOP   := tb_ram
ram_flops_mirror_busy_SEEDS := 1 2
ram_flops_mirror_busy_ARGS  := $(RAM_FLOPS_MIRROR_G) +test=busy

TESTS += ram_wide_mirror_busy
ram_wide_mirror_busy_F     := dv/ram/tb_ram.f
ram_wide_mirror_busy_TOP   := tb_ram
ram_wide_mirror_busy_SEEDS := 1 2
ram_wide_mirror_busy_ARGS  := $(RAM_WIDE_MIRROR_G) +test=busy

# -----------------------------------------------------------------------------
# Background scrub
# -----------------------------------------------------------------------------
# Every shape with SCRUB=1: a pass with the port idle finds single and double
# flips alone, a held repair is dropped by a write to its row, and a pass under
# reads in three cycles of four takes 4 DEPTH cycles. The random traffic tests
# run again with the scrub taking every idle read.

define RAM_SCRUB_TESTS
TESTS += ram_$(1)_scrub
ram_$(1)_scrub_F     := dv/ram/tb_ram.f
ram_$(1)_scrub_TOP   := tb_ram
ram_$(1)_scrub_SEEDS := 1 2
ram_$(1)_scrub_ARGS  := $$(RAM_$(2)_G) -G SCRUB=1 +test=scrub
endef

$(eval $(call RAM_SCRUB_TESTS,flops,FLOPS))
$(eval $(call RAM_SCRUB_TESTS,flops_mirror,FLOPS_MIRROR))
$(eval $(call RAM_SCRUB_TESTS,deep,DEEP))
$(eval $(call RAM_SCRUB_TESTS,wide,WIDE))
$(eval $(call RAM_SCRUB_TESTS,wide_mirror,WIDE_MIRROR))
$(eval $(call RAM_SCRUB_TESTS,odd,ODD))
$(eval $(call RAM_SCRUB_TESTS,tiled_mirror,TILED_MIRROR))

TESTS += ram_flops_scrub_busy
ram_flops_scrub_busy_F     := dv/ram/tb_ram.f
ram_flops_scrub_busy_TOP   := tb_ram
ram_flops_scrub_busy_SEEDS := 1 2
ram_flops_scrub_busy_ARGS  := $(RAM_FLOPS_G) -G SCRUB=1 +test=busy

TESTS += ram_wide_mirror_scrub_stress
ram_wide_mirror_scrub_stress_F     := dv/ram/tb_ram.f
ram_wide_mirror_scrub_stress_TOP   := tb_ram
ram_wide_mirror_scrub_stress_SEEDS := 1 2
ram_wide_mirror_scrub_stress_ARGS  := $(RAM_WIDE_MIRROR_G) -G SCRUB=1 +test=stress

TESTS += ram_odd_scrub_rw
ram_odd_scrub_rw_F     := dv/ram/tb_ram.f
ram_odd_scrub_rw_TOP   := tb_ram
ram_odd_scrub_rw_SEEDS := 1 2
ram_odd_scrub_rw_ARGS  := $(RAM_ODD_G) -G SCRUB=1 +test=rw
