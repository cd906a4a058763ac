# =============================================================================
# tests.mk
# Queue-table unit tests
# =============================================================================

TESTS += qtab_basic
qtab_basic_F                  := dv/qtab/tb_qtab.f
qtab_basic_TOP                := tb_qtab
qtab_basic_SEEDS              := 1 2 3
qtab_basic_ARGS               := +test=basic

TESTS += qtab_collide
qtab_collide_F                := dv/qtab/tb_qtab.f
qtab_collide_TOP              := tb_qtab
qtab_collide_SEEDS            := 1 2 3
qtab_collide_ARGS             := +test=collide

TESTS += qtab_faults
qtab_faults_F                 := dv/qtab/tb_qtab.f
qtab_faults_TOP               := tb_qtab
qtab_faults_SEEDS             := 1 2 3
qtab_faults_ARGS              := +test=faults

TESTS += qtab_reset
qtab_reset_F                  := dv/qtab/tb_qtab.f
qtab_reset_TOP                := tb_qtab
qtab_reset_SEEDS              := 1 2
qtab_reset_ARGS               := +test=reset

TESTS += qtab_protocol_cases
qtab_protocol_cases_F         := dv/qtab/tb_qtab.f
qtab_protocol_cases_TOP       := tb_qtab
qtab_protocol_cases_SEEDS     := 1 2
qtab_protocol_cases_ARGS      := +test=protocol_cases

TESTS += qtab_ram_errors
qtab_ram_errors_F             := dv/qtab/tb_qtab.f
qtab_ram_errors_TOP           := tb_qtab
qtab_ram_errors_SEEDS         := 1
qtab_ram_errors_ARGS          := +test=ram_errors

TESTS += qtab_count_overflow
qtab_count_overflow_F         := dv/qtab/tb_qtab.f
qtab_count_overflow_TOP       := tb_qtab
qtab_count_overflow_SEEDS     := 1
qtab_count_overflow_ARGS      := +test=count_overflow

TESTS += qtab_dr06_late_response
qtab_dr06_late_response_F     := dv/qtab/tb_qtab.f
qtab_dr06_late_response_TOP   := tb_qtab
qtab_dr06_late_response_SEEDS := 1 2 3
qtab_dr06_late_response_ARGS  := +test=dr06_late_response

TESTS += qtab_dr11_full_rate
qtab_dr11_full_rate_F         := dv/qtab/tb_qtab.f
qtab_dr11_full_rate_TOP       := tb_qtab
qtab_dr11_full_rate_SEEDS     := 1 2
qtab_dr11_full_rate_ARGS      := +test=dr11_full_rate

TESTS += qtab_full_queue_hold
qtab_full_queue_hold_F        := dv/qtab/tb_qtab.f
qtab_full_queue_hold_TOP      := tb_qtab
qtab_full_queue_hold_SEEDS    := 1 2
qtab_full_queue_hold_ARGS     := +test=full_queue_hold

TESTS += qtab_fill_order
qtab_fill_order_F             := dv/qtab/tb_qtab.f
qtab_fill_order_TOP           := tb_qtab
qtab_fill_order_SEEDS         := 1 2
qtab_fill_order_ARGS          := +test=fill_order

TESTS += qtab_errlog_flood
qtab_errlog_flood_F           := dv/qtab/tb_qtab.f
qtab_errlog_flood_TOP         := tb_qtab
qtab_errlog_flood_SEEDS       := 1
qtab_errlog_flood_ARGS        := +test=errlog_flood

TESTS += qtab_full_tracker_hold
qtab_full_tracker_hold_F      := dv/qtab/tb_qtab.f
qtab_full_tracker_hold_TOP    := tb_qtab
qtab_full_tracker_hold_SEEDS  := 1 2
qtab_full_tracker_hold_ARGS   := +test=full_tracker_hold
