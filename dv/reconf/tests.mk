# =============================================================================
# tests.mk
# Mode router, record merge and engine binding tests
# =============================================================================

RECONF_F   := dv/reconf/tb_reconf.f
RECONF_TOP := tb_reconf

TESTS += reconf_modes
reconf_modes_F     := $(RECONF_F)
reconf_modes_TOP   := $(RECONF_TOP)
reconf_modes_SEEDS := 1 2 3
reconf_modes_ARGS  := +test=modes +rounds=6

TESTS += reconf_traffic
reconf_traffic_F     := $(RECONF_F)
reconf_traffic_TOP   := $(RECONF_TOP)
reconf_traffic_SEEDS := 1 2 3
reconf_traffic_ARGS  := +test=traffic +rounds=8

TESTS += reconf_move
reconf_move_F     := $(RECONF_F)
reconf_move_TOP   := $(RECONF_TOP)
reconf_move_SEEDS := 1 2 3
reconf_move_ARGS  := +test=move +rounds=8

TESTS += reconf_guard
reconf_guard_F     := $(RECONF_F)
reconf_guard_TOP   := $(RECONF_TOP)
reconf_guard_SEEDS := 1 2 3
reconf_guard_ARGS  := +test=guard +rounds=6

TESTS += reconf_auto
reconf_auto_F     := $(RECONF_F)
reconf_auto_TOP   := $(RECONF_TOP)
reconf_auto_SEEDS := 1 2 3
reconf_auto_ARGS  := +test=auto +rounds=8

TESTS += reconf_high
reconf_high_F     := $(RECONF_F)
reconf_high_TOP   := $(RECONF_TOP)
reconf_high_SEEDS := 1 2 3
reconf_high_ARGS  := +test=high +rounds=1

TESTS += reconf_park
reconf_park_F     := $(RECONF_F)
reconf_park_TOP   := $(RECONF_TOP)
reconf_park_SEEDS := 1 2 3
reconf_park_ARGS  := +test=park +rounds=8

TESTS += reconf_rehead
reconf_rehead_F     := $(RECONF_F)
reconf_rehead_TOP   := $(RECONF_TOP)
reconf_rehead_SEEDS := 1 2 3
reconf_rehead_ARGS  := +test=rehead +rounds=4
